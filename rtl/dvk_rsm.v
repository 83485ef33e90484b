module dvk_rsm #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    s_smp_valid,
    s_smp_data,
    s_smp_suspect,
    s_tim_valid,
    s_tim_mu,
    s_tim_step,
    m_pair_valid,
    m_pair_data,
    m_pair_suspect,
    gb_overflow
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire s_smp_valid;
  input wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] s_smp_data;
  input wire s_smp_suspect;
  input wire s_tim_valid;
  input wire [DVK_MU_W-1:0] s_tim_mu;
  input wire [DVK_STEP_W-1:0] s_tim_step;
  output wire m_pair_valid;
  output wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] m_pair_data;
  output wire m_pair_suspect;
  output wire gb_overflow;

  // placeholder body, replaced by the unit's design
  assign m_pair_valid = 1'b0;
  assign m_pair_data = {(2 * 2 * SPC * 2 * DVK_SMP_W) {1'b0}};
  assign m_pair_suspect = 1'b0;
  assign gb_overflow = 1'b0;

endmodule
