# TED test: bins from a NumPy FFT of RRC QPSK, +500 ppm, DGD 0 and T/2, fall-backs to TIMING, N=32 and N=128
UNIT_TESTS += ted

TED_DIR := dv/unit/ted
TED_SRC := rtl/dvk_ted_atan.v rtl/dvk_ted_cordic.v rtl/dvk_ted_isqrt.v rtl/dvk_ted.v dv/sva/dvk_ted_sva.sv \
  $(TED_DIR)/tb_ted.sv

# the mutant runner takes N=32 only
TED_SIZES ?= 32 128
TED_SPC ?= 8

TED_DIR_TAG := $(if $(filter 8,$(TED_SPC)),,p$(TED_SPC))

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

.PHONY: test-ted
test-ted:
	@set -e; $(unit_model); for nfft in $(TED_SIZES); do \
	  obj=$(BUILD)/ted/$(TED_DIR_TAG)n$$nfft/obj; mkdir -p $$obj; \
	  verilator --binary --build-jobs 4 --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --timing -Irtl --top-module tb_ted \
	    -GSPC=$(TED_SPC) -GNFFT=$$nfft -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --Mdir $$obj $(TED_SRC) >$(BUILD)/ted/$(TED_DIR_TAG)n$$nfft/build.log 2>&1 \
	    || { tail -20 $(BUILD)/ted/$(TED_DIR_TAG)n$$nfft/build.log; exit 1; }; \
	  for dgd in 0 0.5; do \
	    out=$(BUILD)/ted/$(TED_DIR_TAG)n$$nfft/dgd$$dgd; mkdir -p $$out; \
	    python3 $(TED_DIR)/ted_stim.py --spc $(TED_SPC) --nfft $$nfft --dgd $$dgd --angle 0.785398 --seed $(SEED) --out $$out; \
	    grep -q MODEL_OK $$out/model.txt || { echo "FAIL ted: reference model does not lock at N=$$nfft DGD=$$dgd"; exit 1; }; \
	    $$obj/Vtb_ted +dir=$$out +nclk=$$(cat $$out/stim.cfg) $(VL_RAND) $(call cov_file,ted_n$${nfft}_dgd$$dgd) | tee $$out/sim.log; \
	    grep -q "^PASS ted" $$out/sim.log || { echo "FAIL ted N=$$nfft DGD=$$dgd"; exit 1; }; \
	    ! grep -q "Assertion failed\|%Error" $$out/sim.log || { echo "FAIL ted: assertion"; exit 1; }; \
	  done; \
	done; echo "PASS ted"
