UNIT_TESTS += cdc_fft

CDC_FFT_DIR := $(BUILD)/cdc_fft
CDC_FFT_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_cdc_cmul.v rtl/dvk_cdc_bfly.v rtl/dvk_cdc_fft.v
CDC_FFT_SIZES ?= 32 128

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

# Both sizes build at once and the C++ is compiled at -O0, because the
# compile of the flat N=128 model dominates and the run is only 256 frames.
test-cdc_fft:
	@set -e; $(unit_model); for n in $(CDC_FFT_SIZES); do \
	  dir=$(CDC_FFT_DIR)/n$$n; mkdir -p $$dir; rm -f $$dir/build.rc $$dir/fft_out.txt; \
	  python3 dv/unit/cdc_fft/run_fft.py gen --nfft $$n --seed $(SEED) --dir $$dir; \
	  ( $(VERILATOR) --binary --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal --build-jobs 8 -CFLAGS -O0 -Irtl \
	      --top-module tb_cdc_fft -GNFFT=$$n --Mdir $$dir/obj -o tb $(CDC_FFT_RTL) \
	      dv/unit/cdc_fft/tb_cdc_fft.sv >$$dir/build.log 2>&1; echo $$? >$$dir/build.rc ) & \
	done; wait; \
	for n in $(CDC_FFT_SIZES); do \
	  dir=$(CDC_FFT_DIR)/n$$n; \
	  [ "$$(cat $$dir/build.rc 2>/dev/null)" = 0 ] || { tail -20 $$dir/build.log; exit 1; }; \
	  (cd $$dir && ./obj/tb $(VL_RAND) $(call cov_file,cdc_fft_n$$n)) >$$dir/sim.log 2>&1 || { tail -20 $$dir/sim.log; exit 1; }; \
	  python3 dv/unit/cdc_fft/run_fft.py check --nfft $$n --seed $(SEED) --dir $$dir \
	    | tee $$dir/check.log; \
	  grep -q '^PASS' $$dir/check.log; \
	done; echo "PASS cdc_fft (N=32 and N=128)"
