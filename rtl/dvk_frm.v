module dvk_frm #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_mod,
    s_sym_valid,
    s_sym_data,
    s_sym_beat,
    s_sym_suspect,
    s_sym_mode,
    m_frm_valid,
    m_frm_data,
    m_frm_erase,
    m_frm_known,
    m_frm_ref,
    m_frm_start,
    m_tb_offset,
    m_tb_swap,
    m_tb_conj,
    m_tb_sync,
    m_fcorr_valid,
    m_fcorr_sign,
    frm_sync,
    frm_loss,
    frm_degen,
    frm_slip
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [2-1:0] cfg_mod;
  input wire s_sym_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_sym_suspect;
  input wire s_sym_mode;
  output wire m_frm_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_frm_data;
  output wire [2 * SPC-1:0] m_frm_erase;
  output wire [2 * SPC-1:0] m_frm_known;
  output wire [2 * 2 * SPC-1:0] m_frm_ref;
  output wire m_frm_start;
  output wire [2 * DVK_SF_W-1:0] m_tb_offset;
  output wire m_tb_swap;
  output wire [2-1:0] m_tb_conj;
  output wire [2-1:0] m_tb_sync;
  output wire m_fcorr_valid;
  output wire m_fcorr_sign;
  output wire frm_sync;
  output wire frm_loss;
  output wire frm_degen;
  output wire frm_slip;

  // placeholder body, replaced by the unit's design
  assign m_frm_valid = 1'b0;
  assign m_frm_data = {(2 * SPC * 2 * DVK_SYM_W) {1'b0}};
  assign m_frm_erase = {(2 * SPC) {1'b0}};
  assign m_frm_known = {(2 * SPC) {1'b0}};
  assign m_frm_ref = {(2 * 2 * SPC) {1'b0}};
  assign m_frm_start = 1'b0;
  assign m_tb_offset = {(2 * DVK_SF_W) {1'b0}};
  assign m_tb_swap = 1'b0;
  assign m_tb_conj = {(2) {1'b0}};
  assign m_tb_sync = {(2) {1'b0}};
  assign m_fcorr_valid = 1'b0;
  assign m_fcorr_sign = 1'b0;
  assign frm_sync = 1'b0;
  assign frm_loss = 1'b0;
  assign frm_degen = 1'b0;
  assign frm_slip = 1'b0;

endmodule
