// One complex master tap: gradient over the gradient lanes, leaky update and
// the rounded 12-bit tap for the MEQ.
module dvk_mup_tap #(
    parameter integer LANES  = 16,
    parameter integer ERR_W  = 12,
    parameter integer SMP_W  = 10,
    parameter integer M_W    = 24,
    parameter integer TAP_W  = 12,
    parameter integer GRAD_W = 28,
    parameter integer SHIFT_CMA = 4,
    parameter integer SHIFT_DD = 3,
    parameter integer LEAK = 16,
    parameter integer INIT_I = 0
) (
    input  wire                       clk,
    input  wire                       init,
    input  wire [  LANES*2*ERR_W-1:0] err,
    input  wire [  LANES*2*SMP_W-1:0] win,
    input  wire [LANES*(SMP_W+1)-1:0] win_nq,
    input  wire                       update,
    input  wire                       update_dd,
    input  wire                       load,
    input  wire [          2*M_W-1:0] load_value,
    output wire [          2*M_W-1:0] master,
    output wire [        2*TAP_W-1:0] tap
);

  localparam integer PROD_W = ERR_W + SMP_W + 1;
  localparam integer TERMS = 2 * LANES;
  localparam integer SUM_W = GRAD_W + 1;
  localparam integer TAP_SHIFT = M_W - TAP_W;
  localparam [TAP_W-1:0] INIT_T = INIT_I[TAP_W-1:0];
  localparam [M_W-1:0] INIT_M = {INIT_T, {TAP_SHIFT{1'b0}}};

  // gradient products
  wire [TERMS*GRAD_W-1:0] terms_i;
  wire [TERMS*GRAD_W-1:0] terms_q;

  genvar n;
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      wire signed [ERR_W-1:0] e_i = err[(2*n)*ERR_W+:ERR_W];
      wire signed [ERR_W-1:0] e_q = err[(2*n+1)*ERR_W+:ERR_W];
      wire signed [SMP_W-1:0] x_i = win[(2*n)*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] x_q = win[(2*n+1)*SMP_W+:SMP_W];
      wire signed [SMP_W:0] x_nq = win_nq[n*(SMP_W+1)+:SMP_W+1];

      reg signed [PROD_W-1:0] ii_reg;
      reg signed [PROD_W-1:0] qq_reg;
      reg signed [PROD_W-1:0] qi_reg;
      reg signed [PROD_W-1:0] inq_reg;

      always @(posedge clk) begin
        ii_reg  <= e_i * x_i;
        qq_reg  <= e_q * x_q;
        qi_reg  <= e_q * x_i;
        inq_reg <= e_i * x_nq;
      end

      assign terms_i[(2*n)*GRAD_W+:GRAD_W]   = {{(GRAD_W - PROD_W) {ii_reg[PROD_W-1]}}, ii_reg};
      assign terms_i[(2*n+1)*GRAD_W+:GRAD_W] = {{(GRAD_W - PROD_W) {qq_reg[PROD_W-1]}}, qq_reg};
      assign terms_q[(2*n)*GRAD_W+:GRAD_W]   = {{(GRAD_W - PROD_W) {qi_reg[PROD_W-1]}}, qi_reg};
      assign terms_q[(2*n+1)*GRAD_W+:GRAD_W] = {{(GRAD_W - PROD_W) {inq_reg[PROD_W-1]}}, inq_reg};
    end
  endgenerate

  // sums over the lanes
  wire [GRAD_W-1:0] grad_i;
  wire [GRAD_W-1:0] grad_q;

  dvk_meq_tree #(
      .N       (TERMS),
      .W       (GRAD_W),
      .CUT_MASK(1 << 4)
  ) u_tree_i (
      .clk (clk),
      .din (terms_i),
      .dout(grad_i)
  );

  dvk_meq_tree #(
      .N       (TERMS),
      .W       (GRAD_W),
      .CUT_MASK(1 << 4)
  ) u_tree_q (
      .clk (clk),
      .din (terms_q),
      .dout(grad_q)
  );

  // leaky update
  reg signed [M_W-1:0] m_i_reg;
  reg signed [M_W-1:0] m_q_reg;

  wire signed [GRAD_W-1:0] step_i = update_dd ? ($signed(
      grad_i
  ) >>> SHIFT_DD) : ($signed(
      grad_i
  ) >>> SHIFT_CMA);
  wire signed [GRAD_W-1:0] step_q = update_dd ? ($signed(
      grad_q
  ) >>> SHIFT_DD) : ($signed(
      grad_q
  ) >>> SHIFT_CMA);
  wire signed [SUM_W-1:0] m_i_ext = {{(SUM_W - M_W) {m_i_reg[M_W-1]}}, m_i_reg};
  wire signed [SUM_W-1:0] m_q_ext = {{(SUM_W - M_W) {m_q_reg[M_W-1]}}, m_q_reg};
  wire signed [SUM_W-1:0] step_i_ext = {step_i[GRAD_W-1], step_i};
  wire signed [SUM_W-1:0] step_q_ext = {step_q[GRAD_W-1], step_q};
  wire signed [SUM_W-1:0] sum_i = m_i_ext + step_i_ext - (m_i_ext >>> LEAK);
  wire signed [SUM_W-1:0] sum_q = m_q_ext + step_q_ext - (m_q_ext >>> LEAK);
  wire [M_W-1:0] sat_i;
  wire [M_W-1:0] sat_q;

  dvk_sat #(
      .IN_W (SUM_W),
      .OUT_W(M_W)
  ) u_sat_i (
      .din (sum_i),
      .dout(sat_i)
  );

  dvk_sat #(
      .IN_W (SUM_W),
      .OUT_W(M_W)
  ) u_sat_q (
      .din (sum_q),
      .dout(sat_q)
  );

  always @(posedge clk) begin
    if (init) begin
      m_i_reg <= INIT_M;
      m_q_reg <= {M_W{1'b0}};
    end else if (load) begin
      m_i_reg <= load_value[M_W-1:0];
      m_q_reg <= load_value[2*M_W-1:M_W];
    end else if (update) begin
      m_i_reg <= sat_i;
      m_q_reg <= sat_q;
    end
  end

  // tap for the MEQ
  wire [TAP_W-1:0] tap_i;
  wire [TAP_W-1:0] tap_q;

  dvk_rnd_sat #(
      .IN_W (M_W),
      .SHIFT(TAP_SHIFT),
      .OUT_W(TAP_W)
  ) u_rnd_i (
      .din (m_i_reg),
      .dout(tap_i)
  );

  dvk_rnd_sat #(
      .IN_W (M_W),
      .SHIFT(TAP_SHIFT),
      .OUT_W(TAP_W)
  ) u_rnd_q (
      .din (m_q_reg),
      .dout(tap_q)
  );

  reg [2*TAP_W-1:0] tap_reg;
  always @(posedge clk) begin
    if (init) begin
      tap_reg <= {{TAP_W{1'b0}}, INIT_T};
    end else begin
      tap_reg <= {tap_q, tap_i};
    end
  end

  assign master = {m_q_reg, m_i_reg};
  assign tap = tap_reg;

endmodule
