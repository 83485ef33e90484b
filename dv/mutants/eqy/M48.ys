# M48 control unit's sampled bad-measure flag reset value, by Yosys's
# equivalence passes from the repository root. The flag and its name inside
# the sequencer are left unmatched (M48.blacklist), because the two copies
# differ in it in every clock of reset, and equiv_struct leaves the cells that
# drive it alone. The snapshot RAM stays a black box on both sides, which
# equiv_struct pairs, because the SAT passes cannot take the memory.
read_slang -I rtl rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_ctl_log2.v rtl/dvk_ctl_snr.v rtl/dvk_ctl_seq.v rtl/dvk_ctl_cfg.v rtl/dvk_ctl_regs.v rtl/dvk_ctl_dgd.v rtl/dvk_ctl_snap.v rtl/dvk_ram_1r1w.v rtl/dvk_ctl.v --top dvk_ctl --blackboxed-module dvk_ram_1r1w
prep -top dvk_ctl
memory
flatten
opt_clean
rename -top gold
design -stash gold
read_slang -I rtl rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_ctl_log2.v rtl/dvk_ctl_snr.v rtl/dvk_ctl_seq.v rtl/dvk_ctl_cfg.v rtl/dvk_ctl_regs.v rtl/dvk_ctl_dgd.v rtl/dvk_ctl_snap.v rtl/dvk_ram_1r1w.v build/eqy/M48/dvk_ctl.v --top dvk_ctl --blackboxed-module dvk_ram_1r1w
prep -top dvk_ctl
memory
flatten
opt_clean
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/eqy/M48.blacklist gold gate equiv
hierarchy -top equiv
equiv_struct -icells * w:dq_bad_reg_gold w:dq_bad_reg_gate %u %ci3 %d
equiv_simple
equiv_induct -seq 2
equiv_status -assert
