# dvk_ctl unit test: the default build at SPC=8, the minimal build at SPC=4 and the product size
UNIT_TESTS += ctl_unit

CTL_UNIT_DIR := $(BUILD)/ctl_unit
CTL_UNIT_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_ctl_log2.v rtl/dvk_ctl_snr.v \
  rtl/dvk_ctl_seq.v rtl/dvk_ctl_regs.v rtl/dvk_ctl.v
CTL_UNIT_SRC := $(CTL_UNIT_RTL) dv/sva/dvk_ctl_sva.sv dv/unit/ctl/ctl_unit_tb.sv
CTL_UNIT_VL := verilator --binary --assert --timing -j 0 -CFLAGS -O0 -Wno-fatal -Wno-lint \
  -Wno-style -Irtl --top-module ctl_unit_tb
CTL_UNIT_FULL := -GSPC=8 -GNFFT=32 -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
CTL_UNIT_MIN := -GSPC=4 -GNFFT=16 -GCDC_EN=0 -GQAM64_EN=0 -GSNAP_EN=0
CTL_UNIT_PROD := -GSPC=64 -GNFFT=256 -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1

.PHONY: test-ctl_unit
test-ctl_unit:
	rm -rf $(CTL_UNIT_DIR) && mkdir -p $(CTL_UNIT_DIR)
	for b in full min prod; do \
	  case $$b in full) p="$(CTL_UNIT_FULL)";; min) p="$(CTL_UNIT_MIN)";; *) p="$(CTL_UNIT_PROD)";; esac; \
	  ( $(CTL_UNIT_VL) -Mdir $(CTL_UNIT_DIR)/$$b -o tb $$p -GSEED=$(SEED) $(CTL_UNIT_SRC) \
	    > $(CTL_UNIT_DIR)/$$b.build.log 2>&1 || tail -20 $(CTL_UNIT_DIR)/$$b.build.log ) & \
	done; wait
	$(CTL_UNIT_DIR)/full/tb | tee $(CTL_UNIT_DIR)/full.log
	$(CTL_UNIT_DIR)/min/tb | tee $(CTL_UNIT_DIR)/min.log
	$(CTL_UNIT_DIR)/prod/tb | tee $(CTL_UNIT_DIR)/prod.log
	@grep -q '^PASS ctl_unit SPC=8' $(CTL_UNIT_DIR)/full.log \
	  && grep -q '^PASS ctl_unit SPC=4' $(CTL_UNIT_DIR)/min.log \
	  && grep -q '^PASS ctl_unit SPC=64' $(CTL_UNIT_DIR)/prod.log \
	  && ! grep -q 'Assertion failed\|%Error' $(CTL_UNIT_DIR)/full.log $(CTL_UNIT_DIR)/min.log \
	    $(CTL_UNIT_DIR)/prod.log \
	  && echo "PASS ctl_unit (default, minimal and product-size builds)" || { echo "FAIL ctl_unit"; exit 1; }
