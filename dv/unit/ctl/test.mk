# dvk_ctl unit test: the default build at SPC=8, the minimal build at SPC=4 and the product size.
# The testbench only drives and traces; replay.py steps the reference model over the trace.
UNIT_TESTS += ctl_unit

CTL_UNIT_DIR := $(BUILD)/ctl_unit
CTL_UNIT_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_ctl_log2.v rtl/dvk_ctl_snr.v \
  rtl/dvk_ctl_seq.v rtl/dvk_ctl_regs.v rtl/dvk_ram_1r1w.v rtl/dvk_ctl_dgd.v rtl/dvk_ctl_snap.v rtl/dvk_ctl.v
CTL_UNIT_SRC := $(CTL_UNIT_RTL) dv/sva/dvk_ctl_sva.sv dv/unit/ctl/ctl_unit_tb.sv
CTL_UNIT_VL := verilator --binary --assert --timing $(COV_VFLAGS) -j 0 -CFLAGS -O0 -Wno-fatal -Wno-lint \
  -Wno-style -Irtl --top-module ctl_unit_tb
CTL_UNIT_FULL := -GSPC=8 -GNFFT=32 -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
CTL_UNIT_MIN := -GSPC=4 -GNFFT=16 -GCDC_EN=0 -GQAM64_EN=0 -GSNAP_EN=0
CTL_UNIT_PROD := -GSPC=64 -GNFFT=256 -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
# the mutant runner takes the default build only
CTL_UNIT_BUILDS ?= full min prod
CTL_UNIT_STEP := $(CTL_UNIT_DIR)/ctl_step

.PHONY: test-ctl_unit
test-ctl_unit:
	rm -rf $(CTL_UNIT_DIR) && mkdir -p $(CTL_UNIT_DIR)
	g++ -std=c++17 -O2 -Wall -Wextra -Imodel dv/unit/ctl/ctl_step.cc -o $(CTL_UNIT_STEP)
	for b in $(CTL_UNIT_BUILDS); do \
	  case $$b in full) p="$(CTL_UNIT_FULL)";; min) p="$(CTL_UNIT_MIN)";; *) p="$(CTL_UNIT_PROD)";; esac; \
	  ( $(CTL_UNIT_VL) -Mdir $(CTL_UNIT_DIR)/$$b -o tb $$p -GSEED=$(SEED) $(CTL_UNIT_SRC) \
	    > $(CTL_UNIT_DIR)/$$b.build.log 2>&1 || tail -20 $(CTL_UNIT_DIR)/$$b.build.log ) & \
	done; wait
	@fail=0; for b in $(CTL_UNIT_BUILDS); do \
	  case $$b in full) p=8; n=32; o="";; min) p=4; n=16; o="nocdc noqam64 nosnap";; *) p=64; n=256; o="";; esac; \
	  $(CTL_UNIT_DIR)/$$b/tb +trace=$(CTL_UNIT_DIR)/$$b/trace.txt $(call cov_file,ctl_unit_$$b) > $(CTL_UNIT_DIR)/$$b.log 2>&1; \
	  tail -3 $(CTL_UNIT_DIR)/$$b.log; \
	  grep -q "^DONE ctl_unit SPC=$$p" $(CTL_UNIT_DIR)/$$b.log || { echo "FAIL ctl_unit $$b: no end of stimulus"; fail=1; }; \
	  ! grep -q 'Assertion failed\|%Error\|FAIL' $(CTL_UNIT_DIR)/$$b.log || { echo "FAIL ctl_unit $$b: simulation error"; fail=1; }; \
	  python3 dv/unit/ctl/replay.py --trace $(CTL_UNIT_DIR)/$$b/trace.txt --stepper $(CTL_UNIT_STEP) \
	    --spc $$p --nfft $$n --options "$$o" || fail=1; \
	done; [ $$fail = 0 ] && echo "PASS ctl_unit (builds: $(CTL_UNIT_BUILDS))" || { echo "FAIL ctl_unit"; exit 1; }

# Monitor accuracy with the reference model on channel vectors: FO_EST and SNR_EST on QPSK and 16QAM,
# DGD_EST reported on 16QAM with a known DGD. Run by name only.
TOP_TESTS += ctl_monitors
LONG_TESTS += ctl_monitors

CTL_MON_DIR := $(BUILD)/ctl_monitors
CTL_MON_COMMON := --snr-at-ber 2e-2 --margin 3 --clip 0.01 --superframes 20 --spc 8
CTL_MON_CHAN_qpsk := --mod qpsk --fo 2e9 --linewidth 200e3 --ppm 500 --seed 11
CTL_MON_CHAN_16qam := --mod 16qam --fo 1e9 --ppm 100 --seed 11
CTL_MON_CHAN_dgd0 := --mod 16qam --fo 1e9 --ppm 100 --dgd 0 --seed 12
CTL_MON_CHAN_dgd05 := --mod 16qam --fo 1e9 --ppm 100 --dgd 0.5 --seed 12
CTL_MON_CHAN_dgd1 := --mod 16qam --fo 1e9 --ppm 100 --dgd 1 --seed 12
CTL_MON_CHAN_dgd05r := --mod 16qam --fo 1e9 --ppm 100 --dgd 0.5 --sop-angle 30 --seed 12
CTL_MON_CHAN_dgd1r := --mod 16qam --fo 1e9 --ppm 100 --dgd 1 --sop-angle 30 --seed 12
CTL_MON_MOD_qpsk := 0
CTL_MON_CASES := qpsk 16qam dgd0 dgd05 dgd1 dgd05r dgd1r
# FO_EST at the first latch in LOCKED, and SNR_EST of every superframe after LOCKED against its formula,
# as the control unit chapter gives them (Monitors)
CTL_FO_LIMIT := 600
CTL_SNR_LIMIT := 0.1
CTL_MON_CHECK_dgd0 := --dgd
CTL_MON_CHECK_dgd05 := --dgd
CTL_MON_CHECK_dgd1 := --dgd
CTL_MON_CHECK_dgd05r := --dgd
CTL_MON_CHECK_dgd1r := --dgd

ctl_mon_chan = python3 model/chan.py $(CTL_MON_COMMON) $(CTL_MON_CHAN_$(1)) --out $(CTL_MON_DIR)/vec_$(1) \
  > $(CTL_MON_DIR)/chan_$(1).log 2>&1 &
ctl_mon_check = echo "case $(1)"; \
  $(BUILD)/model/dvk_model --vec $(CTL_MON_DIR)/vec_$(1) --out $(CTL_MON_DIR)/run_$(1) --nfft 32 \
    --mod $(if $(CTL_MON_MOD_$(1)),$(CTL_MON_MOD_$(1)),1) --cd-mode 2 --monitors $(CTL_MON_DIR)/monitors_$(1).txt \
    > $(CTL_MON_DIR)/model_$(1).log || fail=1; \
  python3 dv/unit/ctl/monitors.py --vec $(CTL_MON_DIR)/vec_$(1) --monitors $(CTL_MON_DIR)/monitors_$(1).txt \
    --spc 8 --fo-limit $(CTL_FO_LIMIT) --snr-limit $(CTL_SNR_LIMIT) $(CTL_MON_CHECK_$(1)) || fail=1;

.PHONY: test-ctl_monitors
test-ctl_monitors:
	rm -rf $(CTL_MON_DIR) && mkdir -p $(CTL_MON_DIR)
	$(foreach c,$(CTL_MON_CASES),$(call ctl_mon_chan,$(c))) wait
	@fail=0; $(foreach c,$(CTL_MON_CASES),$(call ctl_mon_check,$(c))) \
	  [ $$fail = 0 ] && echo "PASS ctl_monitors" || { echo "FAIL ctl_monitors"; exit 1; }
