[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang sat_formal.sv dvk_sat.v dvk_rnd_sat.v --top sat_formal
prep -top sat_formal

[files]
dv/formal/sat/sat_formal.sv
rtl/dvk_sat.v
rtl/dvk_rnd_sat.v
