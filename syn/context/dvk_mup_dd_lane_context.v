// DD error lane as the MUP drives it, from registers on the decision, its
// phasor, the stored output word and the gain term. In the unit the word
// comes from the output RAM's macros, whose read data leave later than a flop.
module dvk_mup_dd_lane_context #(
    parameter integer SYM_W = 10,
    parameter integer PHS_W = 12,
    parameter integer ERR_W = 12,
    parameter integer GM_W  = 14
) (
    input  wire                            clk,
    input  wire [             2*SYM_W-1:0] decision,
    input  wire [             2*PHS_W-1:0] phasor,
    input  wire [             2*SYM_W-1:0] sym,
    input  wire [                GM_W-1:0] gain_minus,
    output wire [             2*ERR_W-1:0] err,
    output wire [             2*ERR_W-1:0] plain,
    output wire [2*(SYM_W+PHS_W+1-10)-1:0] rotated
);

  reg [2*SYM_W-1:0] decision_reg;
  reg [2*PHS_W-1:0] phasor_reg;
  reg [2*SYM_W-1:0] sym_reg;
  reg [GM_W-1:0] gain_minus_reg;

  always @(posedge clk) begin
    decision_reg <= decision;
    phasor_reg <= phasor;
    sym_reg <= sym;
    gain_minus_reg <= gain_minus;
  end

  dvk_mup_dd_lane #(
      .SYM_W(SYM_W),
      .PHS_W(PHS_W),
      .ERR_W(ERR_W),
      .GM_W (GM_W)
  ) u_lane (
      .clk       (clk),
      .decision  (decision_reg),
      .phasor    (phasor_reg),
      .sym       (sym_reg),
      .gain_minus(gain_minus_reg),
      .err       (err),
      .plain     (plain),
      .rotated   (rotated)
  );

endmodule
