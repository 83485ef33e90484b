// Gearbox checker: sample conservation by counters and the occupancy bound
module dvk_rsm_gearbox_sva #(
    parameter integer SPC   = 8,
    parameter integer OCC_W = 7,
    parameter integer CNT_W = 5
) (
    input wire             clk,
    input wire             rst_n,
    input wire             flush,
    input wire             s_valid,
    input wire [CNT_W-1:0] s_count,
    input wire             skip,
    input wire [OCC_W-1:0] occ_reg,
    input wire             m_valid,
    input wire             overflow
);

  localparam integer OUT_N = 2 * SPC;
  localparam integer CAP = 4 * SPC;

  longint accepted;
  longint emitted;
  longint dropped;
  longint held;

  // From power-up the gearbox state is random until it has seen reset, at the
  // first edge with rst_n low, so the checks start after that edge.
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // counters since the last reset or flush
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      accepted <= 0;
      emitted  <= 0;
      dropped  <= 0;
    end else begin
      accepted <= accepted + (s_valid ? longint'(s_count) - longint'(skip) : 0);
      emitted  <= emitted + (m_valid ? OUT_N : 0);
      dropped  <= dropped + (overflow ? 2 : 0);
    end
  end

  always @(*) begin
    held = accepted - emitted - dropped - (m_valid ? OUT_N : 0) - (overflow ? 2 : 0);
  end

  // nothing lost or duplicated
  conserved :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || flush) held == longint'(occ_reg));

  occupancy_bound :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n) occ_reg <= CAP);

  drop_needs_output :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n) overflow |-> m_valid);

  idle_means_short :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n) !m_valid |-> occ_reg < OUT_N);

  count_in_range :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n) s_valid |-> s_count <= OUT_N + 1);

  // an idle output beat while input arrives, and a drop
  c_gearbox_idle :
  cover property (@(posedge clk) disable iff (!reset_applied || !rst_n || flush) s_valid && !m_valid);
  c_gearbox_overflow :
  cover property (@(posedge clk) disable iff (!reset_applied || !rst_n) overflow);

endmodule
bind dvk_rsm_gearbox dvk_rsm_gearbox_sva #(
    .SPC  (SPC),
    .OCC_W(OCC_W),
    .CNT_W(CNT_W)
) u_gearbox_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .s_valid (s_valid),
    .s_count (s_count),
    .skip    (skip),
    .occ_reg (occ_reg),
    .m_valid (m_valid),
    .overflow(overflow)
);
