# FRM unit test: sync, alignment, erasure and status against the reference model
UNIT_TESTS += frm

FRM_SRC := rtl/dvk_frm.v rtl/dvk_frm_corr.v rtl/dvk_frm_align.v rtl/dvk_frm_popcount.v rtl/dvk_frm_seq.v
FRM_TB := dv/unit/frm/tb_frm.sv dv/sva/dvk_frm_sva.sv
# the correlator unrolls into large C++, so we compile it without optimization to keep the build short
FRM_VFLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -j 8 -Irtl --top-module tb_frm \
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
	cd $(BUILD)/frm && ./obj/tb | tee run.log
	grep -q '^PASS' $(BUILD)/frm/run.log && ! grep -q 'Assertion failed\|%Error' $(BUILD)/frm/run.log
