[options]
mode bmc
depth 32

[engines]
smtbmc yices

[script]
read_slang dvk_cdc_bank.v cdc_bank_formal.sv --top cdc_bank_formal
prep -top cdc_bank_formal

[files]
rtl/dvk_cdc_bank.v
dv/formal/cdc_bank/cdc_bank_formal.sv
