UNIT_TESTS += cdc_bank

CDC_BANK_DIR := $(BUILD)/cdc_bank

# both sizes build side by side without C++ optimization, the runs are short
test-cdc_bank:
	@set -e; for n in 16 32; do \
	  dir=$(CDC_BANK_DIR)/n$$n; mkdir -p $$dir; rm -f $$dir/build.rc; \
	  ( $(VERILATOR) --binary --assert $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Irtl --top-module tb_cdc_bank -GNFFT=$$n \
	      -GSEED=$(SEED) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --Mdir $$dir/obj -o tb \
	      rtl/dvk_cdc_bank.v dv/sva/dvk_cdc_sva.sv dv/unit/cdc_bank/tb_cdc_bank.sv >$$dir/build.log 2>&1; \
	    echo $$? >$$dir/build.rc ) & \
	done; wait; \
	for n in 16 32; do \
	  dir=$(CDC_BANK_DIR)/n$$n; \
	  [ "$$(cat $$dir/build.rc)" = 0 ] || { tail -20 $$dir/build.log; exit 1; }; \
	  (cd $$dir && ./obj/tb $(VL_RAND) $(call cov_file,cdc_bank_n$$n)) 2>&1 | tee $$dir/sim.log; \
	  grep -q '^PASS' $$dir/sim.log; \
	  ! grep -qi 'assert' $$dir/sim.log; \
	done; echo "PASS cdc_bank (N=16 and N=32)"
