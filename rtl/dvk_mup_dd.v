// DD errors of the gradient lanes, with the DD gain term W_D - 4096 of the
// decision clock registered once for every lane.
module dvk_mup_dd #(
    parameter integer LANES  = 32,
    parameter integer SYM_W  = 10,
    parameter integer PHS_W  = 12,
    parameter integer ERR_W  = 12,
    parameter integer GAIN_W = 12
) (
    clk,
    dec_data,
    dec_phasor,
    out_word,
    gain_dd,
    err,
    plain,
    rotated
);

  localparam integer SYM_CPX = 2 * SYM_W;
  localparam integer PHS_CPX = 2 * PHS_W;
  localparam integer ERR_CPX = 2 * ERR_W;
  localparam integer U_W = SYM_W + PHS_W + 1 - 10;
  localparam integer U_CPX = 2 * U_W;
  localparam integer GM_W = GAIN_W + 2;
  localparam signed [GM_W-1:0] GM_OFFSET = 4096;

  input wire clk;
  input wire [LANES*SYM_CPX-1:0] dec_data;
  input wire [LANES*PHS_CPX-1:0] dec_phasor;
  input wire [LANES*SYM_CPX-1:0] out_word;
  input wire [GAIN_W-1:0] gain_dd;
  output wire [LANES*ERR_CPX-1:0] err;
  output wire [LANES*ERR_CPX-1:0] plain;
  output wire [LANES*U_CPX-1:0] rotated;

  // W_D of the decision clock, less 4096, for the gain term below
  reg signed [GAIN_W-1:0] gain_dd_reg;
  reg signed [  GM_W-1:0] gain_minus_reg;

  always @(posedge clk) begin
    gain_dd_reg <= gain_dd;
    gain_minus_reg <= {{(GM_W - GAIN_W) {gain_dd_reg[GAIN_W-1]}}, gain_dd_reg} - GM_OFFSET;
  end

  genvar n;
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      dvk_mup_dd_lane #(
          .SYM_W(SYM_W),
          .PHS_W(PHS_W),
          .ERR_W(ERR_W),
          .GM_W (GM_W)
      ) u_lane (
          .clk       (clk),
          .decision  (dec_data[n*SYM_CPX+:SYM_CPX]),
          .phasor    (dec_phasor[n*PHS_CPX+:PHS_CPX]),
          .sym       (out_word[n*SYM_CPX+:SYM_CPX]),
          .gain_minus(gain_minus_reg),
          .err       (err[n*ERR_CPX+:ERR_CPX]),
          .plain     (plain[n*ERR_CPX+:ERR_CPX]),
          .rotated   (rotated[n*U_CPX+:U_CPX])
      );
    end
  endgenerate

endmodule
