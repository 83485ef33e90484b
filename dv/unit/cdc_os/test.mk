UNIT_TESTS += cdc_os

CDC_OS_DIR ?= $(BUILD)/cdc_os
CDC_OS_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_cdc_qcos_rom.v rtl/dvk_cdc_bfly.v \
  rtl/dvk_cdc_fft.v rtl/dvk_cdc_cmul.v rtl/dvk_cdc_bank.v rtl/dvk_cdc_coef_lane.v \
  rtl/dvk_cdc_coef.v rtl/dvk_cdc_ofs.v rtl/dvk_delay.v rtl/dvk_cdc_scan.v rtl/dvk_cdc.v
CDC_OS_SIZES ?= 32 128
CDC_OS_SPC ?= 8
CDC_OS_CLOCKS ?= 3200
CDC_OS_LIMITS ?=

# The sizes build at once and the cases of a size run side by side. The C++
# is compiled at -O0, which costs less CPU time in all than -O1 here because
# the compile of the flat N=128 model takes far longer than the runs.
test-cdc_os:
	@set -e; for n in $(CDC_OS_SIZES); do \
	  dir=$(CDC_OS_DIR)/n$$n; mkdir -p $$dir; rm -f $$dir/build.rc $$dir/sim_*.rc $$dir/out_*.txt; \
	  python3 dv/unit/cdc_os/run_os.py gen --nfft $$n --spc $(CDC_OS_SPC) --clocks $(CDC_OS_CLOCKS) --seed $(SEED) --dir $$dir; \
	  ( $(VERILATOR) --binary --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal --build-jobs 8 -CFLAGS -O0 -Irtl \
	      --top-module tb_cdc_os -GSPC=$(CDC_OS_SPC) -GNFFT=$$n -GCLOCKS=$(CDC_OS_CLOCKS) --Mdir $$dir/obj -o tb \
	      $(CDC_OS_RTL) dv/sva/dvk_cdc_sva.sv dv/unit/cdc_os/tb_cdc_os.sv >$$dir/build.log 2>&1; \
	    echo $$? >$$dir/build.rc ) & \
	done; wait; \
	for n in $(CDC_OS_SIZES); do \
	  dir=$(CDC_OS_DIR)/n$$n; \
	  [ "$$(cat $$dir/build.rc 2>/dev/null)" = 0 ] || { tail -20 $$dir/build.log; exit 1; }; \
	  for c in $$(python3 dv/unit/cdc_os/run_os.py cases --nfft $$n --spc $(CDC_OS_SPC)); do \
	    name=$${c%%:*}; span=$${c##*:}; \
	    ( cd $$dir && ./obj/tb +in=in_$$name.hex +out=out_$$name.txt +span=$$span $(VL_RAND) $(call cov_file,cdc_os_n$${n}_$$name) \
	        >sim_$$name.log 2>&1; echo $$? >sim_$$name.rc ) & \
	  done; wait; \
	  for c in $$(python3 dv/unit/cdc_os/run_os.py cases --nfft $$n --spc $(CDC_OS_SPC)); do \
	    name=$${c%%:*}; \
	    [ "$$(cat $$dir/sim_$$name.rc 2>/dev/null)" = 0 ] || { tail -20 $$dir/sim_$$name.log; exit 1; }; \
	  done; \
	done; \
	fail=0; for n in $(CDC_OS_SIZES); do \
	  dir=$(CDC_OS_DIR)/n$$n; \
	  python3 dv/unit/cdc_os/run_os.py check --nfft $$n --spc $(CDC_OS_SPC) --clocks $(CDC_OS_CLOCKS) --seed $(SEED) --dir $$dir $(CDC_OS_LIMITS) \
	    | tee $$dir/check.log; \
	  grep -q '^PASS' $$dir/check.log || fail=1; \
	done; [ $$fail = 0 ]; echo "PASS cdc_os (N=$(CDC_OS_SIZES), P=$(CDC_OS_SPC))"

# The product size at its 64-symbol span limit runs for the acquisition
# budget of 2^19 symbols, and the estimate must hold within 8 LSB from the
# last quarter on.
UNIT_TESTS += cdc_os_p64

.PHONY: test-cdc_os_p64
test-cdc_os_p64:
	$(MAKE) -s test-cdc_os CDC_OS_SIZES=256 CDC_OS_SPC=64 CDC_OS_CLOCKS=8192 CDC_OS_DIR=$(BUILD)/cdc_os_p64 \
	  CDC_OS_LIMITS="--loss-limit 0.5 --offset-tol 8"

# floating-point overlap-save floor at the span limit, product size beside the P=8 sizes
TOP_TESTS += cdc_os_floor
LONG_TESTS += cdc_os_floor

.PHONY: test-cdc_os_floor
test-cdc_os_floor:
	python3 dv/unit/cdc_os/run_os.py floor --nfft 256 --seed $(SEED)
