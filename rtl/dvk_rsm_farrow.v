// Cubic Lagrange Farrow interpolator for one real component.
// The three polynomial coefficients, scaled by six, are formed from the
// four window samples, then evaluated in Horner form at the fraction f, and
// the sum is divided by six with a constant multiply. Eleven clocks.
module dvk_rsm_farrow #(
    parameter integer SMP_W  = 10,
    parameter integer FRAC_W = 15
) (
    input  wire              clk,
    input  wire [ SMP_W-1:0] x_m1,
    input  wire [ SMP_W-1:0] x_0,
    input  wire [ SMP_W-1:0] x_1,
    input  wire [ SMP_W-1:0] x_2,
    input  wire [FRAC_W-1:0] frac,
    output wire [ SMP_W-1:0] y
);

  localparam integer C_W = 16;
  localparam integer P_W = 2 * C_W;
  localparam integer SUM_W = 32;
  localparam signed [P_W-1:0] SIXTH = 32'sd10923;
  localparam integer SIXTH_SHIFT = 16;

  // stage 1: pair sums
  reg signed [C_W-1:0] a_reg;
  reg signed [C_W-1:0] na_reg;
  reg signed [C_W-1:0] b_reg;
  reg signed [C_W-1:0] e_reg;
  reg signed [C_W-1:0] m_reg;
  reg signed [C_W-1:0] x0_s1_reg;
  reg signed [C_W-1:0] x1_s1_reg;

  // stage 2
  reg signed [C_W-1:0] g_reg;
  reg signed [C_W-1:0] h_reg;
  reg signed [C_W-1:0] b3_reg;
  reg signed [C_W-1:0] a_s2_reg;
  reg signed [C_W-1:0] na_s2_reg;

  // stage 3
  reg signed [C_W-1:0] d3_reg;
  reg signed [C_W-1:0] d2_reg;
  reg signed [C_W-1:0] h3_reg;
  reg signed [C_W-1:0] na_s3_reg;

  // stages 4 to 11: Horner and the division by six
  // The floor shift drops the low product bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [P_W-1:0] p3_reg;
  reg signed [P_W-1:0] p2_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [C_W-1:0] d1_reg;
  reg signed [C_W-1:0] d2_s4_reg;
  reg signed [C_W-1:0] t2_reg;
  reg signed [C_W-1:0] d1_s5_reg;
  reg signed [C_W-1:0] d1_s6_reg;
  reg signed [C_W-1:0] t1_reg;
  reg signed [P_W-1:0] p1_reg;
  reg signed [P_W-1:0] p0_reg;
  reg signed [SUM_W-1:0] sum_reg;
  reg [SMP_W-1:0] y_reg;

  // fraction and x0 delay lines
  reg [FRAC_W-1:0] frac_reg[0:6];
  reg signed [C_W-1:0] x0_reg[0:8];

  wire signed [C_W-1:0] sm1 = {{(C_W - SMP_W) {x_m1[SMP_W-1]}}, x_m1};
  wire signed [C_W-1:0] s0 = {{(C_W - SMP_W) {x_0[SMP_W-1]}}, x_0};
  wire signed [C_W-1:0] s1 = {{(C_W - SMP_W) {x_1[SMP_W-1]}}, x_1};
  wire signed [C_W-1:0] s2 = {{(C_W - SMP_W) {x_2[SMP_W-1]}}, x_2};

  // multiplier operands, widened so the products need no truncation
  wire signed [P_W-1:0] f3 = {{(P_W - FRAC_W) {1'b0}}, frac_reg[2]};
  wire signed [P_W-1:0] f2 = {{(P_W - FRAC_W) {1'b0}}, frac_reg[4]};
  wire signed [P_W-1:0] f1 = {{(P_W - FRAC_W) {1'b0}}, frac_reg[6]};
  wire signed [P_W-1:0] d3_wide = {{C_W{d3_reg[C_W-1]}}, d3_reg};
  wire signed [P_W-1:0] t2_wide = {{C_W{t2_reg[C_W-1]}}, t2_reg};
  wire signed [P_W-1:0] t1_wide = {{C_W{t1_reg[C_W-1]}}, t1_reg};
  wire signed [P_W-1:0] t0_wide = {{FRAC_W{p1_reg[P_W-1]}}, p1_reg[P_W-1:FRAC_W]};
  wire signed [SUM_W-1:0] x0_wide = {x0_reg[8], {SIXTH_SHIFT{1'b0}}};
  wire [SMP_W-1:0] y_next;

  integer k1;
  always @(posedge clk) begin
    frac_reg[0] <= frac;
    x0_reg[0]   <= s0;
    for (k1 = 1; k1 < 7; k1 = k1 + 1) begin
      frac_reg[k1] <= frac_reg[k1-1];
    end
    for (k1 = 1; k1 < 9; k1 = k1 + 1) begin
      x0_reg[k1] <= x0_reg[k1-1];
    end

    // coefficients
    a_reg <= s2 - sm1;
    na_reg <= sm1 - s2;
    b_reg <= s0 - s1;
    e_reg <= sm1 + s1;
    m_reg <= sm1 + s0;
    x0_s1_reg <= s0;
    x1_s1_reg <= s1;

    g_reg <= e_reg - (x0_s1_reg <<< 1);
    h_reg <= m_reg - (x1_s1_reg <<< 1);
    b3_reg <= b_reg + (b_reg <<< 1);
    a_s2_reg <= a_reg;
    na_s2_reg <= na_reg;

    d3_reg <= a_s2_reg + b3_reg;
    d2_reg <= g_reg + (g_reg <<< 1);
    h3_reg <= h_reg + (h_reg <<< 1);
    na_s3_reg <= na_s2_reg;

    // Horner evaluation
    p3_reg <= d3_wide * f3;
    d1_reg <= na_s3_reg - h3_reg;
    d2_s4_reg <= d2_reg;

    t2_reg <= d2_s4_reg + p3_reg[FRAC_W+C_W-1:FRAC_W];
    d1_s5_reg <= d1_reg;

    p2_reg <= t2_wide * f2;
    d1_s6_reg <= d1_s5_reg;

    t1_reg <= d1_s6_reg + p2_reg[FRAC_W+C_W-1:FRAC_W];

    p1_reg <= t1_wide * f1;

    p0_reg <= t0_wide * SIXTH;

    sum_reg <= p0_reg + x0_wide;

    y_reg <= y_next;
  end

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(SIXTH_SHIFT),
      .OUT_W(SMP_W)
  ) u_round (
      .din (sum_reg),
      .dout(y_next)
  );

  assign y = y_reg;

endmodule
