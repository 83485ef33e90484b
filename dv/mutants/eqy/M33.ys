# M33 FRM check slot pipeline loop, by Yosys's equivalence passes from the
# repository root, as M30
read_slang -I rtl rtl/dvk_frm_popcount.v rtl/dvk_ram_1r1w.v rtl/dvk_frm_check.v --top dvk_frm_check
prep -top dvk_frm_check
memory
opt_clean
flatten
opt_clean
rename -top gold
design -stash gold
read_slang -I rtl rtl/dvk_frm_popcount.v rtl/dvk_ram_1r1w.v build/eqy/M33/dvk_frm_check.v --top dvk_frm_check
prep -top dvk_frm_check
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
