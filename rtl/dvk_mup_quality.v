// Gain estimate and decision-quality level from the decision beats. Per beat
// we sum Re(u conj(e0)) and |e_s|^2 over the gradient lanes in carry-save
// trees. The first sum drives the smoothed gain estimate A, whose scaled
// copies are the RDE and DD gain terms. The second is taken at the slicer's
// scale (y times the CPR's gain a_p) and gives the mean error power in units
// of D^2/4096, which a 64-beat average turns into dq_level.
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
    sym,
    scale,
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
  localparam integer K_W = 13;
  localparam integer VPROD_W = DQ_W + K_W;
  localparam integer SYM_CPX = 2 * SYM_W;
  localparam integer LCNT_W = 7;
  localparam [LCNT_W-1:0] LEVEL_RUN = 7'd64;

  input wire clk;
  input wire clear;
  input wire beat_valid;
  input wire [1:0] modulation;
  input wire [2*LANES*U_CPX-1:0] rotated;
  input wire [2*LANES*ERR_CPX-1:0] plain;
  input wire [2*LANES*SYM_CPX-1:0] sym;
  input wire [2*DVK_SCALE_W-1:0] scale;
  output wire [GTERM_W-1:0] gain_rde;
  output wire [GDD_W-1:0] gain_dd;
  output wire dq_valid;
  output wire [DQ_W-1:0] dq_level;

  // CPR gains of the decision clock, held for the output word in q+2
  reg [2*DVK_SCALE_W-1:0] scale_reg;
  reg [2*DVK_SCALE_W-1:0] scale_hold_reg;

  always @(posedge clk) begin
    scale_reg <= scale;
    scale_hold_reg <= scale_reg;
  end

  // gain products in q+3, power products in q+4
  wire [4*LANES*QG_W-1:0] gain_terms;
  wire [4*LANES*QQ_W-1:0] power_terms;

  genvar n;
  generate
    for (n = 0; n < 2 * LANES; n = n + 1) begin : g_lane
      localparam integer POL = n / LANES;

      wire [2*QP_W-1:0] gain_pair;
      wire [2*(2*ERR_W-1)-1:0] power_pair;

      dvk_mup_quality_lane #(
          .SYM_W  (SYM_W),
          .U_W    (U_W),
          .ERR_W  (ERR_W),
          .SCALE_W(DVK_SCALE_W)
      ) u_lane (
          .clk        (clk),
          .rotated    (rotated[n*U_CPX+:U_CPX]),
          .plain      (plain[n*ERR_CPX+:ERR_CPX]),
          .sym        (sym[n*SYM_CPX+:SYM_CPX]),
          .scale      (scale_hold_reg[POL*DVK_SCALE_W+:DVK_SCALE_W]),
          .gain_terms (gain_pair),
          .power_terms(power_pair)
      );

      wire [QP_W-1:0] ue_i = gain_pair[QP_W-1:0];
      wire [QP_W-1:0] ue_q = gain_pair[2*QP_W-1:QP_W];

      assign gain_terms[(2*n)*QG_W+:QG_W] = {{(QG_W - QP_W) {ue_i[QP_W-1]}}, ue_i};
      assign gain_terms[(2*n+1)*QG_W+:QG_W] = {{(QG_W - QP_W) {ue_q[QP_W-1]}}, ue_q};
      assign power_terms[(2*n)*QQ_W+:QQ_W] = {
        {(QQ_W - 2 * ERR_W + 1) {1'b0}}, power_pair[2*ERR_W-2:0]
      };
      assign power_terms[(2*n+1)*QQ_W+:QQ_W] = {
        {(QQ_W - 2 * ERR_W + 1) {1'b0}}, power_pair[4*ERR_W-3:2*ERR_W-1]
      };
    end
  endgenerate

  // decision beat in q, G in q+6, P in q+7
  wire [QG_W-1:0] gain_sum_tree;
  wire [QQ_W-1:0] power_sum_tree;
  reg [10:0] quality_valid_reg;
  reg [1:0] quality_mod_reg[0:8];
  integer quality_stage;

  always @(posedge clk) begin
    if (clear) begin
      quality_valid_reg <= 11'd0;
    end else begin
      quality_valid_reg <= {quality_valid_reg[9:0], beat_valid};
    end
  end

  always @(posedge clk) begin
    quality_mod_reg[0] <= modulation;
    for (quality_stage = 1; quality_stage < 9; quality_stage = quality_stage + 1) begin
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

  // gain estimate A, 4 (64QAM) or 2 (16QAM) times the smoothed mean of Re(u conj(u - y))
  reg signed [GAIN_W-1:0] gain_reg;
  wire quality_qam = (quality_mod_reg[6] == DVK_MOD_16QAM) || (quality_mod_reg[6] == DVK_MOD_64QAM);
  // the low bits fall off the mean
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [QG_W-1:0] gain_sum = gain_sum_tree;
  /* verilator lint_on UNUSEDSIGNAL */
  // 64QAM adds a quarter and 16QAM an eighth of the mean. Twice that rings at P=8 with a
  // period of about 170 beats and swings the output scale by 10 to 20 %.
  wire quality_64qam = (quality_mod_reg[6] == DVK_MOD_64QAM);
  wire signed [GNEXT_W-1:0] gain_mean = $signed(
      quality_64qam ? {{(GNEXT_W - QG_W + LOG_S + 3) {gain_sum[QG_W-1]}}, gain_sum[QG_W-1:LOG_S+3]}
                    : {{(GNEXT_W - QG_W + LOG_S + 4) {gain_sum[QG_W-1]}}, gain_sum[QG_W-1:LOG_S+4]}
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
  reg [K_W-1:0] level_scale;

  always @(*) begin
    case (quality_mod_reg[8])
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
    end else if (quality_valid_reg[10]) begin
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
