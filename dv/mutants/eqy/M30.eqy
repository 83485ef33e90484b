# M30 correlator threshold loop, run from the repository root through eqy.mk
[gold]
read_slang -Irtl rtl/dvk_frm_popcount.v rtl/dvk_frm_corr.v --top dvk_frm_corr
prep -top dvk_frm_corr

[gate]
read_slang -Irtl rtl/dvk_frm_popcount.v build/eqy/M30/dvk_frm_corr.v --top dvk_frm_corr
prep -top dvk_frm_corr

[strategy sat]
use sat
depth 5
