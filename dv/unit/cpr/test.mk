UNIT_TESTS += cpr

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

test-cpr:
	$(unit_model)
	python3 dv/unit/cpr/run_cpr.py

# the restarts next to a slot end of the pilot-aided cases alone, a short run of what cpr runs at its end
TOP_TESTS += cpr_restart_slot
LONG_TESTS += cpr_restart_slot

test-cpr_restart_slot:
	$(unit_model)
	CPR_PHASES=32 CPR_CASES=restart_slot python3 dv/unit/cpr/run_cpr.py
