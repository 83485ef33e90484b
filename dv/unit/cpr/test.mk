UNIT_TESTS += cpr

test-cpr:
	python3 dv/unit/cpr/run_cpr.py
