# M16 equalizer lane sign extension, by Yosys's equivalence passes from the
# repository root
read_slang -Irtl rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_meq_tree.v rtl/dvk_meq_lane.v --top dvk_meq_lane
prep -top dvk_meq_lane
memory
flatten
opt_clean
rename -top gold
design -stash gold
read_slang -Irtl rtl/dvk_sat.v rtl/dvk_rnd_sat.v rtl/dvk_meq_tree.v build/eqy/M16/dvk_meq_lane.v --top dvk_meq_lane
prep -top dvk_meq_lane
memory
flatten
opt_clean
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
