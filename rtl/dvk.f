+incdir+rtl
rtl/dvk_rst_sync.v
rtl/dvk_ram_sp.v
rtl/dvk_sat.v
rtl/dvk_rnd_sat.v
rtl/dvk_fe.v
rtl/dvk_cdc.v
rtl/dvk_ted.v
rtl/dvk_rsm.v
rtl/dvk_meq.v
rtl/dvk_mup.v
rtl/dvk_foe.v
rtl/dvk_cpr.v
rtl/dvk_frm.v
rtl/dvk_dmp.v
rtl/dvk_ctl.v
rtl/dvk_top.v
