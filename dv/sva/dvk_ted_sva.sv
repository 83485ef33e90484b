// TED checker: one timing word per bins beat, step range, loop hold and overflow clear, lock outputs
module dvk_ted_sva #(
    parameter integer SPC = 8
) (
    input wire        clk,
    input wire        rst_reg,
    input wire        loop_run,
    input wire        gb_overflow,
    input wire [31:0] integ_reg,
    input wire [15:0] step_reg,
    input wire [ 3:0] seq_state,
    input wire [ 6:0] lock_count_reg,
    input wire        in_valid_reg,
    input wire [15:0] mu_reg,
    input wire        m_tim_valid,
    input wire [15:0] m_tim_mu,
    input wire [15:0] m_tim_step,
    input wire        m_tone_valid,
    input wire        tim_lock,
    input wire        tim_loss
);

  // From power-up the unit's state is random until it has applied reset, at
  // the first edge with its registered reset copy low, so the checks start
  // after that edge.
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_reg) reset_applied <= 1'b1;
  end

  `include "dvk_defs.vh"

  localparam integer STEP_LIMIT = ((1 << 21) / (2 * SPC + 2) < 32767) ? (1 << 21) / (2 * SPC + 2) : 32767;

  word_per_beat :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) in_valid_reg |=> m_tim_valid);

  no_word_without_beat :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) !in_valid_reg |=> !m_tim_valid);

  step_clamped :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) m_tim_valid |-> $signed(
      m_tim_step
  ) <= STEP_LIMIT && $signed(
      m_tim_step
  ) >= -STEP_LIMIT);

  mu_in_range :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) m_tim_valid |->
      m_tim_mu <= (1 << 15) + (STEP_LIMIT >> 6));

  nominal_while_held :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) !loop_run |=> mu_reg == 16'd0);

  // the loop restarts from its start step, which lies within the ADC's range
  overflow_clears_loop :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) loop_run && gb_overflow |=>
      integ_reg == {{8{step_reg[15]}}, step_reg, 8'd0} &&
      $signed(
      step_reg
  ) >= 0 && $signed(
      step_reg
  ) <= 2097);

  loss_clears_lock :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) tim_loss |-> !tim_lock);

  timing_entry_drops_lock :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) seq_state == DVK_ST_TIMING && $past(
      seq_state
  ) != DVK_ST_TIMING |=> !tim_lock && lock_count_reg == 7'd0);

  outputs_known :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) !$isunknown(
      {m_tim_valid, m_tone_valid, tim_lock, tim_loss}
  ));

endmodule

bind dvk_ted dvk_ted_sva #(
    .SPC(SPC)
) u_ted_sva (
    .clk           (clk),
    .rst_reg       (rst_reg),
    .loop_run      (loop_run),
    .gb_overflow   (gb_overflow),
    .integ_reg     (integ_reg),
    .step_reg      (step_reg),
    .seq_state     (seq_state),
    .lock_count_reg(lock_count_reg),
    .in_valid_reg  (in_valid_reg),
    .mu_reg        (mu_reg),
    .m_tim_valid   (m_tim_valid),
    .m_tim_mu      (m_tim_mu),
    .m_tim_step    (m_tim_step),
    .m_tone_valid  (m_tone_valid),
    .tim_lock      (tim_lock),
    .tim_loss      (tim_loss)
);
