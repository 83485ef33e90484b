module dvk_dmp #(
    parameter integer SPC = 8,
    parameter integer QAM64_EN = 1
) (
    clk,
    rst_n,
    acq_restart,
    cfg_mod,
    force_erase,
    s_frm_valid,
    s_frm_data,
    s_frm_erase,
    s_frm_known,
    s_frm_ref,
    s_frm_start,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    mon_valid,
    sig_pow,
    noise_var
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [2-1:0] cfg_mod;
  input wire force_erase;
  input wire s_frm_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_frm_data;
  input wire [2 * SPC-1:0] s_frm_erase;
  input wire [2 * SPC-1:0] s_frm_known;
  input wire [2 * 2 * SPC-1:0] s_frm_ref;
  input wire s_frm_start;
  output wire m_axis_tvalid;
  output wire [SPC * 2 * DVK_LLR_SLOTS * DVK_LLR_W-1:0] m_axis_tdata;
  output wire [2 * SPC + 1-1:0] m_axis_tuser;
  output wire mon_valid;
  output wire [2 * DVK_POW_W-1:0] sig_pow;
  output wire [2 * DVK_POW_W-1:0] noise_var;

  // placeholder body, replaced by the unit's design
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = {(SPC * 2 * DVK_LLR_SLOTS * DVK_LLR_W) {1'b0}};
  assign m_axis_tuser = {(2 * SPC + 1) {1'b0}};
  assign mon_valid = 1'b0;
  assign sig_pow = {(2 * DVK_POW_W) {1'b0}};
  assign noise_var = {(2 * DVK_POW_W) {1'b0}};

endmodule
