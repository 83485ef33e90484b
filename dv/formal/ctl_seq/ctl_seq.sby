# Sequencer bounds at TIME_W = 5 with every timeout at most 6 clocks.
# k-induction at depth 12 gives an unbounded proof when it passes.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --top ctl_seq_formal -I . dvk_ctl_seq.v ctl_seq_formal.sv
prep -top ctl_seq_formal

[files]
../../../rtl/dvk_defs.vh
../../../rtl/dvk_ctl_seq.v
ctl_seq_formal.sv
