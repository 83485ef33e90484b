# Sub-modules synthesized alone: module, unit, instance in the unit
slice_gearbox = dvk_rsm_gearbox dvk_rsm dvk_rsm.u_gearbox
slice_meq_lane = dvk_meq_lane dvk_meq dvk_meq.g_out[0].g_lane[0].u_lane
slice_mup_tap = dvk_mup_tap dvk_mup dvk_mup.u_update.g_filter[0].g_tap[0].u_tap
slice_cpr_metric = dvk_cpr_metric dvk_cpr dvk_cpr.u_search.g_mpol[0].g_mlane[0].u_metric
slice_cpr_prefix = dvk_cpr_prefix dvk_cpr dvk_cpr.u_search.g_wpol[0].g_wtest[0].u_prefix
slice_cpr_window = dvk_cpr_window dvk_cpr dvk_cpr.u_search.g_wpol[0].g_wtest[0].u_window
slice_cpr_min = dvk_cpr_min dvk_cpr dvk_cpr.u_search.g_npol[0].g_nlane[0].g_plain.u_min
slice_cpr_min_fast = dvk_cpr_min dvk_cpr dvk_cpr.u_search.g_npol[0].g_nlane[0].g_fast.u_min_fast
slice_cpr_unwrap = dvk_cpr_unwrap dvk_cpr dvk_cpr.u_blind.g_upol[0].u_unwrap
slice_cpr_pa = dvk_cpr_pa dvk_cpr dvk_cpr.u_handover.u_pa
slice_cpr_pa_slot = dvk_cpr_pa_slot dvk_cpr dvk_cpr.u_handover.u_pa.g_pol[0].u_slot
slice_cpr_pa_angle = dvk_cpr_pa_angle dvk_cpr dvk_cpr.u_handover.u_pa.g_pol[0].u_angle
slice_cpr_pa_interp = dvk_cpr_pa_interp dvk_cpr dvk_cpr.u_handover.u_pa.g_pol[0].u_interp
slice_frm_corr = dvk_frm_corr dvk_frm dvk_frm.g_corr[0].u_corr
slice_dmp_scale = dvk_dmp_scale dvk_dmp dvk_dmp.g_pol[0].u_llr.u_scale
slice_dmp_dim = dvk_dmp_dim dvk_dmp dvk_dmp.g_sym[0].u_dim_i
slice_fft_bfly = dvk_cdc_bfly dvk_cdc dvk_cdc.g_pol[0].u_fft.g_stage[0].g_bfly[0].u_bfly
slice_cdc_cmul = dvk_cdc_cmul dvk_cdc dvk_cdc.g_comp.g_pol_comp[0].g_bin[0].u_cmul
slice_mup_track = dvk_mup_track dvk_mup dvk_mup.u_centre.u_track
slice_foe_ramp = dvk_foe_ramp_lane dvk_foe dvk_foe.g_lane[63].u_ramp
slice_foe_lane = dvk_foe_lane dvk_foe dvk_foe.g_lane[0].g_pol[0].u_lane
slice_mup_store = dvk_ram_1r1w dvk_mup dvk_mup.u_store
slice_mup_out_store = dvk_ram_1r1w dvk_mup dvk_mup.u_out_store
slice_cdc_coef_lane = dvk_cdc_coef_lane dvk_cdc dvk_cdc.g_comp.u_coef.g_lane[0].u_lane
slice_ted_cordic = dvk_ted_cordic dvk_ted dvk_ted.u_cordic
slice_ted_isqrt = dvk_ted_isqrt dvk_ted dvk_ted.u_isqrt
# The pilot-aided rotator's product is named at its first instance, in the
# blind rotator, because slang dumps only that one in full (same parameters).
slice_cpr_pa_rot = dvk_cpr_product dvk_cpr dvk_cpr.u_blind.g_rpol[0].g_rlane[0].u_rot.u_product
slice_frm_align = dvk_frm_align dvk_frm dvk_frm.u_align
slice_frm_hold = dvk_frm_hold dvk_frm dvk_frm.g_checks.u_hold
slice_rsm_farrow = dvk_rsm_farrow dvk_rsm dvk_rsm.g_lane[0].g_part[0].u_farrow
slice_mup_centre = dvk_mup_centre dvk_mup dvk_mup.u_centre
slice_cdc_bank = dvk_cdc_bank dvk_cdc dvk_cdc.g_comp.u_bank
slice_dmp_meas = dvk_dmp_meas dvk_dmp dvk_dmp.g_pol[0].u_llr.u_meas
slice_foe_coarse = dvk_foe_coarse dvk_foe dvk_foe.u_coarse
slice_foe_pow4 = dvk_foe_pow4 dvk_foe dvk_foe.u_coarse.g_pow[0].u_pow4
slice_mup_dd_lane = dvk_mup_dd_lane dvk_mup dvk_mup.u_dd.g_lane[0].u_lane
slice_mup_quality_lane = dvk_mup_quality_lane dvk_mup dvk_mup.u_quality.g_lane[0].u_lane
slice_mup_tap_step = dvk_mup_tap_step dvk_mup dvk_mup.u_update.g_filter[0].g_tap[0].u_tap.u_step
slice_cpr_scale = dvk_cpr_scale dvk_cpr dvk_cpr.u_scale

# Context wrappers (syn/context) around a slice instance, with its parameters
slice_fft_bfly_context = dvk_cdc_bfly_context dvk_cdc dvk_cdc.g_pol[0].u_fft.g_stage[0].g_bfly[0].u_bfly
slice_cdc_cmul_context = dvk_cdc_cmul_context dvk_cdc dvk_cdc.g_comp.g_pol_comp[0].g_bin[0].u_cmul
slice_mup_tap_context = dvk_mup_tap_context dvk_mup dvk_mup.u_update.g_filter[0].g_tap[0].u_tap
slice_cpr_metric_context = dvk_cpr_metric_context dvk_cpr dvk_cpr.u_search.g_mpol[0].g_mlane[0].u_metric
slice_mup_dd_lane_context = dvk_mup_dd_lane_context dvk_mup dvk_mup.u_dd.g_lane[0].u_lane
