# M46 sequencer collapse flag reset value, by Yosys's equivalence passes from
# the repository root. The flag is left unmatched (M46.blacklist), because the
# two copies differ in it in every clock of reset.
read_slang -I rtl rtl/dvk_ctl_seq.v --top dvk_ctl_seq
prep -top dvk_ctl_seq
flatten
opt_clean
rename -top gold
design -stash gold
read_slang -I rtl build/eqy/M46/dvk_ctl_seq.v --top dvk_ctl_seq
prep -top dvk_ctl_seq
flatten
opt_clean
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/eqy/M46.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
