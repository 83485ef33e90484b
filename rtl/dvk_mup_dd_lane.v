// DD error of one gradient lane. The decision is rotated back by its phasor
// into u, and the stored MEQ output y of the same beat arrives from the output
// RAM in the clock of the error register. The error with the gain term, its
// plain form u - y and u itself are registered together at the end of q+2.
module dvk_mup_dd_lane #(
    parameter integer SYM_W = 10,
    parameter integer PHS_W = 12,
    parameter integer ERR_W = 12,
    parameter integer GM_W  = 14
) (
    clk,
    decision,
    phasor,
    sym,
    gain_minus,
    err,
    plain,
    rotated
);

  localparam integer ERR_CPX = 2 * ERR_W;
  localparam integer ROT_W = SYM_W + PHS_W;
  localparam integer USUM_W = ROT_W + 1;
  localparam integer U_W = USUM_W - 10;
  localparam integer U_CPX = 2 * U_W;
  localparam integer ACC_W = U_W + 13;
  localparam [11:0] GAIN_HALF = 12'h800;

  input wire clk;
  input wire [2*SYM_W-1:0] decision;
  input wire [2*PHS_W-1:0] phasor;
  input wire [2*SYM_W-1:0] sym;
  input wire [GM_W-1:0] gain_minus;
  output wire [ERR_CPX-1:0] err;
  output wire [ERR_CPX-1:0] plain;
  output wire [U_CPX-1:0] rotated;

  wire signed [ GM_W-1:0] gain = gain_minus;
  wire signed [SYM_W-1:0] d_i = decision[SYM_W-1:0];
  wire signed [SYM_W-1:0] d_q = decision[2*SYM_W-1:SYM_W];
  wire signed [PHS_W-1:0] c_i = phasor[PHS_W-1:0];
  wire signed [PHS_W-1:0] c_q = phasor[2*PHS_W-1:PHS_W];

  reg signed  [ROT_W-1:0] ii_reg;
  reg signed  [ROT_W-1:0] qq_reg;
  reg signed  [ROT_W-1:0] qi_reg;
  reg signed  [ROT_W-1:0] iq_reg;

  // rotation by the conjugate phasor
  always @(posedge clk) begin
    ii_reg <= d_i * c_i;
    qq_reg <= d_q * c_q;
    qi_reg <= d_q * c_i;
    iq_reg <= d_i * c_q;
  end

  localparam signed [USUM_W-1:0] HALF = 512;
  // the low ten bits fall off the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [USUM_W-1:0] rot_i = ii_reg + qq_reg + HALF;
  wire signed [USUM_W-1:0] rot_q = qi_reg - iq_reg + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [U_W-1:0] u_i_reg;
  reg signed [U_W-1:0] u_q_reg;

  always @(posedge clk) begin
    u_i_reg <= rot_i[USUM_W-1:10];
    u_q_reg <= rot_q[USUM_W-1:10];
  end

  // error against the stored output, with and without the gain term
  wire signed [SYM_W-1:0] y_i = sym[SYM_W-1:0];
  wire signed [SYM_W-1:0] y_q = sym[2*SYM_W-1:SYM_W];
  wire signed [U_W:0] diff_i = {u_i_reg[U_W-1], u_i_reg} - {{(U_W + 1 - SYM_W) {y_i[SYM_W-1]}}, y_i};
  wire signed [U_W:0] diff_q = {u_q_reg[U_W-1], u_q_reg} - {{(U_W + 1 - SYM_W) {y_q[SYM_W-1]}}, y_q};

  // The word arrives in the clock of the error register, so u - y + round(y*W_D/4096)
  // is formed as one multiply-add, (4096*u + 2048 + y*(W_D - 4096)) >> 12, which is
  // exact because 4096*u has no bits below the shift.
  wire signed [ACC_W-1:0] base_i = $signed({u_i_reg[U_W-1], u_i_reg, GAIN_HALF});
  wire signed [ACC_W-1:0] base_q = $signed({u_q_reg[U_W-1], u_q_reg, GAIN_HALF});
  // the low twelve bits fall off the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] acc_i = base_i + y_i * gain;
  wire signed [ACC_W-1:0] acc_q = base_q + y_q * gain;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [U_W+1:0] full_i = {acc_i[ACC_W-1], acc_i[ACC_W-1:12]};
  wire signed [U_W+1:0] full_q = {acc_q[ACC_W-1], acc_q[ACC_W-1:12]};
  wire [ERR_W-1:0] e_i;
  wire [ERR_W-1:0] e_q;
  wire [ERR_W-1:0] e0_i;
  wire [ERR_W-1:0] e0_q;

  dvk_sat #(
      .IN_W (U_W + 2),
      .OUT_W(ERR_W)
  ) u_sat_i (
      .din (full_i),
      .dout(e_i)
  );

  dvk_sat #(
      .IN_W (U_W + 2),
      .OUT_W(ERR_W)
  ) u_sat_q (
      .din (full_q),
      .dout(e_q)
  );

  dvk_sat #(
      .IN_W (U_W + 1),
      .OUT_W(ERR_W)
  ) u_sat0_i (
      .din (diff_i),
      .dout(e0_i)
  );

  dvk_sat #(
      .IN_W (U_W + 1),
      .OUT_W(ERR_W)
  ) u_sat0_q (
      .din (diff_q),
      .dout(e0_q)
  );

  reg [ERR_CPX-1:0] err_reg;
  reg [ERR_CPX-1:0] e0_reg;
  reg [  U_CPX-1:0] u2_reg;

  always @(posedge clk) begin
    err_reg <= {e_q, e_i};
    e0_reg  <= {e0_q, e0_i};
    u2_reg  <= {u_q_reg, u_i_reg};
  end

  assign err = err_reg;
  assign plain = e0_reg;
  assign rotated = u2_reg;

endmodule
