// Bound checker for the CDC coefficient banks
module dvk_cdc_sva #(
    parameter integer NFFT   = 32,
    parameter integer LANES  = 4,
    parameter integer COEF_W = 32
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   wr_valid,
    input wire                   wr_first,
    input wire                   last_write,
    input wire                   active,
    input wire                   bank_valid,
    input wire                   m_bank,
    input wire [NFFT*COEF_W-1:0] bank0,
    input wire [NFFT*COEF_W-1:0] bank1,
    input wire [NFFT*COEF_W-1:0] m_coef
);

  // From power-up the unit's state is random until it has applied reset, at
  // the first edge with its registered reset copy low, so the checks start
  // after that edge.
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  localparam integer GROUPS = NFFT / LANES;

  // writes since the current build started
  integer written;

  always @(posedge clk) begin
    if (!rst_n) begin
      written <= 0;
    end else if (wr_valid) begin
      if (last_write) begin
        written <= 0;
      end else if (wr_first) begin
        written <= 1;
      end else begin
        written <= written + 1;
      end
    end
  end

  // a swap ends a build of exactly NFFT/LANES writes
  a_swap_complete :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n)
      last_write |-> ((wr_first && GROUPS == 1) || (!wr_first && written == GROUPS - 1)));

  // the active bank changes only in the clock after a completing write
  a_swap_only_on_last :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n) (rst_n && !$stable(
      active
  ) && $past(
      rst_n
  )) |-> $past(
      last_write
  ));

  // the multipliers see one whole bank, the one active a clock earlier
  a_copy_one_bank :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n) $past(
      rst_n
  ) |-> ((m_bank == $past(
      active
  )) && (m_coef == ($past(
      active
  ) ? $past(
      bank1
  ) : $past(
      bank0
  )))));

  // once valid, a bank stays valid until reset
  a_valid_sticky :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n) bank_valid |=> bank_valid);

  // a bank swap while coefficients stream
  c_bank_swap_in_traffic :
  cover property (@(posedge clk) disable iff (!reset_applied || !rst_n) bank_valid && $past(
      bank_valid
  ) && m_bank != $past(
      m_bank
  ));

endmodule

bind dvk_cdc_bank dvk_cdc_sva #(
    .NFFT  (NFFT),
    .LANES (LANES),
    .COEF_W(COEF_W)
) u_cdc_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_valid  (wr_valid),
    .wr_first  (wr_first),
    .last_write(last_write),
    .active    (active_reg),
    .bank_valid(valid_reg),
    .m_bank    (bank_reg),
    .bank0     (bank0_reg),
    .bank1     (bank1_reg),
    .m_coef    (coef_reg)
);
