# Gearbox proof at SPC=4 with 6-bit sequence tags, unbounded (abc pdr)
FORMAL_TESTS += gearbox

.PHONY: formal-gearbox
formal-gearbox:
	mkdir -p $(BUILD)/gearbox
	cd dv/formal/gearbox && sby -f --prefix $(abspath $(BUILD))/gearbox/formal gearbox.sby
	@grep -q "DONE (PASS" $(BUILD)/gearbox/formal_counts/logfile.txt && \
	  grep -q "DONE (PASS" $(BUILD)/gearbox/formal_order/logfile.txt && echo "PASS formal-gearbox"
