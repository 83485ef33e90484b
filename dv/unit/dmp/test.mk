# DMP unit test: LLRs, erasures, packing and noise variance against the model
UNIT_TESTS += dmp

DMP_SRC := rtl/dvk_dmp.v rtl/dvk_dmp_dim.v rtl/dvk_dmp_meas.v rtl/dvk_dmp_scale.v \
  rtl/dvk_dmp_tree.v rtl/dvk_dmp_recip_rom.v rtl/dvk_rnd_sat.v rtl/dvk_sat.v
DMP_TB := dv/unit/dmp/tb_dmp.sv dv/sva/dvk_dmp_sva.sv
# the two builds run side by side and without C++ optimization, the simulations are short
DMP_VFLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -j 4 -Irtl --top-module tb_dmp \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-dmp
test-dmp:
	rm -rf $(BUILD)/dmp && mkdir -p $(BUILD)/dmp/full $(BUILD)/dmp/min
	python3 dv/unit/dmp/dmp_model.py --spc $(SPC) --seed $(SEED) --qam64 1 --out $(BUILD)/dmp/full
	python3 dv/unit/dmp/dmp_model.py --spc $(SPC) --seed $(SEED) --qam64 0 --out $(BUILD)/dmp/min
	verilator $(DMP_VFLAGS) -GSPC=$(SPC) -GQAM64_EN=1 -Mdir $(BUILD)/dmp/full/obj -o tb $(DMP_TB) $(DMP_SRC) \
	  >$(BUILD)/dmp/full/build.log 2>&1 & full=$$!; \
	  verilator $(DMP_VFLAGS) -GSPC=$(SPC) -GQAM64_EN=0 -Mdir $(BUILD)/dmp/min/obj -o tb $(DMP_TB) $(DMP_SRC) \
	  >$(BUILD)/dmp/min/build.log 2>&1; min=$$?; wait $$full; test $$? -eq 0 && test $$min -eq 0 \
	  || { tail -20 $(BUILD)/dmp/full/build.log $(BUILD)/dmp/min/build.log; exit 1; }
	cd $(BUILD)/dmp/full && ./obj/tb | tee run.log
	cd $(BUILD)/dmp/min && ./obj/tb | tee run.log
	grep -q '^PASS' $(BUILD)/dmp/full/run.log && grep -q '^PASS' $(BUILD)/dmp/min/run.log \
	  && ! grep -q 'Assertion failed\|%Error' $(BUILD)/dmp/full/run.log $(BUILD)/dmp/min/run.log \
	  && echo "PASS dmp (QAM64_EN=1 and QAM64_EN=0)"
