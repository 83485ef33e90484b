# M11 retry counter clear, run from the repository root through eqy.mk
[gold]
read_slang -Irtl rtl/dvk_ctl_cfg.v rtl/dvk_ctl_regs.v --top dvk_ctl_regs
prep -top dvk_ctl_regs

[gate]
read_slang -Irtl rtl/dvk_ctl_cfg.v build/eqy/M11/dvk_ctl_regs.v --top dvk_ctl_regs
prep -top dvk_ctl_regs

[strategy sat]
use sat
depth 5
