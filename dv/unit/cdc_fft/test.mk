UNIT_TESTS += cdc_fft

CDC_FFT_DIR := $(BUILD)/cdc_fft
CDC_FFT_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_cdc_bfly.v rtl/dvk_cdc_fft.v

test-cdc_fft:
	@set -e; for n in 32 128; do \
	  dir=$(CDC_FFT_DIR)/n$$n; mkdir -p $$dir; \
	  python3 dv/unit/cdc_fft/run_fft.py gen --nfft $$n --seed $(SEED) --dir $$dir; \
	  $(VERILATOR) --binary --assert -Wno-fatal --build-jobs 8 -CFLAGS -O1 -Irtl --top-module tb_cdc_fft -GNFFT=$$n \
	    --Mdir $$dir/obj -o tb $(CDC_FFT_RTL) dv/unit/cdc_fft/tb_cdc_fft.sv >$$dir/build.log 2>&1 \
	    || { tail -20 $$dir/build.log; exit 1; }; \
	  (cd $$dir && ./obj/tb) >$$dir/sim.log 2>&1 || { tail -20 $$dir/sim.log; exit 1; }; \
	  python3 dv/unit/cdc_fft/run_fft.py check --nfft $$n --seed $(SEED) --dir $$dir \
	    | tee $$dir/check.log; \
	  grep -q '^PASS' $$dir/check.log; \
	done; echo "PASS cdc_fft (N=32 and N=128)"
