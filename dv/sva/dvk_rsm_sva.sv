// Resampler checker: timing FIFO pairing, step range, history and valid bits
module dvk_rsm_sva #(
    parameter integer SPC = 8
) (
    input wire        clk,
    input wire        rst_reg,
    input wire        s_tim_valid,
    input wire [15:0] s_tim_mu,
    input wire [15:0] s_tim_step,
    input wire        r3_valid_reg,
    input wire        fifo_empty,
    input wire        fifo_full,
    input wire        pop,
    input wire        r6_valid_reg,
    input wire        r6_history_reg,
    input wire        r7_valid_reg,
    input wire        m_pair_valid,
    input wire        gb_overflow
);

  // From power-up the unit's state is random until it has applied reset, at
  // the first edge with its registered reset copy low, so the checks start
  // after that edge.
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_reg) reset_applied <= 1'b1;
  end

  localparam integer STEP_LIMIT = ((1 << 21) / (2 * SPC + 2) < 32767) ? (1 << 21) / (2 * SPC + 2) : 32767;

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) s_tim_valid |-> !fifo_full || pop);

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) r3_valid_reg |-> !fifo_empty);

  step_clamped :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) s_tim_valid |-> $signed(
      s_tim_step
  ) <= STEP_LIMIT && $signed(
      s_tim_step
  ) >= -STEP_LIMIT);

  mu_in_range :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) s_tim_valid |->
      s_tim_mu <= (1 << 15) + (STEP_LIMIT >> 6));

  no_history_no_output :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) r6_valid_reg && !r6_history_reg |=> !r7_valid_reg);

  valid_known :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) !$isunknown(
      {m_pair_valid, gb_overflow}
  ));

  drop_with_output :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) gb_overflow |-> m_pair_valid);

endmodule

bind dvk_rsm dvk_rsm_sva #(
    .SPC(SPC)
) u_rsm_sva (
    .clk           (clk),
    .rst_reg       (rst_reg),
    .s_tim_valid   (s_tim_valid),
    .s_tim_mu      (s_tim_mu),
    .s_tim_step    (s_tim_step),
    .r3_valid_reg  (r3_valid_reg),
    .fifo_empty    (fifo_empty),
    .fifo_full     (fifo_full),
    .pop           (pop),
    .r6_valid_reg  (r6_valid_reg),
    .r6_history_reg(r6_history_reg),
    .r7_valid_reg  (r7_valid_reg),
    .m_pair_valid  (m_pair_valid),
    .gb_overflow   (gb_overflow)
);
