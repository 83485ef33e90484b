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
    cfg_tone_thr,
    cfg_foe_len,
    cfg_pa_len,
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
    fo_est,
    fo_done,
    frm_sync,
    frm_loss,
    frm_degen,
    frm_slip,
    mon_valid,
    sig_pow,
    noise_var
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
  output wire [DVK_TONE_W-1:0] cfg_tone_thr;
  output wire [4-1:0] cfg_foe_len;
  output wire [4-1:0] cfg_pa_len;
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
  input wire [DVK_FO_W-1:0] fo_est;
  input wire fo_done;
  input wire frm_sync;
  input wire frm_loss;
  input wire frm_degen;
  input wire frm_slip;
  input wire mon_valid;
  input wire [2 * DVK_POW_W-1:0] sig_pow;
  input wire [2 * DVK_POW_W-1:0] noise_var;

  // placeholder body, replaced by the unit's design
  assign s_apb_prdata = {(32) {1'b0}};
  assign s_apb_pready = 1'b0;
  assign s_apb_pslverr = 1'b0;
  assign irq = 1'b0;
  assign acq_restart = 1'b0;
  assign seq_state = {(DVK_ST_W) {1'b0}};
  assign cfg_mod = {(2) {1'b0}};
  assign cfg_pilots = 1'b0;
  assign cfg_skew = {(4 * DVK_SKEW_W) {1'b0}};
  assign cfg_los_level = {(DVK_POW_W) {1'b0}};
  assign clip_clear = {(4) {1'b0}};
  assign cfg_cd_mode = {(2) {1'b0}};
  assign cfg_cd_span = {(DVK_CD_W) {1'b0}};
  assign cfg_tone_thr = {(DVK_TONE_W) {1'b0}};
  assign cfg_foe_len = {(4) {1'b0}};
  assign cfg_pa_len = {(4) {1'b0}};
  assign force_erase = 1'b0;

endmodule
