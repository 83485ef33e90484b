# Gearbox unit test at SPC=8 and SPC=4 against the reference model
UNIT_TESTS += gearbox

GEARBOX_DIR := dv/unit/gearbox
GEARBOX_SRC := rtl/dvk_rsm_gearbox.v $(GEARBOX_DIR)/dvk_rsm_gearbox_sva.sv $(GEARBOX_DIR)/tb_gearbox.sv

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

# both sizes build side by side
.PHONY: test-gearbox
test-gearbox:
	@set -e; $(unit_model); for spc in 8 4; do \
	  out=$(BUILD)/gearbox/spc$$spc; mkdir -p $$out; rm -f $$out/build.rc; \
	  python3 $(GEARBOX_DIR)/gearbox_stim.py --spc $$spc --seed $(SEED) --out $$out; \
	  nclk=$$(cat $$out/stim.cfg); \
	  ( verilator --binary --build-jobs 4 --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --timing -Irtl \
	      --top-module tb_gearbox -GSPC=$$spc -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -GNCLK=$$nclk -GDIR='"'$$out'"' --Mdir $$out/obj \
	      $(GEARBOX_SRC) >$$out/build.log 2>&1; echo $$? >$$out/build.rc ) & \
	done; wait; \
	for spc in 8 4; do \
	  out=$(BUILD)/gearbox/spc$$spc; \
	  [ "$$(cat $$out/build.rc)" = 0 ] || { tail -20 $$out/build.log; exit 1; }; \
	  $$out/obj/Vtb_gearbox $(VL_RAND) $(call cov_file,gearbox_spc$$spc) | tee $$out/sim.log; \
	  grep -q "^PASS gearbox SPC=$$spc" $$out/sim.log || { echo "FAIL gearbox SPC=$$spc"; exit 1; }; \
	  ! grep -q "Assertion failed\|%Error" $$out/sim.log || { echo "FAIL gearbox SPC=$$spc: assertion"; exit 1; }; \
	done; echo "PASS gearbox"
