UNIT_TESTS += cpr

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

test-cpr:
	$(unit_model)
	python3 dv/unit/cpr/run_cpr.py
