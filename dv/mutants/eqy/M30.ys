# M30 correlator threshold loop, by Yosys's equivalence passes from the
# repository root; eqy's partitioning of the popcount trees did not converge
read_slang rtl/dvk_frm_popcount.v rtl/dvk_frm_corr.v --top dvk_frm_corr
prep -top dvk_frm_corr
memory
opt_clean
flatten
opt_clean
rename -top gold
design -stash gold
read_slang rtl/dvk_frm_popcount.v build/eqy/M30/dvk_frm_corr.v --top dvk_frm_corr
prep -top dvk_frm_corr
memory
opt_clean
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
