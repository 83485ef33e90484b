// Fourth power of one symbol for the coarse offset estimate
module dvk_foe_pow4 #(
    parameter integer SYM_W = 10,
    parameter integer SQ_W  = 14,
    parameter integer P4_W  = 16
) (
    input  wire               clk,
    input  wire [2*SYM_W-1:0] sym_in,
    output wire [ 2*P4_W-1:0] pow_out
);

  localparam integer SQ_PROD_W = 2 * SYM_W;
  localparam integer SQ_SUM_W = SQ_PROD_W + 1;
  localparam integer P4_PROD_W = 2 * SQ_W;
  localparam integer P4_SUM_W = P4_PROD_W + 1;
  localparam integer SQ_SHIFT = 6;
  localparam integer P4_SHIFT = 8;

  wire signed [SYM_W-1:0] sym_i = sym_in[SYM_W-1:0];
  wire signed [SYM_W-1:0] sym_q = sym_in[2*SYM_W-1:SYM_W];

  reg signed [SQ_PROD_W-1:0] ii_reg;
  reg signed [SQ_PROD_W-1:0] qq_reg;
  reg signed [SQ_PROD_W-1:0] iq_reg;
  reg signed [SQ_SUM_W-1:0] sq_re_reg;
  reg signed [SQ_SUM_W-1:0] sq_im_reg;
  reg signed [SQ_W-1:0] x2_re_reg;
  reg signed [SQ_W-1:0] x2_im_reg;
  reg signed [P4_PROD_W-1:0] aa_reg;
  reg signed [P4_PROD_W-1:0] bb_reg;
  reg signed [P4_PROD_W-1:0] ab_reg;
  reg signed [P4_SUM_W-1:0] p4_re_reg;
  reg signed [P4_SUM_W-1:0] p4_im_reg;
  reg [2*P4_W-1:0] out_reg;
  wire [SQ_W-1:0] x2_re_rnd;
  wire [SQ_W-1:0] x2_im_rnd;
  wire [P4_W-1:0] p4_re_rnd;
  wire [P4_W-1:0] p4_im_rnd;

  // square
  always @(posedge clk) begin
    ii_reg <= sym_i * sym_i;
    qq_reg <= sym_q * sym_q;
    iq_reg <= sym_i * sym_q;
    sq_re_reg <= {ii_reg[SQ_PROD_W-1], ii_reg} - {qq_reg[SQ_PROD_W-1], qq_reg};
    sq_im_reg <= {iq_reg, 1'b0};
  end

  dvk_rnd_sat #(
      .IN_W (SQ_SUM_W),
      .SHIFT(SQ_SHIFT),
      .OUT_W(SQ_W)
  ) u_rnd_sq_re (
      .din (sq_re_reg),
      .dout(x2_re_rnd)
  );

  dvk_rnd_sat #(
      .IN_W (SQ_SUM_W),
      .SHIFT(SQ_SHIFT),
      .OUT_W(SQ_W)
  ) u_rnd_sq_im (
      .din (sq_im_reg),
      .dout(x2_im_rnd)
  );

  // square again
  always @(posedge clk) begin
    x2_re_reg <= x2_re_rnd;
    x2_im_reg <= x2_im_rnd;
    aa_reg <= x2_re_reg * x2_re_reg;
    bb_reg <= x2_im_reg * x2_im_reg;
    ab_reg <= x2_re_reg * x2_im_reg;
    p4_re_reg <= {aa_reg[P4_PROD_W-1], aa_reg} - {bb_reg[P4_PROD_W-1], bb_reg};
    p4_im_reg <= {ab_reg, 1'b0};
  end

  dvk_rnd_sat #(
      .IN_W (P4_SUM_W),
      .SHIFT(P4_SHIFT),
      .OUT_W(P4_W)
  ) u_rnd_p4_re (
      .din (p4_re_reg),
      .dout(p4_re_rnd)
  );

  dvk_rnd_sat #(
      .IN_W (P4_SUM_W),
      .SHIFT(P4_SHIFT),
      .OUT_W(P4_W)
  ) u_rnd_p4_im (
      .din (p4_im_reg),
      .dout(p4_im_rnd)
  );

  always @(posedge clk) begin
    out_reg <= {p4_im_rnd, p4_re_rnd};
  end

  assign pow_out = out_reg;

endmodule
