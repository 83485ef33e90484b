# CDC built without the compensator: every output against the reference model, the samples against the chapter
UNIT_TESTS += cdc_bypass

CDC_BYPASS_DIR := $(BUILD)/cdc_bypass
CDC_BYPASS_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_cdc_qcos_rom.v rtl/dvk_cdc_bfly.v \
  rtl/dvk_cdc_fft.v rtl/dvk_cdc_ofs.v rtl/dvk_delay.v rtl/dvk_cdc.v dv/unit/cdc_bypass/tb_cdc_bypass.sv
CDC_BYPASS_MODEL := $(CDC_BYPASS_DIR)/bypass_model
CDC_BYPASS_CASES ?= p8_n32 p4_n16

$(CDC_BYPASS_MODEL): dv/unit/cdc_bypass/bypass_model.cc $(wildcard model/*.h)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) -std=c++17 -O2 -Wall -Wextra -Imodel -o $@ $<

.PHONY: test-cdc_bypass
test-cdc_bypass: $(CDC_BYPASS_MODEL)
	@set -e; fail=0; for c in $(CDC_BYPASS_CASES); do \
	  dir=$(CDC_BYPASS_DIR)/$$c; mkdir -p $$dir; \
	  set -- $$(python3 dv/unit/cdc_bypass/run_bypass.py size --case $$c); \
	  $(VERILATOR) --binary --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 -CFLAGS -O0 -Irtl \
	    --top-module tb_cdc_bypass -GSPC=$$1 -GNFFT=$$2 --Mdir $$dir/obj -o tb $(CDC_BYPASS_RTL) \
	    >$$dir/build.log 2>&1 || { tail -20 $$dir/build.log; exit 1; }; \
	  clocks=$$(python3 dv/unit/cdc_bypass/run_bypass.py gen --case $$c --dir $$dir --seed $(SEED)); \
	  $(CDC_BYPASS_MODEL) $$1 $$2 $$dir/stim.txt $$dir/model.txt; \
	  $$dir/obj/tb +dir=$$dir +nclk=$$clocks $(VL_RAND) $(call cov_file,cdc_bypass_$$c) >$$dir/sim.log 2>&1 || { tail -20 $$dir/sim.log; fail=1; continue; }; \
	  ! grep -q "Assertion failed\|%Error" $$dir/sim.log || { echo "FAIL cdc_bypass $$c: assertion"; fail=1; }; \
	  python3 dv/unit/cdc_bypass/run_bypass.py check --case $$c --dir $$dir | tee $$dir/check.log; \
	  grep -q '^PASS' $$dir/check.log || fail=1; \
	done; [ $$fail = 0 ]
	@echo "PASS cdc_bypass (P=8 with N=32, P=4 with N=16)"
