// One complex master tap: gradient over the gradient lanes, leaky update with
// the velocity term of RDE and DD, and the rounded 12-bit tap for the MEQ.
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
    parameter integer SHIFT_V = 3,
    parameter integer LEAK_V = 14,
    parameter integer INIT_I = 0
) (
    input  wire                       clk,
    input  wire                       init,
    input  wire [  LANES*2*ERR_W-1:0] err,
    input  wire [  LANES*2*SMP_W-1:0] win,
    input  wire [LANES*(SMP_W+1)-1:0] win_nq,
    input  wire                       track,
    input  wire                       update,
    input  wire                       update_dd,
    input  wire                       second_order,
    input  wire                       load,
    input  wire [          2*M_W-1:0] load_value,
    input  wire [          2*M_W-1:0] load_velocity,
    output wire [          2*M_W-1:0] master,
    output wire [          2*M_W-1:0] velocity,
    output wire [        2*TAP_W-1:0] tap
);

  localparam integer PROD_W = ERR_W + SMP_W + 1;
  localparam integer TERMS = 2 * LANES;
  localparam integer TAP_SHIFT = M_W - TAP_W;
  localparam [TAP_W-1:0] INIT_T = INIT_I[TAP_W-1:0];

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
  wire [2*M_W-1:0] master_now;

  dvk_mup_tap_step #(
      .M_W      (M_W),
      .TAP_W    (TAP_W),
      .GRAD_W   (GRAD_W),
      .SHIFT_CMA(SHIFT_CMA),
      .SHIFT_DD (SHIFT_DD),
      .LEAK     (LEAK),
      .SHIFT_V  (SHIFT_V),
      .LEAK_V   (LEAK_V),
      .INIT_I   (INIT_I)
  ) u_step (
      .clk          (clk),
      .grad         ({grad_q, grad_i}),
      .init         (init),
      .track        (track),
      .update       (update),
      .update_dd    (update_dd),
      .second_order (second_order),
      .load         (load),
      .load_value   (load_value),
      .load_velocity(load_velocity),
      .master       (master_now),
      .velocity     (velocity)
  );

  // tap for the MEQ
  wire [TAP_W-1:0] tap_i;
  wire [TAP_W-1:0] tap_q;

  dvk_rnd_sat #(
      .IN_W (M_W),
      .SHIFT(TAP_SHIFT),
      .OUT_W(TAP_W)
  ) u_rnd_i (
      .din (master_now[M_W-1:0]),
      .dout(tap_i)
  );

  dvk_rnd_sat #(
      .IN_W (M_W),
      .SHIFT(TAP_SHIFT),
      .OUT_W(TAP_W)
  ) u_rnd_q (
      .din (master_now[2*M_W-1:M_W]),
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

  assign master = master_now;
  assign tap = tap_reg;

endmodule
