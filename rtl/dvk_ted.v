module dvk_ted #(
    parameter integer SPC  = 8,
    parameter integer NFFT = 32
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_tone_thr,
    s_bin_valid,
    s_bin_data,
    s_bin_bank,
    s_bin_offset,
    m_tim_valid,
    m_tim_mu,
    m_tim_step,
    m_tone_valid,
    m_tone_metric,
    m_tone_bank,
    tim_lock,
    tim_loss
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [DVK_TONE_W-1:0] cfg_tone_thr;
  input wire s_bin_valid;
  input wire [2 * NFFT * 2 * DVK_BIN_W-1:0] s_bin_data;
  input wire s_bin_bank;
  input wire [DVK_OFS_W-1:0] s_bin_offset;
  output wire m_tim_valid;
  output wire [DVK_MU_W-1:0] m_tim_mu;
  output wire [DVK_STEP_W-1:0] m_tim_step;
  output wire m_tone_valid;
  output wire [DVK_TONE_W-1:0] m_tone_metric;
  output wire m_tone_bank;
  output wire tim_lock;
  output wire tim_loss;

  // placeholder body, replaced by the unit's design
  assign m_tim_valid = 1'b0;
  assign m_tim_mu = {(DVK_MU_W) {1'b0}};
  assign m_tim_step = {(DVK_STEP_W) {1'b0}};
  assign m_tone_valid = 1'b0;
  assign m_tone_metric = {(DVK_TONE_W) {1'b0}};
  assign m_tone_bank = 1'b0;
  assign tim_lock = 1'b0;
  assign tim_loss = 1'b0;

endmodule
