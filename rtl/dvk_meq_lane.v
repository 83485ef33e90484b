// One output lane of the butterfly: two 15-tap complex filters summed.
// The tap rows carry the negated imaginary part, so every product feeds the
// carry-save tree with a plus sign.
module dvk_meq_lane #(
    parameter integer SMP_W = 10,
    parameter integer TAP_W = 12,
    parameter integer NTAP  = 15,
    parameter integer SUM_W = 28,
    parameter integer SHIFT = 9,
    parameter integer OUT_W = 10
) (
    input  wire                      clk,
    input  wire [  NTAP*2*SMP_W-1:0] win_x,
    input  wire [  NTAP*2*SMP_W-1:0] win_y,
    input  wire [  NTAP*2*TAP_W-1:0] tap_x,
    input  wire [  NTAP*2*TAP_W-1:0] tap_y,
    input  wire [NTAP*(TAP_W+1)-1:0] negq_x,
    input  wire [NTAP*(TAP_W+1)-1:0] negq_y,
    output wire [       2*OUT_W-1:0] dout
);

  localparam integer PROD_W = SMP_W + TAP_W + 1;
  localparam integer TERMS = 4 * NTAP;
  // levels 3, 6 and 9 of the 60-term tree
  localparam integer CUT_MASK = (1 << 2) | (1 << 5) | (1 << 8);

  wire [TERMS*SUM_W-1:0] terms_i;
  wire [TERMS*SUM_W-1:0] terms_q;

  genvar k;
  genvar f;
  generate
    for (f = 0; f < 2; f = f + 1) begin : g_filter
      wire [  NTAP*2*SMP_W-1:0] win = (f == 0) ? win_x : win_y;
      wire [  NTAP*2*TAP_W-1:0] tap = (f == 0) ? tap_x : tap_y;
      wire [NTAP*(TAP_W+1)-1:0] negq = (f == 0) ? negq_x : negq_y;

      for (k = 0; k < NTAP; k = k + 1) begin : g_tap
        wire signed [SMP_W-1:0] x_i = win[(2*k)*SMP_W+:SMP_W];
        wire signed [SMP_W-1:0] x_q = win[(2*k+1)*SMP_W+:SMP_W];
        wire signed [TAP_W-1:0] h_i = tap[(2*k)*TAP_W+:TAP_W];
        wire signed [TAP_W-1:0] h_q = tap[(2*k+1)*TAP_W+:TAP_W];
        wire signed [TAP_W:0] h_nq = negq[k*(TAP_W+1)+:TAP_W+1];

        reg signed [PROD_W-1:0] ii_reg;
        reg signed [PROD_W-1:0] qq_reg;
        reg signed [PROD_W-1:0] iq_reg;
        reg signed [PROD_W-1:0] qi_reg;

        // products
        always @(posedge clk) begin
          ii_reg <= h_i * x_i;
          qq_reg <= h_nq * x_q;
          iq_reg <= h_i * x_q;
          qi_reg <= h_q * x_i;
        end

        localparam integer BASE = 2 * (f * NTAP + k);
        assign terms_i[BASE*SUM_W+:SUM_W] = {{(SUM_W - PROD_W) {ii_reg[PROD_W-1]}}, ii_reg};
        assign terms_i[(BASE+1)*SUM_W+:SUM_W] = {{(SUM_W - PROD_W) {qq_reg[PROD_W-1]}}, qq_reg};
        assign terms_q[BASE*SUM_W+:SUM_W] = {{(SUM_W - PROD_W) {iq_reg[PROD_W-1]}}, iq_reg};
        assign terms_q[(BASE+1)*SUM_W+:SUM_W] = {{(SUM_W - PROD_W) {qi_reg[PROD_W-1]}}, qi_reg};
      end
    end
  endgenerate

  // carry-save reduction
  wire [SUM_W-1:0] sum_i;
  wire [SUM_W-1:0] sum_q;

  dvk_meq_tree #(
      .N       (TERMS),
      .W       (SUM_W),
      .CUT_MASK(CUT_MASK)
  ) u_tree_i (
      .clk (clk),
      .din (terms_i),
      .dout(sum_i)
  );

  dvk_meq_tree #(
      .N       (TERMS),
      .W       (SUM_W),
      .CUT_MASK(CUT_MASK)
  ) u_tree_q (
      .clk (clk),
      .din (terms_q),
      .dout(sum_q)
  );

  // round and saturate
  wire [OUT_W-1:0] out_i;
  wire [OUT_W-1:0] out_q;

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(OUT_W)
  ) u_rnd_i (
      .din (sum_i),
      .dout(out_i)
  );

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(OUT_W)
  ) u_rnd_q (
      .din (sum_q),
      .dout(out_q)
  );

  reg [2*OUT_W-1:0] out_reg;
  always @(posedge clk) begin
    out_reg <= {out_q, out_i};
  end

  assign dout = out_reg;

endmodule
