UNIT_TESTS += cpr cpr_restart cpr_pilot

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

# The cases run in three tests side by side, which share the testbench builds: cpr (random channels,
# directed unwrap steps, input scale), cpr_restart (the restart sweep) and cpr_pilot (slip requests and
# the pilot-aided cases). A part draws the stimulus of the parts before it again, so every case sees
# the stimulus of one run through all three.
CPR_PHASES ?= 32 16
export CPR_PHASES
cpr_bin = $(BUILD)/cpr/obj$(if $(filter 32,$(1)),,$(1))/tb_cpr
CPR_BUILD_DEPS := $(wildcard rtl/*.v rtl/*.vh) dv/sva/dvk_cpr_sva.sv dv/unit/cpr/tb_cpr.sv

$(call cpr_bin,32): CPR_BUILD_PHASES := 32
$(call cpr_bin,16): CPR_BUILD_PHASES := 16
$(call cpr_bin,32) $(call cpr_bin,16): $(CPR_BUILD_DEPS)
	CPR_PHASES=$(CPR_BUILD_PHASES) CPR_BUILD_ONLY=1 python3 dv/unit/cpr/run_cpr.py

cpr_make = mkdir -p $(BUILD)/cpr && $(foreach phases,$(1),flock $(BUILD)/cpr/.lock_$(phases) $(MAKE) -s $(call cpr_bin,$(phases)) &&) true
cpr_part = CPR_PART=$(1) CPR_BIN=$(call cpr_bin,32) $(if $(filter 16,$(CPR_PHASES)),CPR_BIN16=$(call cpr_bin,16)) \
  python3 dv/unit/cpr/run_cpr.py

.PHONY: test-cpr test-cpr_restart test-cpr_pilot test-cpr_restart_slot

# B=16 first, so that it builds while another part builds B=32
test-cpr:
	$(unit_model)
	$(call cpr_make,$(filter 16,$(CPR_PHASES)) 32)
	$(call cpr_part,channels)

test-cpr_restart:
	$(unit_model)
	$(call cpr_make,32)
	$(call cpr_part,restart)

test-cpr_pilot:
	$(unit_model)
	$(call cpr_make,32)
	$(call cpr_part,pilot)

# the restarts next to a slot end of the pilot-aided cases alone, a short run of what cpr_pilot runs at its end
TOP_TESTS += cpr_restart_slot
LONG_TESTS += cpr_restart_slot

test-cpr_restart_slot:
	$(unit_model)
	CPR_PHASES=32 CPR_CASES=restart_slot python3 dv/unit/cpr/run_cpr.py
