# Blind scan: CDC and TED against the reference model clock by clock, and the scan's result against the channel
UNIT_TESTS += cdc_scan cdc_scan_span6
TOP_TESTS += cdc_scan_n128
LONG_TESTS += cdc_scan_n128

CDC_SCAN_DIR := $(BUILD)/cdc_scan
CDC_SCAN_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_cdc_qcos_rom.v rtl/dvk_cdc_bfly.v \
  rtl/dvk_cdc_fft.v rtl/dvk_cdc_cmul.v rtl/dvk_cdc_bank.v rtl/dvk_cdc_coef_lane.v \
  rtl/dvk_cdc_coef.v rtl/dvk_cdc_ofs.v rtl/dvk_delay.v rtl/dvk_cdc_scan.v rtl/dvk_cdc.v \
  rtl/dvk_ted_atan.v rtl/dvk_ted_cordic.v rtl/dvk_ted_isqrt.v rtl/dvk_ted.v \
  dv/sva/dvk_cdc_sva.sv dv/sva/dvk_ted_sva.sv dv/unit/cdc_scan/tb_cdc_scan.sv
CDC_SCAN_MODEL := $(CDC_SCAN_DIR)/scan_model

$(CDC_SCAN_MODEL): dv/unit/cdc_scan/scan_model.cc $(wildcard model/*.h)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) -std=c++17 -O2 -Wall -Wextra -Imodel -o $@ $<

# cdc_scan_run NFFT CASES; the tests of one size share a build, made under a lock
define cdc_scan_run
	@set -e; mkdir -p $(CDC_SCAN_DIR); \
	flock $(BUILD)/.lock_model $(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_model; \
	flock $(CDC_SCAN_DIR)/.lock_model $(MAKE) -s $(CDC_SCAN_MODEL); \
	obj=$(CDC_SCAN_DIR)/n$(1)/obj; mkdir -p $$obj; \
	flock $(CDC_SCAN_DIR)/.lock_n$(1) $(VERILATOR) --binary --assert --timing $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style --build-jobs 4 -CFLAGS -O0 -Irtl \
	  --top-module tb_cdc_scan -GSPC=8 -GNFFT=$(1) --Mdir $$obj -o tb $(CDC_SCAN_RTL) \
	  >$(CDC_SCAN_DIR)/n$(1)/build.log 2>&1 || { tail -20 $(CDC_SCAN_DIR)/n$(1)/build.log; exit 1; }; \
	fail=0; for c in $(2); do \
	  dir=$(CDC_SCAN_DIR)/n$(1)/$$c; \
	  clocks=$$(python3 dv/unit/cdc_scan/run_scan.py gen --case $$c --dir $$dir --seed $(SEED)); \
	  $(CDC_SCAN_MODEL) 8 $(1) $$dir/stim.txt $$dir/model.txt >$$dir/model.log; \
	  $$obj/tb +dir=$$dir +nclk=$$clocks $(VL_RAND) $(call cov_file,cdc_scan_n$(1)_$$c) >$$dir/sim.log 2>&1 || { tail -20 $$dir/sim.log; fail=1; continue; }; \
	  ! grep -q "Assertion failed\|%Error" $$dir/sim.log || { echo "FAIL cdc_scan.n$(1).$$c.assertion: see $$dir/sim.log"; fail=1; }; \
	  python3 dv/unit/cdc_scan/run_scan.py check --case $$c --dir $$dir | tee $$dir/check.log; \
	  grep -q '^PASS' $$dir/check.log || fail=1; \
	done; [ $$fail = 0 ]
endef

.PHONY: test-cdc_scan test-cdc_scan_span6 test-cdc_scan_n128
test-cdc_scan:
	$(call cdc_scan_run,32,flat notone gap)
	@echo "PASS cdc_scan (N=32)"

test-cdc_scan_span6:
	$(call cdc_scan_run,32,pos6)
	@echo "PASS cdc_scan_span6 (N=32)"

test-cdc_scan_n128:
	$(call cdc_scan_run,128,span48 span48_whole span48_alias)
	@echo "PASS cdc_scan_n128"

# the scan on the example channel in the reference model, at the product size and at P=8 with N=128
TOP_TESTS += model_scan
LONG_TESTS += model_scan

.PHONY: test-model_scan
test-model_scan:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_model
	python3 dv/unit/model/check_acq.py --scan

# whole acquisition with the blind scan in the reference model, 20 seeds of the example channel at P=8, N=128
TOP_TESTS += model_acq_scan
LONG_TESTS += model_acq_scan

.PHONY: test-model_acq_scan
test-model_acq_scan:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_model
	python3 dv/unit/model/check_acq.py --lock
