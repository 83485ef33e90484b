# Resampler test: Farrow, positions, timing FIFO and gearbox, bit-exact against the reference model
UNIT_TESTS += farrow

FARROW_DIR := dv/unit/farrow
FARROW_SRC := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_rsm_farrow.v rtl/dvk_rsm_gearbox.v rtl/dvk_rsm.v \
  dv/unit/gearbox/dvk_rsm_gearbox_sva.sv dv/sva/dvk_rsm_sva.sv $(FARROW_DIR)/tb_rsm.sv

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

.PHONY: test-farrow
test-farrow:
	@set -e; $(unit_model); obj=$(BUILD)/farrow/obj; mkdir -p $$obj; \
	verilator --binary --build-jobs 4 --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --timing -Irtl --top-module tb_rsm \
	  -GSPC=8 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --Mdir $$obj $(FARROW_SRC) >$(BUILD)/farrow/build.log 2>&1 \
	  || { tail -20 $(BUILD)/farrow/build.log; exit 1; }; \
	for lead in -2 61; do \
	  out=$(BUILD)/farrow/lead$$lead; mkdir -p $$out; \
	  python3 $(FARROW_DIR)/rsm_stim.py --spc 8 --seed $(SEED) --lead $$lead --out $$out; \
	  $$obj/Vtb_rsm +dir=$$out +nclk=$$(cat $$out/stim.cfg) $(VL_RAND) $(call cov_file,farrow_lead$$lead) | tee $$out/sim.log; \
	  grep -q "^PASS farrow" $$out/sim.log || { echo "FAIL farrow lead $$lead"; exit 1; }; \
	  ! grep -q "Assertion failed\|%Error" $$out/sim.log || { echo "FAIL farrow: assertion"; exit 1; }; \
	done; echo "PASS farrow"
