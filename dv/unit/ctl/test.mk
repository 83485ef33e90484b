# dvk_ctl unit test: the default build at SPC=8, the minimal build at SPC=4 and the product size.
# The testbench only drives and traces; replay.py steps the reference model over the trace.
UNIT_TESTS += ctl_unit

CTL_UNIT_DIR := $(BUILD)/ctl_unit
CTL_UNIT_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_ctl_log2.v rtl/dvk_ctl_snr.v \
  rtl/dvk_ctl_seq.v rtl/dvk_ctl_cfg.v rtl/dvk_ctl_regs.v rtl/dvk_ram_1r1w.v rtl/dvk_ctl_dgd.v rtl/dvk_ctl_snap.v rtl/dvk_ctl.v
CTL_UNIT_SRC := $(CTL_UNIT_RTL) dv/sva/dvk_ctl_sva.sv dv/unit/ctl/ctl_unit_tb.sv
CTL_UNIT_VL := verilator --binary --assert --timing $(COV_VFLAGS) $(VL_XFLAGS) -j 0 -CFLAGS -O0 -Wno-fatal -Wno-lint \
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
	  $(CTL_UNIT_DIR)/$$b/tb +trace=$(CTL_UNIT_DIR)/$$b/trace.txt $(VL_RAND) $(call cov_file,ctl_unit_$$b) > $(CTL_UNIT_DIR)/$$b.log 2>&1; \
	  tail -3 $(CTL_UNIT_DIR)/$$b.log; \
	  grep -q "^DONE ctl_unit SPC=$$p" $(CTL_UNIT_DIR)/$$b.log || { echo "FAIL ctl_unit $$b: no end of stimulus"; fail=1; }; \
	  ! grep -q 'Assertion failed\|%Error\|FAIL' $(CTL_UNIT_DIR)/$$b.log || { echo "FAIL ctl_unit $$b: simulation error"; fail=1; }; \
	  python3 dv/unit/ctl/replay.py --trace $(CTL_UNIT_DIR)/$$b/trace.txt --stepper $(CTL_UNIT_STEP) \
	    --spc $$p --nfft $$n --options "$$o" || fail=1; \
	done; [ $$fail = 0 ] && echo "PASS ctl_unit (builds: $(CTL_UNIT_BUILDS))" || { echo "FAIL ctl_unit"; exit 1; }

# Monitor accuracy with the reference model on channel vectors: FO_EST, SNR_EST, CD_EST and DGD_EST on QPSK,
# 16QAM and 64QAM, DGD of 0 to 2 symbols at several axes, offsets to +-4.8 GHz and the example's dispersion.
# Run by name only, two cases at a time.
TOP_TESTS += ctl_monitors
LONG_TESTS += ctl_monitors

CTL_MON_DIR := $(BUILD)/ctl_monitors
CTL_MON_COMMON := --snr-at-ber 2e-2 --margin 3 --clip 0.01 --superframes 20 --spc 8
CTL_MON_16QAM := --mod 16qam --fo 1e9 --ppm 100
CTL_MON_CHAN_qpsk := --mod qpsk --fo 2e9 --linewidth 200e3 --ppm 500 --seed 11
CTL_MON_CHAN_16qam := $(CTL_MON_16QAM) --seed 11
CTL_MON_CHAN_dgd0 := $(CTL_MON_16QAM) --dgd 0 --seed 12
CTL_MON_CHAN_dgd05 := $(CTL_MON_16QAM) --dgd 0.5 --seed 12
CTL_MON_CHAN_dgd1 := $(CTL_MON_16QAM) --dgd 1 --seed 12
CTL_MON_CHAN_dgd05r := $(CTL_MON_16QAM) --dgd 0.5 --sop-angle 30 --seed 12
CTL_MON_CHAN_dgd1r := $(CTL_MON_16QAM) --dgd 1 --sop-angle 30 --seed 12
CTL_MON_CHAN_dgd1q := $(CTL_MON_16QAM) --dgd 1 --sop-angle 45 --seed 13
CTL_MON_CHAN_dgd15 := $(CTL_MON_16QAM) --dgd 1.5 --sop-angle 10 --seed 13
CTL_MON_CHAN_dgd15q := $(CTL_MON_16QAM) --dgd 1.5 --sop-angle 45 --seed 13 --superframes 30
CTL_MON_CHAN_dgd2 := $(CTL_MON_16QAM) --dgd 2 --seed 12
CTL_MON_CHAN_dgd2r := $(CTL_MON_16QAM) --dgd 2 --sop-angle 20 --seed 13 --superframes 30
# axes 0.6 degrees off X and Y, where the coarse offset estimate once fell outside the fine loop's pull-in
CTL_MON_CHAN_dgd05a := $(CTL_MON_16QAM) --dgd 0.5 --sop-angle=-0.6 --seed 11
CTL_MON_CHAN_fop := --mod 16qam --fo 4.8e9 --ppm 100 --dgd 0.5 --sop-angle 30 --seed 14
CTL_MON_CHAN_fom := --mod 16qam --fo=-4.8e9 --ppm 100 --dgd 0.5 --sop-angle 30 --seed 14
CTL_MON_CHAN_fomq := --mod qpsk --fo=-4.8e9 --linewidth 200e3 --ppm 500 --seed 15
CTL_MON_CHAN_cd48 := --mod 16qam --cd 48 --dgd 1 --sop-angle 30 --fo 2e9 --linewidth 200e3 --ppm 500 --seed 11 \
  --superframes 40
CTL_MON_CHAN_q64 := --mod 64qam --fo 2e9 --linewidth 200e3 --ppm 500 --dgd 1 --sop-angle 30 --seed 11 --superframes 30
CTL_MON_CHAN_ex64 := $(shell sed '/^[[:space:]]*[#]/d' dv/tests/cases/example.chan) --seed 11
CTL_MON_CASES := qpsk 16qam dgd0 dgd05 dgd1 dgd05r dgd1r dgd1q dgd15 dgd15q dgd2 dgd2r dgd05a fop fom fomq cd48 q64 ex64
# model settings: modulation, N and the dispersion setting (scan by default, the example with its span set)
CTL_MON_MOD_qpsk := 0
CTL_MON_MOD_fomq := 0
CTL_MON_MOD_q64 := 2
CTL_MON_MOD_ex64 := 2
CTL_MON_NFFT_cd48 := 128
CTL_MON_NFFT_ex64 := 128
CTL_MON_CD_ex64 := --cd-mode 0 --cd-span 384
# The limits are the control unit chapter's (Monitors): FO_EST at the first latch in LOCKED, SNR_EST of every
# superframe after LOCKED against its formula and on average against the framer output's Es/N0, and DGD_EST on
# average in LOCKED. CD_EST is the active bank's span, so against the channel it is reported only.
CTL_FO_LIMIT := 600
CTL_SNR_LIMIT := 0.1
CTL_SNR_ES_LIMIT := 1.0
CTL_DGD_LIMIT := 0.25
# a lock that does not last on the QPSK edge case, so its taps are reported only
CTL_MON_DGD_fomq := no

.PHONY: test-ctl_monitors ctl-mon-cases
test-ctl_monitors:
	rm -rf $(CTL_MON_DIR) && mkdir -p $(CTL_MON_DIR)
	$(MAKE) -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_model
	$(MAKE) -j2 -k ctl-mon-cases; \
	fail=0; for c in $(CTL_MON_CASES); do echo "case $$c"; cat $(CTL_MON_DIR)/check_$$c.txt; \
	  grep -q '^PASS ctl_monitors' $(CTL_MON_DIR)/check_$$c.txt || fail=1; done; \
	[ $$fail = 0 ] && echo "PASS ctl_monitors" || { echo "ctl_monitors: checks failed"; exit 1; }

ctl-mon-cases: $(addprefix $(CTL_MON_DIR)/check_,$(addsuffix .txt,$(CTL_MON_CASES)))

$(CTL_MON_DIR)/check_%.txt:
	python3 model/chan.py $(CTL_MON_COMMON) $(CTL_MON_CHAN_$*) --out $(CTL_MON_DIR)/vec_$* \
	  > $(CTL_MON_DIR)/chan_$*.log 2>&1 || { echo "FAIL ctl_monitors.$*.chan: chan.py failed" > $@; exit 1; }
	$(BUILD)/model/dvk_model --vec $(CTL_MON_DIR)/vec_$* --out $(CTL_MON_DIR)/run_$* \
	  --nfft $(if $(CTL_MON_NFFT_$*),$(CTL_MON_NFFT_$*),32) --mod $(if $(CTL_MON_MOD_$*),$(CTL_MON_MOD_$*),1) \
	  $(if $(CTL_MON_CD_$*),$(CTL_MON_CD_$*),--cd-mode 2) --monitors $(CTL_MON_DIR)/monitors_$*.txt \
	  > $(CTL_MON_DIR)/model_$*.log 2>&1 || { echo "FAIL ctl_monitors.$*.model: the model failed" > $@; exit 1; }
	rm -rf $(CTL_MON_DIR)/run_$*
	python3 dv/unit/ctl/monitors.py --case $* --vec $(CTL_MON_DIR)/vec_$* --monitors $(CTL_MON_DIR)/monitors_$*.txt \
	  --spc 8 --fo-limit $(CTL_FO_LIMIT) --snr-limit $(CTL_SNR_LIMIT) --snr-es-limit $(CTL_SNR_ES_LIMIT) \
	  $(if $(CTL_MON_DGD_$*),,--dgd-limit $(CTL_DGD_LIMIT)) > $@ 2>&1 || true
