# Saturation proof: the saturate and round-then-saturate helpers against a
# 32-bit reference, for every input (combinational, so the proof is complete)
FORMAL_TESTS += sat

SAT_FORMAL_DIR := $(BUILD)/sat_formal

formal-sat:
	@mkdir -p $(SAT_FORMAL_DIR)
	@sby -f -d $(SAT_FORMAL_DIR)/run dv/formal/sat/sat.sby >$(SAT_FORMAL_DIR)/sby.log 2>&1 \
	  || { tail -20 $(SAT_FORMAL_DIR)/sby.log; echo "FAIL formal-sat"; exit 1; }
	@grep -q 'DONE (PASS' $(SAT_FORMAL_DIR)/sby.log \
	  && echo "PASS formal-sat: saturation never wraps, proved for every input" \
	  || { tail -20 $(SAT_FORMAL_DIR)/sby.log; echo "FAIL formal-sat"; exit 1; }
