# FE test at SPC=8 and SPC=4: bit-exact against the reference model, a power drop at every lane
# of a beat, the first clipping burst of the llr_clip_burst channel (SPC=8) and a steady
# 16QAM signal whose one-beat power often falls below a quarter of its mean (SPC=4)
UNIT_TESTS += fe

FE_DIR := dv/unit/fe
FE_SRC := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_fe_tree.v rtl/dvk_fe.v dv/sva/dvk_fe_sva.sv $(FE_DIR)/tb_fe.sv
FE_LANES ?= 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
FE_LANES_P4 ?= 0 1 2 3 4 5 6 7

# Beats 9,000 to 9,399 hold the burst at beat 9,213, the beats after it whose
# power falls more than 6 dB below the raised meter, and the end of the hold.
FE_VEC := $(BUILD)/fe/vec_clip_burst
FE_VEC_CASE := dv/tests/cases/llr_clip_burst.chan
FE_VEC_WINDOW := --first-beat 9000 --beats 400

$(FE_VEC)/header.json: $(FE_VEC_CASE) model/chan.py
	python3 model/chan.py $$(sed '/^[[:space:]]*#/d' $(FE_VEC_CASE)) --spc 8 --out $(dir $@)

# 16QAM at 28 dB, 45-degree state with 3 dB of loss on transmitted Y, 32 codes RMS, from reset.
# With seed 21 the power of beat 8,979 is 0.18 of the meter, a drop under a one-beat window.
FE_STEADY := $(BUILD)/fe/vec_steady_p4
FE_STEADY_ARGS := --mod 16qam --snr-db 28 --fo=-565e6 --sop-angle 45 --pdl 3 --pdl-angle 45 --adc-rms 32 \
  --symbols 82000 --seed 21
FE_STEADY_BEATS := 20500

$(FE_STEADY)/header.json: model/chan.py
	python3 model/chan.py $(FE_STEADY_ARGS) --spc 4 --out $(dir $@)

# the model driver is built once by run_tests.py, or given as DVK_UNIT by the mutant runner
unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

# fe_build SPC MAX_CLK
fe_build = obj=$(BUILD)/fe/obj_p$(1); mkdir -p $$obj; \
  verilator --binary --build-jobs 4 --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --timing -Irtl --top-module tb_fe \
    -GSPC=$(1) -GMAX_CLK=$(2) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --Mdir $$obj $(FE_SRC) \
    >$(BUILD)/fe/build_p$(1).log 2>&1 || { tail -20 $(BUILD)/fe/build_p$(1).log; exit 1; }

# fe_run SPC NAME STIMULUS_OPTIONS TESTBENCH_OPTIONS
fe_run = out=$(BUILD)/fe/p$(1)_$(2); mkdir -p $$out; \
  python3 $(FE_DIR)/fe_stim.py --spc $(1) --seed $(SEED) $(3) --out $$out; \
  grep -q MODEL_OK $$out/model.txt || { echo "FAIL fe: P=$(1) $(2): $$(cat $$out/model.txt)"; exit 1; }; \
  $(BUILD)/fe/obj_p$(1)/Vtb_fe +dir=$$out +nclk=$$(cat $$out/stim.cfg) $(4) $(VL_RAND) $(call cov_file,fe_p$(1)_$(2)) > $$out/sim.log; \
  grep "^fe \|^ERROR" $$out/sim.log | head -5; \
  grep -q "^PASS fe" $$out/sim.log || { echo "FAIL fe P=$(1) $(2)"; exit 1; }; \
  ! grep -q "Assertion failed\|%Error" $$out/sim.log || { echo "FAIL fe: assertion"; exit 1; }

.PHONY: test-fe
test-fe:
	@set -e; $(unit_model); $(MAKE) -s $(FE_VEC)/header.json $(FE_STEADY)/header.json; \
	$(call fe_build,8,2000); \
	for lane in $(FE_LANES); do \
	  $(call fe_run,8,lane$$lane,--drop-lane $$lane); \
	done; \
	$(call fe_run,8,clip_burst,--vec $(FE_VEC) $(FE_VEC_WINDOW)); \
	$(call fe_build,4,21000); \
	for lane in $(FE_LANES_P4); do \
	  $(call fe_run,4,lane$$lane,--drop-lane $$lane); \
	done; \
	$(call fe_run,4,steady,--vec $(FE_STEADY) --beats $(FE_STEADY_BEATS) --steady,+steady=$$(cat $$out/steady.cfg)); \
	echo "PASS fe"

# False drop events on long steady vectors, one beat against the drop window, outside CI (about 25 minutes)
.PHONY: fe-drop-rate
fe-drop-rate:
	python3 $(FE_DIR)/drop_rate.py
