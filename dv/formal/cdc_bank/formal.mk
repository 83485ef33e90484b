FORMAL_TESTS += cdc_bank

CDC_BANK_FORMAL_DIR := $(BUILD)/cdc_bank_formal

formal-cdc_bank:
	@mkdir -p $(CDC_BANK_FORMAL_DIR)
	@sby -f -d $(CDC_BANK_FORMAL_DIR)/run dv/formal/cdc_bank/cdc_bank.sby >$(CDC_BANK_FORMAL_DIR)/sby.log 2>&1 \
	  || { tail -20 $(CDC_BANK_FORMAL_DIR)/sby.log; echo "FAIL formal-cdc_bank"; exit 1; }
	@grep -q 'DONE (PASS' $(CDC_BANK_FORMAL_DIR)/sby.log \
	  && echo "PASS formal-cdc_bank: bank copy never mixes builds, BMC depth 32 at N=16" \
	  || { tail -20 $(CDC_BANK_FORMAL_DIR)/sby.log; echo "FAIL formal-cdc_bank"; exit 1; }
