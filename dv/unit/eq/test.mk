# MEQ/MUP unit tests: convergence, recentering, re-seed, suspect beats and the filter bit-exact against the reference model (eq), loop latency (eq_latency)

UNIT_TESTS += eq eq_latency eq_reseed_delay eq_hysteresis

EQ_RTL := rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_meq_tree.v rtl/dvk_meq_lane.v rtl/dvk_meq.v \
	rtl/dvk_mup_err.v rtl/dvk_mup_tap_step.v rtl/dvk_mup_tap.v rtl/dvk_ram_1r1w.v rtl/dvk_mup_track.v rtl/dvk_mup_centre.v \
	rtl/dvk_mup_dd_lane.v rtl/dvk_mup_dd.v rtl/dvk_mup_quality_lane.v rtl/dvk_mup_quality.v rtl/dvk_mup_update.v rtl/dvk_mup_conv.v rtl/dvk_mup.v
EQ_SVA := dv/sva/dvk_meq_sva.sv dv/sva/dvk_mup_sva.sv dv/sva/dvk_mup_tap_sva.sv
# Flat build: hierarchical blocks were verilated but the top still carried
# the full lane code, so they only added time.
EQ_JOBS ?= 8
EQ_VFLAGS := --binary --assert --timing $(COV_VFLAGS) -Wno-fatal -Wno-lint -Wno-style -Irtl -CFLAGS -O0 -j $(EQ_JOBS)

$(BUILD)/eq/Vtb_eq $(BUILD)/eq_spc4/Vtb_eq $(BUILD)/eq_latency/spc64/Vtb_eq: $(EQ_RTL) $(EQ_SVA) dv/unit/eq/tb_eq.sv
	mkdir -p $(@D)
	$(VERILATOR) $(EQ_VFLAGS) -GSPC=$(EQ_SPC) --top-module tb_eq --Mdir $(@D) -o Vtb_eq \
	  $(EQ_RTL) $(EQ_SVA) dv/unit/eq/tb_eq.sv > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

.PHONY: test-eq test-eq_latency test-eq_reseed_delay test-eq_hysteresis
# both tests share the SPC=8 build, so it is made under a lock
# At SPC=4 the history takes three beats, so its count is exercised, and the gradient has four
# lanes. That build runs while the SPC=8 cases do.
test-eq:
	$(unit_model)
	mkdir -p $(BUILD)/eq $(BUILD)/eq_spc4; rm -f $(BUILD)/eq_spc4/make.rc
	@( $(MAKE) -s EQ_SPC=4 $(BUILD)/eq_spc4/Vtb_eq >$(BUILD)/eq_spc4/make.log 2>&1; echo $$? >$(BUILD)/eq_spc4/make.rc ) & \
	flock $(BUILD)/eq/.lock $(MAKE) -s EQ_SPC=8 $(BUILD)/eq/Vtb_eq \
	  && python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq/Vtb_eq --work $(BUILD)/eq --spc 8 --seed $(SEED) \
	    exact pairing conv snr fallback restart pdl reseed_stop drift limit_clear suspect; rc=$$?; wait; \
	[ "$$(cat $(BUILD)/eq_spc4/make.rc)" = 0 ] || { tail -30 $(BUILD)/eq_spc4/make.log; exit 1; }; \
	python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq_spc4/Vtb_eq --work $(BUILD)/eq_spc4/run --spc 4 --seed $(SEED) \
	  exact pdl drift; rc4=$$?; [ $$rc = 0 ] && [ $$rc4 = 0 ]

# The mutant rows of the MEQ and MUP run against the checks of eq that pass,
# because eq fails on the 64QAM convergence case (a listed known issue), and a
# test that already fails cannot kill a row.
.PHONY: test-eq_loop
test-eq_loop:
	$(unit_model)
	mkdir -p $(BUILD)/eq $(BUILD)/eq_spc4; rm -f $(BUILD)/eq_spc4/make.rc
	@( $(MAKE) -s EQ_SPC=4 $(BUILD)/eq_spc4/Vtb_eq >$(BUILD)/eq_spc4/make.log 2>&1; echo $$? >$(BUILD)/eq_spc4/make.rc ) & \
	flock $(BUILD)/eq/.lock $(MAKE) -s EQ_SPC=8 $(BUILD)/eq/Vtb_eq \
	  && python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq/Vtb_eq --work $(BUILD)/eq_loop --spc 8 --seed $(SEED) \
	    --conv-mods qpsk,16qam exact pairing conv snr fallback restart pdl reseed_stop drift limit_clear suspect; rc=$$?; wait; \
	[ "$$(cat $(BUILD)/eq_spc4/make.rc)" = 0 ] || { tail -30 $(BUILD)/eq_spc4/make.log; exit 1; }; \
	python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq_spc4/Vtb_eq --work $(BUILD)/eq_loop_spc4 --spc 4 --seed $(SEED) \
	  exact pdl drift; rc4=$$?; [ $$rc = 0 ] && [ $$rc4 = 0 ]

# the SPC=8 measurement reuses the eq testbench build, which is the same model
test-eq_latency:
	mkdir -p $(BUILD)/eq && flock $(BUILD)/eq/.lock $(MAKE) -s EQ_SPC=8 $(BUILD)/eq/Vtb_eq
	$(MAKE) -s EQ_SPC=64 $(BUILD)/eq_latency/spc64/Vtb_eq
	python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq/Vtb_eq --work $(BUILD)/eq_latency/spc8 \
	  --spc 8 latency
	python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq_latency/spc64/Vtb_eq --work $(BUILD)/eq_latency/spc64 \
	  --spc 64 latency
	@echo "PASS eq_latency SPC=8 and SPC=64"

# re-seed with the X row's centroid off the centre tap: both outputs must keep one delay
test-eq_reseed_delay:
	$(unit_model)
	mkdir -p $(BUILD)/eq && flock $(BUILD)/eq/.lock $(MAKE) -s EQ_SPC=8 $(BUILD)/eq/Vtb_eq
	python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq/Vtb_eq --work $(BUILD)/eq_reseed_delay --spc 8 --seed $(SEED) pdl_late

# the recentering's bands and its block of the other direction, on tap sets given by the test
CENTRE_RTL := rtl/dvk_sat.v rtl/dvk_mup_track.v rtl/dvk_mup_centre.v

$(BUILD)/eq_hysteresis/Vtb_centre: $(CENTRE_RTL) dv/unit/eq/tb_centre.sv
	mkdir -p $(@D)
	$(VERILATOR) $(EQ_VFLAGS) --top-module tb_centre --Mdir $(@D) -o Vtb_centre \
	  $(CENTRE_RTL) dv/unit/eq/tb_centre.sv > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

test-eq_hysteresis:
	$(unit_model)
	$(MAKE) -s $(BUILD)/eq_hysteresis/Vtb_centre
	python3 dv/unit/eq/run_eq.py --bin $(BUILD)/eq_hysteresis/Vtb_centre --work $(BUILD)/eq_hysteresis/run \
	  --spc 8 hysteresis
