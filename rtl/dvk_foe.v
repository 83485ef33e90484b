module dvk_foe #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_foe_len,
    s_sym_valid,
    s_sym_data,
    s_sym_beat,
    s_sym_suspect,
    s_res_valid,
    s_res_phase,
    s_fcorr_valid,
    s_fcorr_sign,
    m_sym_valid,
    m_sym_data,
    m_sym_beat,
    m_sym_suspect,
    m_sym_phasor,
    fo_est,
    fo_done
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [4-1:0] cfg_foe_len;
  input wire s_sym_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_sym_suspect;
  input wire s_res_valid;
  input wire [DVK_RES_W-1:0] s_res_phase;
  input wire s_fcorr_valid;
  input wire s_fcorr_sign;
  output wire m_sym_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_sym_data;
  output wire [DVK_BEAT_W-1:0] m_sym_beat;
  output wire m_sym_suspect;
  output wire [GRAD_LANES * 2 * DVK_PHS_W-1:0] m_sym_phasor;
  output wire [DVK_FO_W-1:0] fo_est;
  output wire fo_done;

  // placeholder body, replaced by the unit's design
  assign m_sym_valid = 1'b0;
  assign m_sym_data = {(2 * SPC * 2 * DVK_SYM_W) {1'b0}};
  assign m_sym_beat = {(DVK_BEAT_W) {1'b0}};
  assign m_sym_suspect = 1'b0;
  assign m_sym_phasor = {(GRAD_LANES * 2 * DVK_PHS_W) {1'b0}};
  assign fo_est = {(DVK_FO_W) {1'b0}};
  assign fo_done = 1'b0;

endmodule
