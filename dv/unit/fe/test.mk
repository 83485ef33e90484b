# FE test at SPC=8: bit-exact against the reference model, power drop at every lane of a beat
UNIT_TESTS += fe

FE_DIR := dv/unit/fe
FE_SRC := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_fe_tree.v rtl/dvk_fe.v dv/sva/dvk_fe_sva.sv $(FE_DIR)/tb_fe.sv
FE_LANES ?= 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15

# the model driver is built once by run_tests.py, or given as DVK_UNIT by the mutant runner
unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

.PHONY: test-fe
test-fe:
	@set -e; $(unit_model); obj=$(BUILD)/fe/obj; mkdir -p $$obj; \
	verilator --binary --build-jobs 4 --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --timing -Irtl --top-module tb_fe \
	  -GSPC=8 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --Mdir $$obj $(FE_SRC) >$(BUILD)/fe/build.log 2>&1 || { tail -20 $(BUILD)/fe/build.log; exit 1; }; \
	for lane in $(FE_LANES); do \
	  out=$(BUILD)/fe/lane$$lane; mkdir -p $$out; \
	  python3 $(FE_DIR)/fe_stim.py --spc 8 --seed $(SEED) --drop-lane $$lane --out $$out; \
	  grep -q MODEL_OK $$out/model.txt || { echo "FAIL fe: lane $$lane: $$(cat $$out/model.txt)"; exit 1; }; \
	  $$obj/Vtb_fe +dir=$$out +nclk=$$(cat $$out/stim.cfg) $(VL_RAND) $(call cov_file,fe_lane$$lane) > $$out/sim.log; \
	  grep "^fe \|^ERROR" $$out/sim.log | head -5; \
	  grep -q "^PASS fe" $$out/sim.log || { echo "FAIL fe drop lane $$lane"; exit 1; }; \
	  ! grep -q "Assertion failed\|%Error" $$out/sim.log || { echo "FAIL fe: assertion"; exit 1; }; \
	done; echo "PASS fe"
