module dvk_fe #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    s_adc_valid,
    s_adc_xi,
    s_adc_xq,
    s_adc_yi,
    s_adc_yq,
    cfg_skew,
    cfg_los_level,
    clip_clear,
    m_smp_valid,
    m_smp_data,
    m_smp_suspect,
    los,
    fe_settled,
    clip_cnt
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire s_adc_valid;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_xi;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_xq;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_yi;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_yq;
  input wire [4 * DVK_SKEW_W-1:0] cfg_skew;
  input wire [DVK_POW_W-1:0] cfg_los_level;
  input wire [4-1:0] clip_clear;
  output wire m_smp_valid;
  output wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] m_smp_data;
  output wire m_smp_suspect;
  output wire los;
  output wire fe_settled;
  output wire [4 * DVK_CNT_W-1:0] clip_cnt;

  // placeholder body, replaced by the unit's design
  assign m_smp_valid = 1'b0;
  assign m_smp_data = {(2 * 2 * SPC * 2 * DVK_SMP_W) {1'b0}};
  assign m_smp_suspect = 1'b0;
  assign los = 1'b0;
  assign fe_settled = 1'b0;
  assign clip_cnt = {(4 * DVK_CNT_W) {1'b0}};

endmodule
