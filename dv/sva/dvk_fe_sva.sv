// FE checker: history before output, valid bits, the suspect window and counters
module dvk_fe_sva #(
    parameter integer SPC = 8
) (
    input wire       clk,
    input wire       rst_reg,
    input wire       acq_restart,
    input wire       s1_valid_reg,
    input wire       history_full,
    input wire       s2_valid_reg,
    input wire       los,
    input wire       fe_settled,
    input wire       m_smp_valid,
    input wire       m_smp_suspect,
    input wire [6:0] hold_reg
);

  // From power-up the unit's state is random until it has applied reset, at
  // the first edge with its registered reset copy low, so the checks start
  // after that edge.
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_reg) reset_applied <= 1'b1;
  end

  no_output_before_history :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) s1_valid_reg && !history_full |=> !s2_valid_reg);

  restart_gates_output :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) acq_restart |=> !s2_valid_reg);

  settled_needs_signal :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) los |=> !fe_settled);

  hold_bounded :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) hold_reg <= 7'd96);

  outputs_known :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) !$isunknown(
      {m_smp_valid, los, fe_settled}
  ));

  suspect_known :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) m_smp_valid |-> !$isunknown(
      m_smp_suspect
  ));

endmodule

bind dvk_fe dvk_fe_sva #(
    .SPC(SPC)
) u_fe_sva (
    .clk          (clk),
    .rst_reg      (rst_reg),
    .acq_restart  (acq_restart),
    .s1_valid_reg (s1_valid_reg),
    .history_full (history_full),
    .s2_valid_reg (s2_valid_reg),
    .los          (los),
    .fe_settled   (fe_settled),
    .m_smp_valid  (m_smp_valid),
    .m_smp_suspect(m_smp_suspect),
    .hold_reg     (hold_reg)
);
