module dvk_cdc #(
    parameter integer SPC = 8,
    parameter integer NFFT = 32,
    parameter integer CDC_EN = 1
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    s_smp_valid,
    s_smp_data,
    s_smp_suspect,
    cfg_cd_mode,
    cfg_cd_span,
    s_tone_valid,
    s_tone_metric,
    s_tone_bank,
    m_smp_valid,
    m_smp_data,
    m_smp_suspect,
    m_bin_valid,
    m_bin_data,
    m_bin_bank,
    m_bin_offset,
    cd_est,
    cd_done,
    cd_fail
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire s_smp_valid;
  input wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] s_smp_data;
  input wire s_smp_suspect;
  input wire [2-1:0] cfg_cd_mode;
  input wire [DVK_CD_W-1:0] cfg_cd_span;
  input wire s_tone_valid;
  input wire [DVK_TONE_W-1:0] s_tone_metric;
  input wire s_tone_bank;
  output wire m_smp_valid;
  output wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] m_smp_data;
  output wire m_smp_suspect;
  output wire m_bin_valid;
  output wire [2 * NFFT * 2 * DVK_BIN_W-1:0] m_bin_data;
  output wire m_bin_bank;
  output wire [DVK_OFS_W-1:0] m_bin_offset;
  output wire [DVK_CD_W-1:0] cd_est;
  output wire cd_done;
  output wire cd_fail;

  // placeholder body, replaced by the unit's design
  assign m_smp_valid = 1'b0;
  assign m_smp_data = {(2 * 2 * SPC * 2 * DVK_SMP_W) {1'b0}};
  assign m_smp_suspect = 1'b0;
  assign m_bin_valid = 1'b0;
  assign m_bin_data = {(2 * NFFT * 2 * DVK_BIN_W) {1'b0}};
  assign m_bin_bank = 1'b0;
  assign m_bin_offset = {(DVK_OFS_W) {1'b0}};
  assign cd_est = {(DVK_CD_W) {1'b0}};
  assign cd_done = 1'b0;
  assign cd_fail = 1'b0;

endmodule
