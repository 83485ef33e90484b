# dvk_ctl unit test: the default build at SPC=8, the minimal build at SPC=4 and the product size,
# checked by the testbench and replayed clock by clock through the reference model
UNIT_TESTS += ctl_unit

CTL_UNIT_DIR := $(BUILD)/ctl_unit
CTL_UNIT_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_ctl_log2.v rtl/dvk_ctl_snr.v \
  rtl/dvk_ctl_seq.v rtl/dvk_ctl_regs.v rtl/dvk_ram_1r1w.v rtl/dvk_ctl_dgd.v rtl/dvk_ctl_snap.v rtl/dvk_ctl.v
CTL_UNIT_SRC := $(CTL_UNIT_RTL) dv/sva/dvk_ctl_sva.sv dv/unit/ctl/ctl_unit_tb.sv
CTL_UNIT_VL := verilator --binary --assert --timing -j 0 -CFLAGS -O0 -Wno-fatal -Wno-lint \
  -Wno-style -Irtl --top-module ctl_unit_tb
CTL_UNIT_FULL := -GSPC=8 -GNFFT=32 -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
CTL_UNIT_MIN := -GSPC=4 -GNFFT=16 -GCDC_EN=0 -GQAM64_EN=0 -GSNAP_EN=0
CTL_UNIT_PROD := -GSPC=64 -GNFFT=256 -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
# the mutant runner takes the default build only
CTL_UNIT_BUILDS ?= full min prod

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

.PHONY: test-ctl_unit
test-ctl_unit:
	$(unit_model)
	rm -rf $(CTL_UNIT_DIR) && mkdir -p $(CTL_UNIT_DIR)
	for b in $(CTL_UNIT_BUILDS); do \
	  case $$b in full) p="$(CTL_UNIT_FULL)";; min) p="$(CTL_UNIT_MIN)";; *) p="$(CTL_UNIT_PROD)";; esac; \
	  ( $(CTL_UNIT_VL) -Mdir $(CTL_UNIT_DIR)/$$b -o tb $$p -GSEED=$(SEED) $(CTL_UNIT_SRC) \
	    > $(CTL_UNIT_DIR)/$$b.build.log 2>&1 || tail -20 $(CTL_UNIT_DIR)/$$b.build.log ) & \
	done; wait
	@fail=0; for b in $(CTL_UNIT_BUILDS); do \
	  case $$b in full) p=8; n=32; o="";; min) p=4; n=16; o="nocdc noqam64 nosnap";; *) p=64; n=256; o="";; esac; \
	  $(CTL_UNIT_DIR)/$$b/tb +trace=$(CTL_UNIT_DIR)/$$b/trace.txt | tee $(CTL_UNIT_DIR)/$$b.log; \
	  grep -q "^PASS ctl_unit SPC=$$p" $(CTL_UNIT_DIR)/$$b.log || fail=1; \
	  ! grep -q 'Assertion failed\|%Error' $(CTL_UNIT_DIR)/$$b.log || fail=1; \
	  python3 dv/unit/ctl/replay.py --trace $(CTL_UNIT_DIR)/$$b/trace.txt --spc $$p --nfft $$n --options "$$o" \
	    || fail=1; \
	done; [ $$fail = 0 ] && echo "PASS ctl_unit (builds: $(CTL_UNIT_BUILDS))" || { echo "FAIL ctl_unit"; exit 1; }
