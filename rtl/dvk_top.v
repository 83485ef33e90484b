// Dannevirke-DSP receive DSP: ADC beats in, max-log LLRs out on AXI4-Stream.
// One clock domain. The external reset passes through the synchronizer wrapper
// and every unit registers it once more, so its fanout never sets the clock.
module dvk_top #(
    parameter integer SPC = 64,
    parameter integer NFFT = 256,
    parameter integer CDC_EN = 1,
    parameter integer QAM64_EN = 1,
    parameter integer SNAP_EN = 1
) (
    clk,
    rst_n,
    adc_valid,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    irq
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;
  localparam integer ADC_BUS_W = 2 * SPC * DVK_ADC_W;
  localparam integer SMP_BUS_W = 2 * 2 * SPC * 2 * DVK_SMP_W;
  localparam integer SYM_BUS_W = 2 * SPC * 2 * DVK_SYM_W;
  localparam integer BIN_BUS_W = 2 * NFFT * 2 * DVK_BIN_W;
  localparam integer WIN_BUS_W = 2 * (2 * GRAD_LANES + DVK_NTAP - 1) * 2 * DVK_SMP_W;
  localparam integer TAP_BUS_W = 4 * DVK_NTAP * 2 * DVK_TAP_W;
  localparam integer DEC_BUS_W = 2 * GRAD_LANES * 2 * DVK_SYM_W;
  localparam integer DPH_BUS_W = 2 * GRAD_LANES * 2 * DVK_PHS_W;
  localparam integer FPH_BUS_W = GRAD_LANES * 2 * DVK_PHS_W;
  localparam integer LLR_BUS_W = SPC * 2 * DVK_LLR_SLOTS * DVK_LLR_W;

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire [ADC_BUS_W-1:0] adc_xi;
  input wire [ADC_BUS_W-1:0] adc_xq;
  input wire [ADC_BUS_W-1:0] adc_yi;
  input wire [ADC_BUS_W-1:0] adc_yq;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [DVK_APB_AW-1:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire m_axis_tvalid;
  output wire [LLR_BUS_W-1:0] m_axis_tdata;
  output wire [2*SPC:0] m_axis_tuser;
  output wire irq;

  // reset
  wire rst_sync_n;

  // control and configuration
  wire acq_restart;
  wire [DVK_ST_W-1:0] seq_state;
  wire [1:0] cfg_mod;
  wire cfg_pilots;
  wire [4*DVK_SKEW_W-1:0] cfg_skew;
  wire [DVK_POW_W-1:0] cfg_los_level;
  wire [3:0] clip_clear;
  wire [1:0] cfg_cd_mode;
  wire [DVK_CD_W-1:0] cfg_cd_span;
  wire [DVK_CD_RANGE_W-1:0] cfg_cd_range;
  wire [DVK_TONE_W-1:0] cfg_tone_thr;
  wire [3:0] cfg_foe_len;
  wire [3:0] cfg_pa_len;
  wire force_erase;

  // unit status
  wire los;
  wire fe_settled;
  wire [4*DVK_CNT_W-1:0] clip_cnt;
  wire [DVK_CD_W-1:0] cd_est;
  wire cd_done;
  wire cd_fail;
  wire tim_lock;
  wire tim_loss;
  wire gb_overflow;
  wire eq_conv;
  wire [DVK_FO_W-1:0] fo_est;
  wire fo_done;
  wire frm_sync;
  wire frm_loss;
  wire frm_degen;
  wire [1:0] frm_slip;
  wire mon_valid;
  wire [2*DVK_POW_W-1:0] sig_pow;
  wire [2*DVK_POW_W-1:0] noise_var;
  wire [2*DVK_POW_W-1:0] mon_sig_pow;
  wire [2*DVK_POW_W-1:0] mon_noise_var;

  // fe -> cdc samples
  wire fe_smp_valid;
  wire [SMP_BUS_W-1:0] fe_smp_data;
  wire fe_smp_suspect;

  // cdc -> rsm samples, cdc -> ted bins
  wire cdc_smp_valid;
  wire [SMP_BUS_W-1:0] cdc_smp_data;
  wire cdc_smp_suspect;
  wire cdc_bin_valid;
  wire [BIN_BUS_W-1:0] cdc_bin_data;
  wire cdc_bin_bank;
  wire [DVK_OFS_W-1:0] cdc_bin_offset;

  // ted -> rsm timing, ted -> cdc tone metric
  wire ted_tim_valid;
  wire [DVK_MU_W-1:0] ted_tim_mu;
  wire [DVK_STEP_W-1:0] ted_tim_step;
  wire ted_tone_valid;
  wire [DVK_TONE_W-1:0] ted_tone_metric;
  wire ted_tone_bank;

  // rsm -> meq symbol-spaced pairs
  wire rsm_pair_valid;
  wire [SMP_BUS_W-1:0] rsm_pair_data;
  wire rsm_pair_suspect;

  // meq -> foe symbols, meq -> mup input windows
  wire meq_sym_valid;
  wire [SYM_BUS_W-1:0] meq_sym_data;
  wire [DVK_BEAT_W-1:0] meq_sym_beat;
  wire meq_sym_suspect;
  wire meq_win_valid;
  wire [WIN_BUS_W-1:0] meq_win_data;
  wire [DVK_BEAT_W-1:0] meq_win_beat;
  wire [2:0] meq_win_offset;

  // mup -> meq taps
  wire mup_tap_valid;
  wire [TAP_BUS_W-1:0] mup_tap_data;
  wire [2:0] mup_tap_offset;

  wire mup_tap_limit;
  wire mup_reseed_event;
  wire cfg_recentre_en;
  wire cfg_reseed_en;
  wire cfg_track_en;
  wire mup_dq_valid;
  wire [DVK_DQ_W-1:0] mup_dq_level;

  // foe -> cpr symbols
  wire foe_sym_valid;
  wire [SYM_BUS_W-1:0] foe_sym_data;
  wire [DVK_BEAT_W-1:0] foe_sym_beat;
  wire foe_sym_suspect;
  wire [FPH_BUS_W-1:0] foe_sym_phasor;

  // cpr -> frm symbols, cpr -> mup decisions, cpr -> foe residual phase
  wire cpr_sym_valid;
  wire [SYM_BUS_W-1:0] cpr_sym_data;
  wire [DVK_BEAT_W-1:0] cpr_sym_beat;
  wire cpr_sym_suspect;
  wire cpr_sym_mode;
  wire [3:0] cpr_sym_turn;
  wire cpr_dec_valid;
  wire [DVK_BEAT_W-1:0] cpr_dec_beat;
  wire [DEC_BUS_W-1:0] cpr_dec_data;
  wire [DPH_BUS_W-1:0] cpr_dec_phasor;
  wire cpr_res_valid;
  wire [DVK_RES_W-1:0] cpr_res_phase;
  wire [1:0] cpr_pa_mode;
  wire [2*DVK_SCALE_W-1:0] cpr_scale;
  wire [2*SPC-1:0] cpr_sym_jump;
  wire cfg_wj_en;
  wire [4:0] cfg_wj_thr;

  // frm -> dmp frame, frm -> cpr timebase, frm -> foe correction
  wire frm_frm_valid;
  wire [SYM_BUS_W-1:0] frm_frm_data;
  wire [2*SPC-1:0] frm_frm_erase;
  wire [2*SPC-1:0] frm_frm_known;
  wire [4*SPC-1:0] frm_frm_ref;
  wire frm_frm_start;
  wire [2*DVK_SF_W-1:0] frm_tb_offset;
  wire frm_tb_swap;
  wire [1:0] frm_tb_conj;
  wire [1:0] frm_tb_sync;
  wire frm_slip_valid;
  wire frm_slip_pol;
  wire [1:0] frm_slip_turn;
  wire frm_fcorr_valid;
  wire frm_fcorr_sign;

  dvk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  dvk_fe #(
      .SPC(SPC)
  ) u_fe (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .acq_restart  (acq_restart),
      .s_adc_valid  (adc_valid),
      .s_adc_xi     (adc_xi),
      .s_adc_xq     (adc_xq),
      .s_adc_yi     (adc_yi),
      .s_adc_yq     (adc_yq),
      .cfg_skew     (cfg_skew),
      .cfg_los_level(cfg_los_level),
      .clip_clear   (clip_clear),
      .m_smp_valid  (fe_smp_valid),
      .m_smp_data   (fe_smp_data),
      .m_smp_suspect(fe_smp_suspect),
      .los          (los),
      .fe_settled   (fe_settled),
      .clip_cnt     (clip_cnt)
  );

  dvk_cdc #(
      .SPC   (SPC),
      .NFFT  (NFFT),
      .CDC_EN(CDC_EN)
  ) u_cdc (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .s_smp_valid  (fe_smp_valid),
      .s_smp_data   (fe_smp_data),
      .s_smp_suspect(fe_smp_suspect),
      .cfg_cd_mode  (cfg_cd_mode),
      .cfg_cd_span  (cfg_cd_span),
      .cfg_cd_range (cfg_cd_range),
      .s_tone_valid (ted_tone_valid),
      .s_tone_metric(ted_tone_metric),
      .s_tone_bank  (ted_tone_bank),
      .m_smp_valid  (cdc_smp_valid),
      .m_smp_data   (cdc_smp_data),
      .m_smp_suspect(cdc_smp_suspect),
      .m_bin_valid  (cdc_bin_valid),
      .m_bin_data   (cdc_bin_data),
      .m_bin_bank   (cdc_bin_bank),
      .m_bin_offset (cdc_bin_offset),
      .cd_est       (cd_est),
      .cd_done      (cd_done),
      .cd_fail      (cd_fail)
  );

  dvk_ted #(
      .SPC (SPC),
      .NFFT(NFFT)
  ) u_ted (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_tone_thr (cfg_tone_thr),
      .gb_overflow  (gb_overflow),
      .s_bin_valid  (cdc_bin_valid),
      .s_bin_data   (cdc_bin_data),
      .s_bin_bank   (cdc_bin_bank),
      .s_bin_offset (cdc_bin_offset),
      .m_tim_valid  (ted_tim_valid),
      .m_tim_mu     (ted_tim_mu),
      .m_tim_step   (ted_tim_step),
      .m_tone_valid (ted_tone_valid),
      .m_tone_metric(ted_tone_metric),
      .m_tone_bank  (ted_tone_bank),
      .tim_lock     (tim_lock),
      .tim_loss     (tim_loss)
  );

  dvk_rsm #(
      .SPC(SPC)
  ) u_rsm (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .acq_restart   (acq_restart),
      .s_smp_valid   (cdc_smp_valid),
      .s_smp_data    (cdc_smp_data),
      .s_smp_suspect (cdc_smp_suspect),
      .s_tim_valid   (ted_tim_valid),
      .s_tim_mu      (ted_tim_mu),
      .s_tim_step    (ted_tim_step),
      .m_pair_valid  (rsm_pair_valid),
      .m_pair_data   (rsm_pair_data),
      .m_pair_suspect(rsm_pair_suspect),
      .gb_overflow   (gb_overflow)
  );

  dvk_meq #(
      .SPC(SPC)
  ) u_meq (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .acq_restart   (acq_restart),
      .s_pair_valid  (rsm_pair_valid),
      .s_pair_data   (rsm_pair_data),
      .s_pair_suspect(rsm_pair_suspect),
      .s_tap_valid   (mup_tap_valid),
      .s_tap_data    (mup_tap_data),
      .s_tap_offset  (mup_tap_offset),
      .m_sym_valid   (meq_sym_valid),
      .m_sym_data    (meq_sym_data),
      .m_sym_beat    (meq_sym_beat),
      .m_sym_suspect (meq_sym_suspect),
      .m_win_valid   (meq_win_valid),
      .m_win_data    (meq_win_data),
      .m_win_beat    (meq_win_beat),
      .m_win_offset  (meq_win_offset)
  );

  dvk_mup #(
      .SPC(SPC)
  ) u_mup (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .acq_restart    (acq_restart),
      .seq_state      (seq_state),
      .cfg_mod        (cfg_mod),
      .s_sym_valid    (meq_sym_valid),
      .s_sym_data     (meq_sym_data),
      .s_sym_beat     (meq_sym_beat),
      .s_sym_suspect  (meq_sym_suspect),
      .s_win_valid    (meq_win_valid),
      .s_win_data     (meq_win_data),
      .s_win_beat     (meq_win_beat),
      .s_win_offset   (meq_win_offset),
      .s_dec_valid    (cpr_dec_valid),
      .s_dec_beat     (cpr_dec_beat),
      .s_dec_data     (cpr_dec_data),
      .s_dec_phasor   (cpr_dec_phasor),
      .m_tap_valid    (mup_tap_valid),
      .m_tap_data     (mup_tap_data),
      .m_tap_offset   (mup_tap_offset),
      .eq_conv        (eq_conv),
      .cfg_recentre_en(cfg_recentre_en),
      .cfg_reseed_en  (cfg_reseed_en),
      .cfg_track_en   (cfg_track_en),
      .s_scale        (cpr_scale),
      .tap_limit      (mup_tap_limit),
      .reseed_event   (mup_reseed_event),
      .dq_valid       (mup_dq_valid),
      .dq_level       (mup_dq_level)
  );

  dvk_foe #(
      .SPC(SPC)
  ) u_foe (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_foe_len  (cfg_foe_len),
      .s_sym_valid  (meq_sym_valid),
      .s_sym_data   (meq_sym_data),
      .s_sym_beat   (meq_sym_beat),
      .s_sym_suspect(meq_sym_suspect),
      .s_res_valid  (cpr_res_valid),
      .s_res_phase  (cpr_res_phase),
      .s_fcorr_valid(frm_fcorr_valid),
      .s_fcorr_sign (frm_fcorr_sign),
      .m_sym_valid  (foe_sym_valid),
      .m_sym_data   (foe_sym_data),
      .m_sym_beat   (foe_sym_beat),
      .m_sym_suspect(foe_sym_suspect),
      .m_sym_phasor (foe_sym_phasor),
      .fo_est       (fo_est),
      .fo_done      (fo_done)
  );

  dvk_cpr #(
      .SPC     (SPC),
      .QAM64_EN(QAM64_EN)
  ) u_cpr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .acq_restart    (acq_restart),
      .seq_state      (seq_state),
      .cfg_mod        (cfg_mod),
      .cfg_pilots     (cfg_pilots),
      .cfg_pa_len     (cfg_pa_len),
      .cfg_wj_en      (cfg_wj_en),
      .cfg_wj_thr     (cfg_wj_thr),
      .s_sym_valid    (foe_sym_valid),
      .s_sym_data     (foe_sym_data),
      .s_sym_beat     (foe_sym_beat),
      .s_sym_suspect  (foe_sym_suspect),
      .s_sym_phasor   (foe_sym_phasor),
      .s_tb_offset    (frm_tb_offset),
      .s_tb_swap      (frm_tb_swap),
      .s_tb_conj      (frm_tb_conj),
      .s_tb_sync      (frm_tb_sync),
      .s_slip_valid   (frm_slip_valid),
      .s_slip_pol     (frm_slip_pol),
      .s_slip_turn    (frm_slip_turn),
      .s_dmp_sig_pow  (sig_pow),
      .s_dmp_noise_var(noise_var),
      .m_sym_valid    (cpr_sym_valid),
      .m_sym_data     (cpr_sym_data),
      .m_sym_beat     (cpr_sym_beat),
      .m_sym_suspect  (cpr_sym_suspect),
      .m_sym_mode     (cpr_sym_mode),
      .m_sym_turn     (cpr_sym_turn),
      .m_sym_jump     (cpr_sym_jump),
      .m_dec_valid    (cpr_dec_valid),
      .m_dec_beat     (cpr_dec_beat),
      .m_dec_data     (cpr_dec_data),
      .m_dec_phasor   (cpr_dec_phasor),
      .m_res_valid    (cpr_res_valid),
      .m_res_phase    (cpr_res_phase),
      .m_scale        (cpr_scale),
      .pa_mode        (cpr_pa_mode)
  );

  dvk_frm #(
      .SPC(SPC)
  ) u_frm (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_mod      (cfg_mod),
      .s_sym_valid  (cpr_sym_valid),
      .s_sym_data   (cpr_sym_data),
      .s_sym_beat   (cpr_sym_beat),
      .s_sym_suspect(cpr_sym_suspect),
      .s_sym_mode   (cpr_sym_mode),
      .s_sym_turn   (cpr_sym_turn),
      .s_sym_jump   (cpr_sym_jump),
      .m_frm_valid  (frm_frm_valid),
      .m_frm_data   (frm_frm_data),
      .m_frm_erase  (frm_frm_erase),
      .m_frm_known  (frm_frm_known),
      .m_frm_ref    (frm_frm_ref),
      .m_frm_start  (frm_frm_start),
      .m_tb_offset  (frm_tb_offset),
      .m_tb_swap    (frm_tb_swap),
      .m_tb_conj    (frm_tb_conj),
      .m_tb_sync    (frm_tb_sync),
      .m_fcorr_valid(frm_fcorr_valid),
      .m_fcorr_sign (frm_fcorr_sign),
      .m_slip_valid (frm_slip_valid),
      .m_slip_pol   (frm_slip_pol),
      .m_slip_turn  (frm_slip_turn),
      .frm_sync     (frm_sync),
      .frm_loss     (frm_loss),
      .frm_degen    (frm_degen),
      .frm_slip     (frm_slip)
  );

  dvk_dmp #(
      .SPC     (SPC),
      .QAM64_EN(QAM64_EN)
  ) u_dmp (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .acq_restart  (acq_restart),
      .cfg_mod      (cfg_mod),
      .force_erase  (force_erase),
      .frm_sync     (frm_sync),
      .s_frm_valid  (frm_frm_valid),
      .s_frm_data   (frm_frm_data),
      .s_frm_erase  (frm_frm_erase),
      .s_frm_known  (frm_frm_known),
      .s_frm_ref    (frm_frm_ref),
      .s_frm_start  (frm_frm_start),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .mon_valid    (mon_valid),
      .sig_pow      (sig_pow),
      .noise_var    (noise_var),
      .mon_sig_pow  (mon_sig_pow),
      .mon_noise_var(mon_noise_var)
  );

  dvk_ctl #(
      .SPC     (SPC),
      .NFFT    (NFFT),
      .CDC_EN  (CDC_EN),
      .QAM64_EN(QAM64_EN),
      .SNAP_EN (SNAP_EN)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .acq_restart    (acq_restart),
      .seq_state      (seq_state),
      .cfg_mod        (cfg_mod),
      .cfg_pilots     (cfg_pilots),
      .cfg_skew       (cfg_skew),
      .cfg_los_level  (cfg_los_level),
      .clip_clear     (clip_clear),
      .cfg_cd_mode    (cfg_cd_mode),
      .cfg_cd_span    (cfg_cd_span),
      .cfg_cd_range   (cfg_cd_range),
      .cfg_tone_thr   (cfg_tone_thr),
      .cfg_foe_len    (cfg_foe_len),
      .cfg_pa_len     (cfg_pa_len),
      .cfg_recentre_en(cfg_recentre_en),
      .cfg_reseed_en  (cfg_reseed_en),
      .cfg_track_en   (cfg_track_en),
      .cfg_wj_en      (cfg_wj_en),
      .cfg_wj_thr     (cfg_wj_thr),
      .force_erase    (force_erase),
      .los            (los),
      .fe_settled     (fe_settled),
      .clip_cnt       (clip_cnt),
      .cd_est         (cd_est),
      .cd_done        (cd_done),
      .cd_fail        (cd_fail),
      .tim_lock       (tim_lock),
      .tim_loss       (tim_loss),
      .gb_overflow    (gb_overflow),
      .eq_conv        (eq_conv),
      .tap_limit      (mup_tap_limit),
      .reseed_event   (mup_reseed_event),
      .dq_valid       (mup_dq_valid),
      .dq_level       (mup_dq_level),
      .pa_mode        (cpr_pa_mode),
      .fo_est         (fo_est),
      .fo_done        (fo_done),
      .frm_sync       (frm_sync),
      .frm_loss       (frm_loss),
      .frm_degen      (frm_degen),
      .frm_slip       (frm_slip),
      .frm_tb_offset  (frm_tb_offset),
      .mon_valid      (mon_valid),
      .sig_pow        (mon_sig_pow),
      .noise_var      (mon_noise_var),
      .s_tap_data     (mup_tap_data),
      .s_fe_valid     (fe_smp_valid),
      .s_fe_data      (fe_smp_data),
      .s_meq_valid    (meq_sym_valid),
      .s_meq_data     (meq_sym_data),
      .s_cpr_valid    (cpr_sym_valid),
      .s_cpr_data     (cpr_sym_data)
  );

endmodule
