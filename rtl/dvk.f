+incdir+rtl
rtl/dvk_rst_sync.v
rtl/dvk_ram_1r1w.v
rtl/dvk_sat.v
rtl/dvk_rnd_sat.v
rtl/dvk_delay.v
rtl/dvk_fe_tree.v
rtl/dvk_fe.v
rtl/dvk_cdc_qcos_rom.v
rtl/dvk_cdc_bfly.v
rtl/dvk_cdc_fft.v
rtl/dvk_cdc_cmul.v
rtl/dvk_cdc_bank.v
rtl/dvk_cdc_coef_lane.v
rtl/dvk_cdc_coef.v
rtl/dvk_cdc_ofs.v
rtl/dvk_cdc_scan.v
rtl/dvk_cdc.v
rtl/dvk_ted_atan.v
rtl/dvk_ted_cordic.v
rtl/dvk_ted_isqrt.v
rtl/dvk_ted.v
rtl/dvk_rsm_farrow.v
rtl/dvk_rsm_gearbox.v
rtl/dvk_rsm.v
rtl/dvk_meq_tree.v
rtl/dvk_meq_lane.v
rtl/dvk_meq.v
rtl/dvk_mup_err.v
rtl/dvk_mup_tap_step.v
rtl/dvk_mup_tap.v
rtl/dvk_mup_track.v
rtl/dvk_mup_centre.v
rtl/dvk_mup_dd_lane.v
rtl/dvk_mup_dd.v
rtl/dvk_mup_quality_lane.v
rtl/dvk_mup_quality.v
rtl/dvk_mup_update.v
rtl/dvk_mup_conv.v
rtl/dvk_mup.v
rtl/dvk_foe_sincos.v
rtl/dvk_foe_atan.v
rtl/dvk_foe_lane.v
rtl/dvk_foe_ramp_lane.v
rtl/dvk_foe_pow4.v
rtl/dvk_foe_coarse.v
rtl/dvk_foe.v
rtl/dvk_cpr_cossin.v
rtl/dvk_cpr_test_phase.v
rtl/dvk_cpr_metric.v
rtl/dvk_cpr_slice.v
rtl/dvk_cpr_dist.v
rtl/dvk_cpr_prefix.v
rtl/dvk_cpr_window.v
rtl/dvk_cpr_window_tap.v
rtl/dvk_cpr_min.v
rtl/dvk_cpr_unwrap.v
rtl/dvk_cpr_product.v
rtl/dvk_cpr_rot.v
rtl/dvk_cpr_cand.v
rtl/dvk_cpr_hist.v
rtl/dvk_cpr_vpipe.v
rtl/dvk_cpr_pa_sum.v
rtl/dvk_cpr_pa_slot.v
rtl/dvk_cpr_pa_angle.v
rtl/dvk_cpr_pa_interp.v
rtl/dvk_cpr_pa.v
rtl/dvk_cpr_scale_rs_rom.v
rtl/dvk_cpr_scale_sq_rom.v
rtl/dvk_cpr_scale_group.v
rtl/dvk_cpr_scale.v
rtl/dvk_cpr_search.v
rtl/dvk_cpr_decide.v
rtl/dvk_cpr_blind.v
rtl/dvk_cpr_handover.v
rtl/dvk_cpr.v
rtl/dvk_frm_popcount.v
rtl/dvk_frm_corr.v
rtl/dvk_frm_align.v
rtl/dvk_frm_check.v
rtl/dvk_frm_hold.v
rtl/dvk_frm_seq.v
rtl/dvk_frm.v
rtl/dvk_dmp_tree.v
rtl/dvk_dmp_dim.v
rtl/dvk_dmp_meas.v
rtl/dvk_dmp_recip_rom.v
rtl/dvk_dmp_scale.v
rtl/dvk_dmp_estimate.v
rtl/dvk_dmp.v
rtl/dvk_ctl_log2.v
rtl/dvk_ctl_snr.v
rtl/dvk_ctl_seq.v
rtl/dvk_ctl_dgd.v
rtl/dvk_ctl_snap.v
rtl/dvk_ctl_cfg.v
rtl/dvk_ctl_regs.v
rtl/dvk_ctl.v
rtl/dvk_top.v
