module dvk_cpr #(
    parameter integer SPC = 8,
    parameter integer QAM64_EN = 1
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_mod,
    cfg_pilots,
    cfg_pa_len,
    s_sym_valid,
    s_sym_data,
    s_sym_beat,
    s_sym_suspect,
    s_sym_phasor,
    s_tb_offset,
    s_tb_swap,
    s_tb_conj,
    s_tb_sync,
    m_sym_valid,
    m_sym_data,
    m_sym_beat,
    m_sym_suspect,
    m_sym_mode,
    m_dec_valid,
    m_dec_beat,
    m_dec_data,
    m_dec_phasor,
    m_res_valid,
    m_res_phase
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [2-1:0] cfg_mod;
  input wire cfg_pilots;
  input wire [4-1:0] cfg_pa_len;
  input wire s_sym_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_sym_suspect;
  input wire [GRAD_LANES * 2 * DVK_PHS_W-1:0] s_sym_phasor;
  input wire [2 * DVK_SF_W-1:0] s_tb_offset;
  input wire s_tb_swap;
  input wire [2-1:0] s_tb_conj;
  input wire [2-1:0] s_tb_sync;
  output wire m_sym_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_sym_data;
  output wire [DVK_BEAT_W-1:0] m_sym_beat;
  output wire m_sym_suspect;
  output wire m_sym_mode;
  output wire m_dec_valid;
  output wire [DVK_BEAT_W-1:0] m_dec_beat;
  output wire [2 * GRAD_LANES * 2 * DVK_SYM_W-1:0] m_dec_data;
  output wire [2 * GRAD_LANES * 2 * DVK_PHS_W-1:0] m_dec_phasor;
  output wire m_res_valid;
  output wire [DVK_RES_W-1:0] m_res_phase;

  // placeholder body, replaced by the unit's design
  assign m_sym_valid = 1'b0;
  assign m_sym_data = {(2 * SPC * 2 * DVK_SYM_W) {1'b0}};
  assign m_sym_beat = {(DVK_BEAT_W) {1'b0}};
  assign m_sym_suspect = 1'b0;
  assign m_sym_mode = 1'b0;
  assign m_dec_valid = 1'b0;
  assign m_dec_beat = {(DVK_BEAT_W) {1'b0}};
  assign m_dec_data = {(2 * GRAD_LANES * 2 * DVK_SYM_W) {1'b0}};
  assign m_dec_phasor = {(2 * GRAD_LANES * 2 * DVK_PHS_W) {1'b0}};
  assign m_res_valid = 1'b0;
  assign m_res_phase = {(DVK_RES_W) {1'b0}};

endmodule
