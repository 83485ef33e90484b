// Control unit: APB3 registers, acquisition sequencer, interrupts and monitors
module dvk_ctl #(
    parameter integer SPC = 8,
    parameter integer NFFT = 32,
    parameter integer CDC_EN = 1,
    parameter integer QAM64_EN = 1,
    parameter integer SNAP_EN = 1
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    acq_restart,
    seq_state,
    cfg_mod,
    cfg_pilots,
    cfg_skew,
    cfg_los_level,
    clip_clear,
    cfg_cd_mode,
    cfg_cd_span,
    cfg_cd_range,
    cfg_tone_thr,
    cfg_foe_len,
    cfg_pa_len,
    cfg_recentre_en,
    cfg_reseed_en,
    cfg_track_en,
    cfg_wj_en,
    cfg_wj_thr,
    force_erase,
    los,
    fe_settled,
    clip_cnt,
    cd_est,
    cd_done,
    cd_fail,
    tim_lock,
    tim_loss,
    gb_overflow,
    eq_conv,
    tap_limit,
    reseed_event,
    dq_valid,
    dq_level,
    pa_mode,
    fo_est,
    fo_done,
    frm_sync,
    frm_loss,
    frm_degen,
    frm_slip,
    frm_tb_offset,
    mon_valid,
    sig_pow,
    noise_var,
    s_tap_data,
    s_fe_valid,
    s_fe_data,
    s_meq_valid,
    s_meq_data,
    s_cpr_valid,
    s_cpr_data
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [DVK_APB_AW-1:0] s_apb_paddr;
  input wire [32-1:0] s_apb_pwdata;
  output wire [32-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;
  output wire acq_restart;
  output wire [DVK_ST_W-1:0] seq_state;
  output wire [2-1:0] cfg_mod;
  output wire cfg_pilots;
  output wire [4 * DVK_SKEW_W-1:0] cfg_skew;
  output wire [DVK_POW_W-1:0] cfg_los_level;
  output wire [4-1:0] clip_clear;
  output wire [2-1:0] cfg_cd_mode;
  output wire [DVK_CD_W-1:0] cfg_cd_span;
  output wire [DVK_CD_RANGE_W-1:0] cfg_cd_range;
  output wire [DVK_TONE_W-1:0] cfg_tone_thr;
  output wire [4-1:0] cfg_foe_len;
  output wire [4-1:0] cfg_pa_len;
  output wire cfg_recentre_en;
  output wire cfg_reseed_en;
  output wire cfg_track_en;
  output wire cfg_wj_en;
  output wire [5-1:0] cfg_wj_thr;
  output wire force_erase;
  input wire los;
  input wire fe_settled;
  input wire [4 * DVK_CNT_W-1:0] clip_cnt;
  input wire [DVK_CD_W-1:0] cd_est;
  input wire cd_done;
  input wire cd_fail;
  input wire tim_lock;
  input wire tim_loss;
  input wire gb_overflow;
  input wire eq_conv;
  input wire tap_limit;
  input wire reseed_event;
  input wire dq_valid;
  input wire [DVK_DQ_W-1:0] dq_level;
  input wire [2-1:0] pa_mode;
  input wire [DVK_FO_W-1:0] fo_est;
  input wire fo_done;
  input wire frm_sync;
  input wire frm_loss;
  input wire frm_degen;
  input wire [1:0] frm_slip;
  input wire [2 * DVK_SF_W-1:0] frm_tb_offset;
  input wire mon_valid;
  input wire [2 * DVK_POW_W-1:0] sig_pow;
  input wire [2 * DVK_POW_W-1:0] noise_var;
  input wire [4 * DVK_NTAP * 2 * DVK_TAP_W-1:0] s_tap_data;
  input wire s_fe_valid;
  input wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] s_fe_data;
  input wire s_meq_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_meq_data;
  input wire s_cpr_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_cpr_data;

  localparam integer TIME_W = 20;

  // reset copy
  reg rst_reg;

  always @(posedge clk) begin
    rst_reg <= rst_n;
  end

  // sampled status
  reg los_reg;
  reg los_prev_reg;
  reg fe_settled_reg;
  reg cd_done_reg;
  reg cd_fail_reg;
  reg cd_fail_prev_reg;
  reg tim_lock_reg;
  reg tim_loss_reg;
  reg gb_overflow_reg;
  reg eq_conv_reg;
  reg tap_limit_reg;
  reg tap_limit_prev_reg;
  reg reseed_reg;
  reg fo_done_reg;
  reg frm_sync_reg;
  reg frm_loss_reg;
  reg frm_degen_reg;
  reg frm_degen_prev_reg;
  reg [1:0] frm_slip_reg;
  reg mon_valid_reg;
  reg dq_ok_reg;
  reg dq_bad_reg;
  reg [1:0] pa_mode_reg;

  // The decision-quality measure is compared with the active thresholds as it
  // is sampled, so the sequencer sees two flags like any other status input.
  wire [DVK_DQ_W-1:0] act_dq_enter;
  wire [DVK_DQ_W-1:0] act_dq_collapse;

  always @(posedge clk) begin
    if (!rst_reg) begin
      los_reg <= 1'b0;
      los_prev_reg <= 1'b0;
      fe_settled_reg <= 1'b0;
      cd_done_reg <= 1'b0;
      cd_fail_reg <= 1'b0;
      cd_fail_prev_reg <= 1'b0;
      tim_lock_reg <= 1'b0;
      tim_loss_reg <= 1'b0;
      gb_overflow_reg <= 1'b0;
      eq_conv_reg <= 1'b0;
      tap_limit_reg <= 1'b0;
      tap_limit_prev_reg <= 1'b0;
      reseed_reg <= 1'b0;
      fo_done_reg <= 1'b0;
      frm_sync_reg <= 1'b0;
      frm_loss_reg <= 1'b0;
      frm_degen_reg <= 1'b0;
      frm_degen_prev_reg <= 1'b0;
      frm_slip_reg <= 2'b00;
      mon_valid_reg <= 1'b0;
      dq_ok_reg <= 1'b0;
      dq_bad_reg <= 1'b0;
      pa_mode_reg <= 2'b00;
    end else begin
      los_reg <= los;
      los_prev_reg <= los_reg;
      fe_settled_reg <= fe_settled;
      cd_done_reg <= cd_done;
      cd_fail_reg <= cd_fail;
      cd_fail_prev_reg <= cd_fail_reg;
      tim_lock_reg <= tim_lock;
      tim_loss_reg <= tim_loss;
      gb_overflow_reg <= gb_overflow;
      eq_conv_reg <= eq_conv;
      tap_limit_reg <= tap_limit;
      tap_limit_prev_reg <= tap_limit_reg;
      reseed_reg <= reseed_event;
      fo_done_reg <= fo_done;
      frm_sync_reg <= frm_sync;
      frm_loss_reg <= frm_loss;
      frm_degen_reg <= frm_degen;
      frm_degen_prev_reg <= frm_degen_reg;
      frm_slip_reg <= frm_slip;
      mon_valid_reg <= mon_valid;
      dq_ok_reg <= dq_valid && (dq_level <= act_dq_enter);
      dq_bad_reg <= dq_valid && (dq_level > act_dq_collapse);
      pa_mode_reg <= pa_mode;
    end
  end

  // sampled monitor words
  reg [DVK_CD_W-1:0] cd_est_reg;
  reg [DVK_FO_W-1:0] fo_est_reg;
  reg [2*DVK_POW_W-1:0] sig_pow_reg;
  reg [2*DVK_POW_W-1:0] noise_var_reg;
  reg [2*DVK_SF_W-1:0] tb_offset_reg;

  always @(posedge clk) begin
    cd_est_reg <= cd_est;
    fo_est_reg <= fo_est;
    sig_pow_reg <= sig_pow;
    noise_var_reg <= noise_var;
    tb_offset_reg <= frm_tb_offset;
  end

  // SNR per polarization
  wire [2*DVK_POW_W-1:0] snr_live;
  wire [1:0] act_mod;

  dvk_ctl_snr #(
      .POW_W(DVK_POW_W),
      .SNR_W(DVK_POW_W)
  ) u_snr_x (
      .clk      (clk),
      .rst_n    (rst_reg),
      .in_valid (mon_valid_reg),
      .mod      (act_mod),
      .sig_pow  (sig_pow_reg[0+:DVK_POW_W]),
      .noise_var(noise_var_reg[0+:DVK_POW_W]),
      .snr      (snr_live[0+:DVK_POW_W])
  );

  dvk_ctl_snr #(
      .POW_W(DVK_POW_W),
      .SNR_W(DVK_POW_W)
  ) u_snr_y (
      .clk      (clk),
      .rst_n    (rst_reg),
      .in_valid (mon_valid_reg),
      .mod      (act_mod),
      .sig_pow  (sig_pow_reg[DVK_POW_W+:DVK_POW_W]),
      .noise_var(noise_var_reg[DVK_POW_W+:DVK_POW_W]),
      .snr      (snr_live[DVK_POW_W+:DVK_POW_W])
  );

  // DGD from the equalizer taps, the Y row moved by the frame offset
  // difference, which is within 8 symbols while in sync
  localparam integer DELTA_W = 5;
  wire [DVK_SF_W-1:0] offset_diff = tb_offset_reg[DVK_SF_W+:DVK_SF_W] - tb_offset_reg[0+:DVK_SF_W];
  wire [DELTA_W-1:0] dgd_delta = frm_sync_reg ? offset_diff[DELTA_W-1:0] : {DELTA_W{1'b0}};
  wire [DVK_POW_W-1:0] dgd_live;

  // only the low bits of the difference count in sync
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_offset_diff = ^offset_diff[DVK_SF_W-1:DELTA_W];
  /* verilator lint_on UNUSEDSIGNAL */

  dvk_ctl_dgd #(
      .NTAP   (DVK_NTAP),
      .TAP_W  (DVK_TAP_W),
      .DGD_W  (DVK_POW_W),
      .DELTA_W(DELTA_W)
  ) u_dgd (
      .clk  (clk),
      .rst_n(rst_reg),
      .taps (s_tap_data),
      .delta(dgd_delta),
      .dgd  (dgd_live)
  );

  // snapshot buffer
  wire snap_ctrl_write;
  wire snap_addr_write;
  wire snap_data_read;
  wire [31:0] snap_wdata;
  wire snap_busy;
  wire [31:0] snap_ctrl_word;
  wire [31:0] snap_addr_word;
  wire [31:0] snap_data_word;
  wire lock_leave;
  wire ev_los = los_reg & ~los_prev_reg;

  generate
    if (SNAP_EN != 0) begin : gen_snap
      dvk_ctl_snap #(
          .SPC   (SPC),
          .PART_W(DVK_SYM_W)
      ) u_snap (
          .clk       (clk),
          .rst_n     (rst_reg),
          .ctrl_write(snap_ctrl_write),
          .addr_write(snap_addr_write),
          .data_read (snap_data_read),
          .wdata     (snap_wdata),
          .lock_leave(lock_leave),
          .los_rise  (ev_los),
          .fe_valid  (s_fe_valid),
          .fe_data   (s_fe_data),
          .meq_valid (s_meq_valid),
          .meq_data  (s_meq_data),
          .cpr_valid (s_cpr_valid),
          .cpr_data  (s_cpr_data),
          .busy      (snap_busy),
          .ctrl_word (snap_ctrl_word),
          .addr_word (snap_addr_word),
          .data_word (snap_data_word)
      );
    end else begin : gen_no_snap
      // Without the buffer the tap streams and the snapshot strobes go nowhere.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_snap = ^{
        snap_ctrl_write,
        snap_addr_write,
        snap_data_read,
        snap_wdata,
        s_fe_valid,
        s_fe_data,
        s_meq_valid,
        s_meq_data,
        s_cpr_valid,
        s_cpr_data
      };
      /* verilator lint_on UNUSEDSIGNAL */
      assign snap_busy = 1'b0;
      assign snap_ctrl_word = 32'd0;
      assign snap_addr_word = 32'd0;
      assign snap_data_word = 32'd0;
    end
  endgenerate

  // registers and sequencer
  wire acq_start;
  wire acq_stop;
  wire [1:0] act_cd_mode;
  wire [8*TIME_W-1:0] act_timeouts;
  wire [TIME_W-1:0] act_rde_dwell;
  wire [TIME_W-1:0] act_dd_dwell;
  wire [DVK_CAUSE_W-1:0] seq_cause;
  wire timeout_fire;
  wire quality_fire;
  wire lock_enter;
  wire [TIME_W-1:0] act_dq_win;

  dvk_ctl_regs #(
      .SPC     (SPC),
      .NFFT    (NFFT),
      .CDC_EN  (CDC_EN),
      .QAM64_EN(QAM64_EN),
      .SNAP_EN (SNAP_EN),
      .TIME_W  (TIME_W)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_reg),
      .rst_in_n       (rst_n),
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
      .acq_start      (acq_start),
      .acq_stop       (acq_stop),
      .act_mod        (act_mod),
      .act_pilots     (cfg_pilots),
      .act_cd_mode    (act_cd_mode),
      .act_cd_range   (cfg_cd_range),
      .act_recentre_en(cfg_recentre_en),
      .act_reseed_en  (cfg_reseed_en),
      .act_track_en   (cfg_track_en),
      .act_cd_span    (cfg_cd_span),
      .act_skew       (cfg_skew),
      .act_los_level  (cfg_los_level),
      .act_tone_thr   (cfg_tone_thr),
      .act_foe_len    (cfg_foe_len),
      .act_pa_len     (cfg_pa_len),
      .act_timeouts   (act_timeouts),
      .act_rde_dwell  (act_rde_dwell),
      .act_dd_dwell   (act_dd_dwell),
      .act_dq_enter   (act_dq_enter),
      .act_dq_collapse(act_dq_collapse),
      .act_dq_win     (act_dq_win),
      .act_wj_en      (cfg_wj_en),
      .act_wj_thr     (cfg_wj_thr),
      .clip_clear     (clip_clear),
      .seq_state      (seq_state),
      .seq_cause      (seq_cause),
      .timeout_fire   (timeout_fire),
      .quality_fire   (quality_fire),
      .lock_enter     (lock_enter),
      .lock_leave     (lock_leave),
      .los            (los_reg),
      .fe_settled     (fe_settled_reg),
      .tim_lock       (tim_lock_reg),
      .eq_conv        (eq_conv_reg),
      .tap_limit      (tap_limit_reg),
      .frm_sync       (frm_sync_reg),
      .pa_mode        (pa_mode_reg),
      .ev_los         (ev_los),
      .ev_gb_ovf      (gb_overflow_reg),
      .ev_cd_fail     (cd_fail_reg & ~cd_fail_prev_reg),
      .ev_frm_loss    (frm_loss_reg),
      .ev_slip        (frm_slip_reg),
      .ev_tim_loss    (tim_loss_reg),
      .ev_degen       (frm_degen_reg & ~frm_degen_prev_reg),
      .ev_tap_limit   (tap_limit_reg & ~tap_limit_prev_reg),
      .ev_reseed      (reseed_reg),
      .snr_live       (snr_live),
      .fo_live        (fo_est_reg),
      .cd_live        (cd_est_reg),
      .dgd_live       (dgd_live),
      .clip_cnt       (clip_cnt),
      .snap_ctrl_write(snap_ctrl_write),
      .snap_addr_write(snap_addr_write),
      .snap_data_read (snap_data_read),
      .snap_wdata     (snap_wdata),
      .snap_busy      (snap_busy),
      .snap_ctrl_word (snap_ctrl_word),
      .snap_addr_word (snap_addr_word),
      .snap_data_word (snap_data_word)
  );

  dvk_ctl_seq #(
      .CDC_EN(CDC_EN),
      .TIME_W(TIME_W)
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_reg),
      .acq_start   (acq_start),
      .acq_stop    (acq_stop),
      .timeouts    (act_timeouts),
      .rde_dwell   (act_rde_dwell),
      .dd_dwell    (act_dd_dwell),
      .cd_mode     (act_cd_mode),
      .mod         (act_mod),
      .los         (los_reg),
      .fe_settled  (fe_settled_reg),
      .cd_done     (cd_done_reg),
      .cd_fail     (cd_fail_reg),
      .tim_lock    (tim_lock_reg),
      .tim_loss    (tim_loss_reg),
      .gb_overflow (gb_overflow_reg),
      .eq_conv     (eq_conv_reg),
      .fo_done     (fo_done_reg),
      .frm_sync    (frm_sync_reg),
      .frm_loss    (frm_loss_reg),
      .dq_ok       (dq_ok_reg),
      .dq_bad      (dq_bad_reg),
      .dq_win      (act_dq_win),
      .state       (seq_state),
      .cause       (seq_cause),
      .force_erase (force_erase),
      .timeout_fire(timeout_fire),
      .quality_fire(quality_fire),
      .lock_enter  (lock_enter),
      .lock_leave  (lock_leave)
  );

  assign cfg_mod = act_mod;
  assign cfg_cd_mode = act_cd_mode;

endmodule
