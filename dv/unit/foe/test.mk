UNIT_TESTS += foe

unit_model = $(if $(DVK_UNIT),true,$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit)

test-foe:
	$(unit_model)
	python3 dv/unit/foe/run_foe.py
