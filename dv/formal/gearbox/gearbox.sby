[tasks]
counts
order

[options]
mode prove

[engines]
abc pdr

[script]
counts: read_slang -DFORMAL gearbox_formal.sv dvk_rsm_gearbox.v --top gearbox_formal -G NO_DROP=0
order: read_slang -DFORMAL gearbox_formal.sv dvk_rsm_gearbox.v --top gearbox_formal -G NO_DROP=1
prep -top gearbox_formal

[files]
gearbox_formal.sv
../../../rtl/dvk_rsm_gearbox.v
