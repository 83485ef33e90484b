// Rotation of one symbol by a table phase: table entry, four products, sums
// and rounding to the symbol width. The blind path puts its quadrant step in
// front, and the pilot-aided path passes its blind beats through the last
// register.
module dvk_cpr_product #(
    parameter integer SYM_W = 10
) (
    input  wire                   clk,
    // both parts one bit wider than the output, so that a negation never wraps
    input  wire [2*(SYM_W+1)-1:0] sym_in,
    input  wire [            9:0] address,
    // three clocks after sym_in
    input  wire                   pass,
    input  wire [    2*SYM_W-1:0] pass_in,
    output wire [    2*SYM_W-1:0] sym_out
);

  localparam integer PHS_W = 12;
  localparam integer QS_W = SYM_W + 1;
  localparam integer PROD_W = QS_W + PHS_W;
  localparam integer SUM_W = PROD_W + 1;

  wire [PHS_W-1:0] tc;
  wire [PHS_W-1:0] ts;

  reg signed [QS_W-1:0] xi_reg;
  reg signed [QS_W-1:0] xq_reg;
  reg signed [PHS_W-1:0] tc_reg;
  reg signed [PHS_W-1:0] ts_reg;
  reg signed [PROD_W-1:0] ic_reg;
  reg signed [PROD_W-1:0] qs_reg;
  reg signed [PROD_W-1:0] qc_reg;
  reg signed [PROD_W-1:0] is_reg;
  reg signed [SUM_W-1:0] re_reg;
  reg signed [SUM_W-1:0] im_reg;
  reg [2*SYM_W-1:0] out_reg;
  wire [SYM_W-1:0] re_rnd;
  wire [SYM_W-1:0] im_rnd;

  dvk_cpr_cossin #(
      .PHS_W(PHS_W)
  ) u_phase (
      .address(address),
      .cos_val(tc),
      .sin_val(ts)
  );

  // table and symbol
  always @(posedge clk) begin
    tc_reg <= tc;
    ts_reg <= ts;
    xi_reg <= sym_in[QS_W-1:0];
    xq_reg <= sym_in[2*QS_W-1:QS_W];
  end

  // products and sums
  always @(posedge clk) begin
    ic_reg <= xi_reg * tc_reg;
    qs_reg <= xq_reg * ts_reg;
    qc_reg <= xq_reg * tc_reg;
    is_reg <= xi_reg * ts_reg;
    re_reg <= {ic_reg[PROD_W-1], ic_reg} + {qs_reg[PROD_W-1], qs_reg};
    im_reg <= {qc_reg[PROD_W-1], qc_reg} - {is_reg[PROD_W-1], is_reg};
  end

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(10),
      .OUT_W(SYM_W)
  ) u_rnd_re (
      .din (re_reg),
      .dout(re_rnd)
  );

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(10),
      .OUT_W(SYM_W)
  ) u_rnd_im (
      .din (im_reg),
      .dout(im_rnd)
  );

  always @(posedge clk) begin
    out_reg <= pass ? pass_in : {im_rnd, re_rnd};
  end

  assign sym_out = out_reg;

endmodule
