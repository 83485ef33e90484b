module dvk_mup #(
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
    s_win_valid,
    s_win_data,
    s_win_beat,
    s_dec_valid,
    s_dec_beat,
    s_dec_data,
    s_dec_phasor,
    m_tap_valid,
    m_tap_data,
    m_tap_offset,
    eq_conv
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [2-1:0] cfg_mod;
  input wire s_sym_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_win_valid;
  input wire [2 * (2 * GRAD_LANES + DVK_NTAP - 1) * 2 * DVK_SMP_W-1:0] s_win_data;
  input wire [DVK_BEAT_W-1:0] s_win_beat;
  input wire s_dec_valid;
  input wire [DVK_BEAT_W-1:0] s_dec_beat;
  input wire [2 * GRAD_LANES * 2 * DVK_SYM_W-1:0] s_dec_data;
  input wire [2 * GRAD_LANES * 2 * DVK_PHS_W-1:0] s_dec_phasor;
  output wire m_tap_valid;
  output wire [4 * DVK_NTAP * 2 * DVK_TAP_W-1:0] m_tap_data;
  output wire [3-1:0] m_tap_offset;
  output wire eq_conv;

  // placeholder body, replaced by the unit's design
  assign m_tap_valid = 1'b0;
  assign m_tap_data = {(4 * DVK_NTAP * 2 * DVK_TAP_W) {1'b0}};
  assign m_tap_offset = {(3) {1'b0}};
  assign eq_conv = 1'b0;

endmodule
