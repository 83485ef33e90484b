# Sequencer bound and return-after-loss proof
FORMAL_TESTS += ctl_seq

.PHONY: formal-ctl_seq
formal-ctl_seq:
	mkdir -p $(BUILD)/ctl_seq
	cd dv/formal/ctl_seq && sby -f -d $(abspath $(BUILD))/ctl_seq/prove ctl_seq.sby > /dev/null
	@grep -q 'DONE (PASS' $(BUILD)/ctl_seq/prove/logfile.txt && echo "PASS formal ctl_seq" \
	  || { tail -20 $(BUILD)/ctl_seq/prove/logfile.txt; echo "FAIL formal ctl_seq"; exit 1; }
