UNIT_TESTS += chan

test-chan:
	python3 dv/unit/chan/check_chan.py
