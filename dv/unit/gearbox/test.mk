# Gearbox unit test at SPC=8 and SPC=4
UNIT_TESTS += gearbox

GEARBOX_DIR := dv/unit/gearbox
GEARBOX_SRC := rtl/dvk_rsm_gearbox.v $(GEARBOX_DIR)/dvk_rsm_gearbox_sva.sv $(GEARBOX_DIR)/tb_gearbox.sv

.PHONY: test-gearbox
test-gearbox:
	@set -e; for spc in 8 4; do \
	  out=$(BUILD)/gearbox/spc$$spc; mkdir -p $$out; \
	  python3 $(GEARBOX_DIR)/gearbox_model.py --spc $$spc --seed $(SEED) --out $$out; \
	  nclk=$$(cat $$out/stim.cfg); \
	  verilator --binary --build-jobs 4 --assert -Wno-fatal -Wno-lint -Wno-style --timing -Irtl --top-module tb_gearbox \
	    -GSPC=$$spc -GNCLK=$$nclk -GDIR='"'$$out'"' --Mdir $$out/obj $(GEARBOX_SRC) >$$out/build.log 2>&1 \
	    || { tail -20 $$out/build.log; exit 1; }; \
	  $$out/obj/Vtb_gearbox | tee $$out/sim.log; \
	  grep -q "^PASS gearbox SPC=$$spc" $$out/sim.log || { echo "FAIL gearbox SPC=$$spc"; exit 1; }; \
	  ! grep -q "Assertion failed\|%Error" $$out/sim.log || { echo "FAIL gearbox SPC=$$spc: assertion"; exit 1; }; \
	done; echo "PASS gearbox"
