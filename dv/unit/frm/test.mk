# FRM unit test: sync, alignment, erasure and status against the reference model
UNIT_TESTS += frm

FRM_SRC := rtl/dvk_frm.v rtl/dvk_frm_corr.v rtl/dvk_frm_align.v rtl/dvk_frm_popcount.v rtl/dvk_frm_seq.v
FRM_TB := dv/unit/frm/tb_frm.sv dv/sva/dvk_frm_sva.sv
# the correlator unrolls into large C++, so we compile it without optimization to keep the build short
FRM_VFLAGS := --binary --assert --timing $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style -j 8 -Irtl --top-module tb_frm \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

.PHONY: test-frm
test-frm:
	$(unit_model)
	rm -rf $(BUILD)/frm && mkdir -p $(BUILD)/frm
	python3 dv/unit/frm/frm_stim.py --spc $(SPC) --seed $(SEED) --out $(BUILD)/frm >$(BUILD)/frm/model.log 2>&1 & \
	  model=$$!; \
	  verilator $(FRM_VFLAGS) -GSPC=$(SPC) -Mdir $(BUILD)/frm/obj -o tb $(FRM_TB) $(FRM_SRC) >$(BUILD)/frm/build.log 2>&1; \
	  built=$$?; wait $$model; modelled=$$?; cat $(BUILD)/frm/model.log; \
	  test $$built -eq 0 || { tail -20 $(BUILD)/frm/build.log; exit 1; }; \
	  test $$modelled -eq 0
	cd $(BUILD)/frm && ./obj/tb $(VL_RAND) $(call cov_file,frm) | tee run.log
	grep -q '^PASS' $(BUILD)/frm/run.log && ! grep -q 'Assertion failed\|%Error' $(BUILD)/frm/run.log

# the build with the checks: slips, turn requests, misalignment and release against the model clock by clock
UNIT_TESTS += frm_checks

FRM_CHECKS_SRC := $(FRM_SRC) rtl/dvk_frm_check.v rtl/dvk_frm_hold.v rtl/dvk_ram_1r1w.v
FRM_CHECKS_VFLAGS := $(subst tb_frm ,tb_frm_checks ,$(FRM_VFLAGS))

.PHONY: test-frm_checks
test-frm_checks:
	rm -rf $(BUILD)/frm_checks && mkdir -p $(BUILD)/frm_checks
	g++ -std=c++17 -O2 -Wall -Wextra -Imodel dv/unit/frm/frm_driver.cc -o $(BUILD)/frm_checks/frm_driver
	python3 dv/unit/frm/frm_stim.py --checks --spc $(SPC) --seed $(SEED) --driver $(BUILD)/frm_checks/frm_driver \
	  --out $(BUILD)/frm_checks >$(BUILD)/frm_checks/model.log 2>&1 & \
	  model=$$!; \
	  verilator $(FRM_CHECKS_VFLAGS) -GSPC=$(SPC) -Mdir $(BUILD)/frm_checks/obj -o tb dv/unit/frm/tb_frm_checks.sv \
	    dv/sva/dvk_frm_sva.sv $(FRM_CHECKS_SRC) >$(BUILD)/frm_checks/build.log 2>&1; \
	  built=$$?; wait $$model; modelled=$$?; cat $(BUILD)/frm_checks/model.log; \
	  test $$built -eq 0 || { tail -20 $(BUILD)/frm_checks/build.log; exit 1; }; \
	  test $$modelled -eq 0
	cd $(BUILD)/frm_checks && ./obj/tb $(VL_RAND) $(call cov_file,frm_checks) | tee run.log
	grep -q '^PASS' $(BUILD)/frm_checks/run.log && ! grep -q 'Assertion failed\|%Error' $(BUILD)/frm_checks/run.log
