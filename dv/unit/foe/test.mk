UNIT_TESTS += foe

test-foe:
	python3 dv/unit/foe/run_foe.py
