module dvk_meq #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    s_pair_valid,
    s_pair_data,
    s_pair_suspect,
    s_tap_valid,
    s_tap_data,
    s_tap_offset,
    m_sym_valid,
    m_sym_data,
    m_sym_beat,
    m_sym_suspect,
    m_win_valid,
    m_win_data,
    m_win_beat
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire s_pair_valid;
  input wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] s_pair_data;
  input wire s_pair_suspect;
  input wire s_tap_valid;
  input wire [4 * DVK_NTAP * 2 * DVK_TAP_W-1:0] s_tap_data;
  input wire [3-1:0] s_tap_offset;
  output wire m_sym_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_sym_data;
  output wire [DVK_BEAT_W-1:0] m_sym_beat;
  output wire m_sym_suspect;
  output wire m_win_valid;
  output wire [2 * (2 * GRAD_LANES + DVK_NTAP - 1) * 2 * DVK_SMP_W-1:0] m_win_data;
  output wire [DVK_BEAT_W-1:0] m_win_beat;

  // placeholder body, replaced by the unit's design
  assign m_sym_valid = 1'b0;
  assign m_sym_data = {(2 * SPC * 2 * DVK_SYM_W) {1'b0}};
  assign m_sym_beat = {(DVK_BEAT_W) {1'b0}};
  assign m_sym_suspect = 1'b0;
  assign m_win_valid = 1'b0;
  assign m_win_data = {(2 * (2 * GRAD_LANES + DVK_NTAP - 1) * 2 * DVK_SMP_W) {1'b0}};
  assign m_win_beat = {(DVK_BEAT_W) {1'b0}};

endmodule
