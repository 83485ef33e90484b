// Gain estimate and decision-quality level from the decision beats. Per beat
// we sum Re(u conj(e0)) and |e0|^2 over the gradient lanes in carry-save
// trees. The first sum drives the smoothed gain estimate A, whose scaled
// copies are the RDE and DD gain terms, and the second gives the mean error
// power in units of D^2/4096, which a 64-beat average turns into dq_level.
module dvk_mup_quality #(
    parameter integer LANES = 16,
    parameter integer SYM_W = 10,
    parameter integer PHS_W = 12,
    parameter integer ERR_W = 12,
    parameter integer DQ_W = 16,
    parameter integer GTERM_W = 18,
    parameter integer GDD_W = 12
) (
    clk,
    clear,
    beat_valid,
    modulation,
    rotated,
    plain,
    gain_rde,
    gain_dd,
    dq_valid,
    dq_level
);

  `include "dvk_defs.vh"

  localparam integer LOG_S = $clog2(LANES);
  localparam integer ERR_CPX = 2 * ERR_W;
  localparam integer U_W = SYM_W + PHS_W + 1 - 10;
  localparam integer U_CPX = 2 * U_W;
  localparam integer GAIN_W = 22;
  localparam integer QP_W = U_W + ERR_W;
  localparam integer QG_W = QP_W + LOG_S + 2;
  localparam integer QQ_W = 2 * ERR_W - 1 + LOG_S + 2;
  localparam integer GNEXT_W = QG_W - LOG_S + 1;
  localparam integer LEVEL_W = 22;
  localparam integer SCALE_W = 13;
  localparam integer VPROD_W = DQ_W + SCALE_W;
  localparam integer LCNT_W = 7;
  localparam [LCNT_W-1:0] LEVEL_RUN = 7'd64;

  input wire clk;
  input wire clear;
  input wire beat_valid;
  input wire [1:0] modulation;
  input wire [2*LANES*U_CPX-1:0] rotated;
  input wire [2*LANES*ERR_CPX-1:0] plain;
  output wire [GTERM_W-1:0] gain_rde;
  output wire [GDD_W-1:0] gain_dd;
  output wire dq_valid;
  output wire [DQ_W-1:0] dq_level;

  // gain and power products
  wire [4*LANES*QG_W-1:0] gain_terms;
  wire [4*LANES*QQ_W-1:0] power_terms;

  genvar n;
  generate
    for (n = 0; n < 2 * LANES; n = n + 1) begin : g_lane
      wire signed [U_W-1:0] u_i = rotated[n*U_CPX+:U_W];
      wire signed [U_W-1:0] u_q = rotated[n*U_CPX+U_W+:U_W];
      wire signed [ERR_W-1:0] e0_i = plain[n*ERR_CPX+:ERR_W];
      wire signed [ERR_W-1:0] e0_q = plain[n*ERR_CPX+ERR_W+:ERR_W];

      reg signed [QP_W-1:0] ue_i_reg;
      reg signed [QP_W-1:0] ue_q_reg;
      reg [2*ERR_W-2:0] ee_i_reg;
      reg [2*ERR_W-2:0] ee_q_reg;

      /* verilator lint_off WIDTHTRUNC */
      // a square of a 12-bit part is at most 2^22
      always @(posedge clk) begin
        ue_i_reg <= u_i * e0_i;
        ue_q_reg <= u_q * e0_q;
        ee_i_reg <= e0_i * e0_i;
        ee_q_reg <= e0_q * e0_q;
      end
      /* verilator lint_on WIDTHTRUNC */

      assign gain_terms[(2*n)*QG_W+:QG_W] = {{(QG_W - QP_W) {ue_i_reg[QP_W-1]}}, ue_i_reg};
      assign gain_terms[(2*n+1)*QG_W+:QG_W] = {{(QG_W - QP_W) {ue_q_reg[QP_W-1]}}, ue_q_reg};
      assign power_terms[(2*n)*QQ_W+:QQ_W] = {{(QQ_W - 2 * ERR_W + 1) {1'b0}}, ee_i_reg};
      assign power_terms[(2*n+1)*QQ_W+:QQ_W] = {{(QQ_W - 2 * ERR_W + 1) {1'b0}}, ee_q_reg};
    end
  endgenerate

  // decision beat in q, products in q+3, sums in q+6
  wire [QG_W-1:0] gain_sum_tree;
  wire [QQ_W-1:0] power_sum_tree;
  reg [9:0] quality_valid_reg;
  reg [1:0] quality_mod_reg[0:9];
  integer quality_stage;

  always @(posedge clk) begin
    if (clear) begin
      quality_valid_reg <= 10'd0;
    end else begin
      quality_valid_reg <= {quality_valid_reg[8:0], beat_valid};
    end
  end

  always @(posedge clk) begin
    quality_mod_reg[0] <= modulation;
    for (quality_stage = 1; quality_stage < 10; quality_stage = quality_stage + 1) begin
      quality_mod_reg[quality_stage] <= quality_mod_reg[quality_stage-1];
    end
  end

  dvk_meq_tree #(
      .N       (4 * LANES),
      .W       (QG_W),
      .CUT_MASK((1 << 3) | (1 << 6))
  ) u_gain_tree (
      .clk (clk),
      .din (gain_terms),
      .dout(gain_sum_tree)
  );

  dvk_meq_tree #(
      .N       (4 * LANES),
      .W       (QQ_W),
      .CUT_MASK((1 << 3) | (1 << 6))
  ) u_power_tree (
      .clk (clk),
      .din (power_terms),
      .dout(power_sum_tree)
  );

  // gain estimate A, 8 (64QAM) or 4 (16QAM) times the smoothed mean of Re(u conj(u - y))
  reg signed [GAIN_W-1:0] gain_reg;
  wire quality_qam = (quality_mod_reg[6] == DVK_MOD_16QAM) || (quality_mod_reg[6] == DVK_MOD_64QAM);
  // the low bits fall off the mean
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [QG_W-1:0] gain_sum = gain_sum_tree;
  /* verilator lint_on UNUSEDSIGNAL */
  // 64QAM adds half and 16QAM a quarter of the mean, the most each gain loop takes without ringing
  wire quality_64qam = (quality_mod_reg[6] == DVK_MOD_64QAM);
  wire signed [GNEXT_W-1:0] gain_mean = $signed(
      quality_64qam ? {{(GNEXT_W - QG_W + LOG_S + 2) {gain_sum[QG_W-1]}}, gain_sum[QG_W-1:LOG_S+2]}
                    : {{(GNEXT_W - QG_W + LOG_S + 3) {gain_sum[QG_W-1]}}, gain_sum[QG_W-1:LOG_S+3]}
  );
  wire signed [GNEXT_W-1:0] gain_wide = $signed(
      {{(GNEXT_W - GAIN_W) {gain_reg[GAIN_W-1]}}, gain_reg}
  );
  wire signed [GNEXT_W-1:0] gain_next = gain_wide + gain_mean - (gain_wide >>> 4);
  wire [GAIN_W-1:0] gain_sat;

  dvk_sat #(
      .IN_W (GNEXT_W),
      .OUT_W(GAIN_W)
  ) u_gain_sat (
      .din (gain_next),
      .dout(gain_sat)
  );

  always @(posedge clk) begin
    if (clear) begin
      gain_reg <= {GAIN_W{1'b0}};
    end else if (quality_valid_reg[6] && quality_qam) begin
      gain_reg <= gain_sat;
    end
  end

  // gain terms, A/2 for RDE and A/32 for DD, saturated
  dvk_sat #(
      .IN_W (GAIN_W - 1),
      .OUT_W(GTERM_W)
  ) u_gain_rde (
      .din (gain_reg[GAIN_W-1:1]),
      .dout(gain_rde)
  );

  dvk_sat #(
      .IN_W (GAIN_W - 5),
      .OUT_W(GDD_W)
  ) u_gain_dd (
      .din (gain_reg[GAIN_W-1:5]),
      .dout(gain_dd)
  );

  // error power per beat in units of D^2 / 4096
  // the low bits fall off the mean
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QQ_W-1:0] power_sum = power_sum_tree;
  /* verilator lint_on UNUSEDSIGNAL */
  wire power_over = |power_sum[QQ_W-1:LOG_S+1+DQ_W];
  reg [DQ_W-1:0] power_mean_reg;
  reg [VPROD_W-1:0] power_prod_reg;
  reg [DQ_W-1:0] level_step_reg;
  reg [SCALE_W-1:0] level_scale;

  always @(*) begin
    case (quality_mod_reg[7])
      DVK_MOD_64QAM: level_scale = 13'd5350;
      DVK_MOD_16QAM: level_scale = 13'd1291;
      default: level_scale = 13'd256;
    endcase
  end

  // the low ten bits fall off the scale
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VPROD_W-1:0] power_prod = power_prod_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire level_over = |power_prod[VPROD_W-1:10+DQ_W];

  always @(posedge clk) begin
    power_mean_reg <= power_over ? {DQ_W{1'b1}} : power_sum[LOG_S+1+:DQ_W];
    power_prod_reg <= power_mean_reg * level_scale;
    level_step_reg <= level_over ? {DQ_W{1'b1}} : power_prod[10+:DQ_W];
  end

  // quality average, 64 times dq_level, loaded by the first beat after a restart
  reg  [LEVEL_W-1:0] level_reg;
  reg  [ LCNT_W-1:0] level_count_reg;
  wire [LEVEL_W-1:0] level_step = {{(LEVEL_W - DQ_W) {1'b0}}, level_step_reg};

  always @(posedge clk) begin
    if (clear) begin
      level_reg <= {LEVEL_W{1'b0}};
      level_count_reg <= {LCNT_W{1'b0}};
    end else if (quality_valid_reg[9]) begin
      level_reg <= (level_count_reg == {LCNT_W{1'b0}}) ? {level_step_reg, 6'd0} :
          level_reg + level_step - (level_reg >> 6);
      if (level_count_reg != LEVEL_RUN) begin
        level_count_reg <= level_count_reg + 1'b1;
      end
    end
  end

  assign dq_valid = (level_count_reg == LEVEL_RUN);
  assign dq_level = level_reg[LEVEL_W-1:6];

endmodule
