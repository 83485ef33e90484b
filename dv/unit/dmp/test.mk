# DMP unit test: LLRs, erasures, packing and noise variance against the reference model
UNIT_TESTS += dmp

DMP_SRC := rtl/dvk_dmp.v rtl/dvk_dmp_estimate.v rtl/dvk_dmp_dim.v rtl/dvk_dmp_meas.v rtl/dvk_dmp_scale.v \
  rtl/dvk_dmp_tree.v rtl/dvk_dmp_recip_rom.v rtl/dvk_rnd_sat.v rtl/dvk_sat.v
DMP_TB := dv/unit/dmp/tb_dmp.sv dv/sva/dvk_dmp_sva.sv
# the builds run side by side and without C++ optimization, the simulations are short
DMP_VFLAGS := --binary --assert --timing $(COV_VFLAGS) $(VL_XFLAGS) -Wno-fatal -Wno-lint -Wno-style -j 4 -Irtl --top-module tb_dmp \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# QAM64_EN values; the mutant runner takes 1 only
DMP_QAM64 ?= 1 0
# SPC values: the default size and the product size
DMP_SIZES ?= $(sort $(SPC) 64)

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

# Every size and build makes its stimulus and then its simulation in a job of
# its own. A failed check of the model in the stimulus fails the test only after
# the design has been compared with the model.
.PHONY: test-dmp
test-dmp:
	$(unit_model)
	rm -rf $(BUILD)/dmp
	@set -e; for n in $(DMP_SIZES); do for q in $(DMP_QAM64); do \
	  dir=$(BUILD)/dmp/spc$${n}_qam64_$$q; mkdir -p $$dir; \
	  ( python3 dv/unit/dmp/dmp_stim.py --spc $$n --seed $(SEED) --qam64 $$q --out $$dir >$$dir/stim.log 2>&1 \
	      || touch $$dir/stim.failed; \
	    verilator $(DMP_VFLAGS) -GSPC=$$n -GQAM64_EN=$$q -Mdir $$dir/obj -o tb $(DMP_TB) $(DMP_SRC) \
	      >$$dir/build.log 2>&1; echo $$? >$$dir/build.rc ) & \
	done; done; wait; \
	fail=0; for n in $(DMP_SIZES); do for q in $(DMP_QAM64); do \
	  dir=$(BUILD)/dmp/spc$${n}_qam64_$$q; \
	  cat $$dir/stim.log; \
	  [ -f $$dir/dmp_expect.txt ] || exit 1; \
	  [ "$$(cat $$dir/build.rc)" = 0 ] || { tail -20 $$dir/build.log; exit 1; }; \
	  (cd $$dir && ./obj/tb $(VL_RAND) $(call cov_file,dmp_spc$${n}_qam64_$$q)) | tee $$dir/run.log; \
	  grep -q '^PASS' $$dir/run.log || fail=1; \
	  [ ! -f $$dir/stim.failed ] || fail=1; \
	  ! grep -q 'Assertion failed\|%Error' $$dir/run.log || fail=1; \
	done; done; [ $$fail = 0 ]; echo "PASS dmp (SPC=$(DMP_SIZES), QAM64_EN=$(DMP_QAM64))"
