# FE test at SPC=8: bit-exact against the reference model, power drop at every lane of a beat,
# and the first clipping burst of the llr_clip_burst channel
UNIT_TESTS += fe

FE_DIR := dv/unit/fe
FE_SRC := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_fe_tree.v rtl/dvk_fe.v dv/sva/dvk_fe_sva.sv $(FE_DIR)/tb_fe.sv
FE_LANES ?= 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15

# Beats 9,000 to 9,399 hold the burst at beat 9,213, the beats after it whose
# power falls more than 6 dB below the raised meter, and the end of the hold.
FE_VEC := $(BUILD)/fe/vec_clip_burst
FE_VEC_CASE := dv/tests/cases/llr_clip_burst.chan
FE_VEC_WINDOW := --first-beat 9000 --beats 400

$(FE_VEC)/header.json: $(FE_VEC_CASE) model/chan.py
	python3 model/chan.py $$(sed '/^[[:space:]]*#/d' $(FE_VEC_CASE)) --spc 8 --out $(dir $@)

# the model driver is built once by run_tests.py, or given as DVK_UNIT by the mutant runner
unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

# fe_run NAME STIMULUS_OPTIONS
fe_run = out=$(BUILD)/fe/$(1); mkdir -p $$out; \
  python3 $(FE_DIR)/fe_stim.py --spc 8 --seed $(SEED) $(2) --out $$out; \
  grep -q MODEL_OK $$out/model.txt || { echo "FAIL fe: $(1): $$(cat $$out/model.txt)"; exit 1; }; \
  $$obj/Vtb_fe +dir=$$out +nclk=$$(cat $$out/stim.cfg) $(VL_RAND) $(call cov_file,fe_$(1)) > $$out/sim.log; \
  grep "^fe \|^ERROR" $$out/sim.log | head -5; \
  grep -q "^PASS fe" $$out/sim.log || { echo "FAIL fe $(1)"; exit 1; }; \
  ! grep -q "Assertion failed\|%Error" $$out/sim.log || { echo "FAIL fe: assertion"; exit 1; }

.PHONY: test-fe
test-fe:
	@set -e; $(unit_model); $(MAKE) -s $(FE_VEC)/header.json; obj=$(BUILD)/fe/obj; mkdir -p $$obj; \
	verilator --binary --build-jobs 4 --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --timing -Irtl --top-module tb_fe \
	  -GSPC=8 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --Mdir $$obj $(FE_SRC) >$(BUILD)/fe/build.log 2>&1 || { tail -20 $(BUILD)/fe/build.log; exit 1; }; \
	for lane in $(FE_LANES); do \
	  $(call fe_run,lane$$lane,--drop-lane $$lane); \
	done; \
	$(call fe_run,clip_burst,--vec $(FE_VEC) $(FE_VEC_WINDOW)); \
	echo "PASS fe"
