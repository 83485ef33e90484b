# M57 CPR scale's close flag set in a restart, by Yosys's passes from the
# repository root. The extra close after a restart copies the interrupted
# block's partial sums into the closed sums, but the restart also clears the
# load strobe, and the next strobe follows a closing beat whose own close
# reloads them. The flag, the closed sums and the gain stages are left
# unmatched (M57.blacklist), and equiv_simple proves every other signal in one
# clock. The 84 gain-register bits are not proved by the equiv passes, whose
# 17-clock induction over the gain stages does not finish. Instead the check
# in M57_close.sv proves by induction that both copies hold the same closed
# sums five clocks before every load, when apply_pipe_reg[9] is set, from a
# restart in the first clock on. The gain stages are the same five-clock
# pipeline without enables in both copies, and a block closed in LOCKED adds
# the held gain, which is equal in both copies from the restart on by the same
# argument. That step is not checked here.
# The gain registers are the only signals left unproven by equiv_simple, and
# the check takes every matched signal from the gold copy.
# The root tables are mapped to logic, because the SAT passes cannot take a
# memory.
read_slang -I rtl rtl/dvk_sat.v rtl/dvk_dmp_tree.v rtl/dvk_cpr_scale_group.v rtl/dvk_cpr_scale_rs_rom.v rtl/dvk_cpr_scale_sq_rom.v rtl/dvk_cpr_scale.v --top dvk_cpr_scale
prep -top dvk_cpr_scale
memory
memory_map
flatten
opt_clean
rename -top gold
design -stash gold
read_slang -I rtl rtl/dvk_sat.v rtl/dvk_dmp_tree.v rtl/dvk_cpr_scale_group.v rtl/dvk_cpr_scale_rs_rom.v rtl/dvk_cpr_scale_sq_rom.v build/eqy/M57/dvk_cpr_scale.v --top dvk_cpr_scale
prep -top dvk_cpr_scale
memory
memory_map
flatten
opt_clean
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/eqy/M57.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
select -set gains w:scale_reg_gold w:*u_group.gain_reg_gold %u %co1 t:$equiv %i
select -assert-count 84 @gains
equiv_status -assert t:$equiv @gains %d
equiv_remove -gold
expose -input w:g_pol[0].beat_power w:g_pol[1].beat_power
expose w:apply_pipe_reg w:add_pipe_reg w:last_pipe_reg w:close_reg_gold w:close_reg_gate w:g_pol[0].closed_reg_gold w:g_pol[0].closed_reg_gate w:g_pol[1].closed_reg_gold w:g_pol[1].closed_reg_gate
read_verilog -formal dv/mutants/eqy/M57_close.sv
hierarchy -top m57_close_check
proc
chformal -lower
flatten
opt_clean
sat -tempinduct -prove-asserts -seq 2 -set-at 1 init 1 -maxsteps 16 -verify m57_close_check
