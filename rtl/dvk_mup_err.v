// CMA or radius-directed error of one gradient lane, y*(R - |y|^2) scaled to
// the symbol grid. The ring for RDE is picked by comparing |y|^2 with the
// midpoints between neighbouring rings. The radius error is also given as the
// lane's dispersion for the convergence flag.
module dvk_mup_err #(
    parameter integer SYM_W  = 10,
    parameter integer ERR_W  = 12,
    parameter integer GAIN_W = 18
) (
    input  wire               clk,
    input  wire [2*SYM_W-1:0] sym,
    input  wire               rde,
    input  wire [        1:0] modulation,
    input  wire [ GAIN_W-1:0] gain,
    output wire [2*ERR_W-1:0] err,
    output wire [  ERR_W-2:0] disp
);

  localparam integer SQ_W = 2 * SYM_W;
  localparam integer POW_W = SQ_W + 1;
  localparam integer RAD_W = 18;
  localparam integer DIFF_W = POW_W + 1;
  localparam integer R_W = 14;
  localparam integer PROD_W = SYM_W + R_W;

  localparam [RAD_W-1:0] RAD_ROUND = 32;

  localparam [1:0] MOD_16QAM = 2'd1;
  localparam [1:0] MOD_64QAM = 2'd2;

  // CMA radii
  localparam [RAD_W-1:0] CMA_QPSK = 32768;
  localparam [RAD_W-1:0] CMA_16QAM = 42887;
  localparam [RAD_W-1:0] CMA_64QAM = 45472;

  // 16QAM rings and midpoints
  localparam [RAD_W-1:0] R16_0 = 6498;
  localparam [RAD_W-1:0] R16_1 = 32490;
  localparam [RAD_W-1:0] R16_2 = 58482;
  localparam [POW_W-1:0] T16_0 = 19494;
  localparam [POW_W-1:0] T16_1 = 45486;

  // 64QAM rings and midpoints
  localparam [RAD_W-1:0] R64_0 = 1568;
  localparam [RAD_W-1:0] R64_1 = 7840;
  localparam [RAD_W-1:0] R64_2 = 14112;
  localparam [RAD_W-1:0] R64_3 = 20384;
  localparam [RAD_W-1:0] R64_4 = 26656;
  localparam [RAD_W-1:0] R64_5 = 39200;
  localparam [RAD_W-1:0] R64_6 = 45472;
  localparam [RAD_W-1:0] R64_7 = 58016;
  localparam [RAD_W-1:0] R64_8 = 76832;
  localparam [POW_W-1:0] T64_0 = 4704;
  localparam [POW_W-1:0] T64_1 = 10976;
  localparam [POW_W-1:0] T64_2 = 17248;
  localparam [POW_W-1:0] T64_3 = 23520;
  localparam [POW_W-1:0] T64_4 = 32928;
  localparam [POW_W-1:0] T64_5 = 42336;
  localparam [POW_W-1:0] T64_6 = 51744;
  localparam [POW_W-1:0] T64_7 = 67424;

  // squares
  reg signed [SYM_W-1:0] y0_i_reg;
  reg signed [SYM_W-1:0] y0_q_reg;
  reg [SQ_W-1:0] sq_i_reg;
  reg [SQ_W-1:0] sq_q_reg;
  wire signed [SYM_W-1:0] sym_i = sym[SYM_W-1:0];
  wire signed [SYM_W-1:0] sym_q = sym[2*SYM_W-1:SYM_W];
  wire signed [SQ_W-1:0] prod_i = sym_i * sym_i;
  wire signed [SQ_W-1:0] prod_q = sym_q * sym_q;

  always @(posedge clk) begin
    y0_i_reg <= sym_i;
    y0_q_reg <= sym_q;
    sq_i_reg <= prod_i;
    sq_q_reg <= prod_q;
  end

  // power
  reg [SYM_W-1:0] y1_i_reg;
  reg [SYM_W-1:0] y1_q_reg;
  reg [POW_W-1:0] pow1_reg;

  always @(posedge clk) begin
    y1_i_reg <= y0_i_reg;
    y1_q_reg <= y0_q_reg;
    pow1_reg <= {1'b0, sq_i_reg} + {1'b0, sq_q_reg};
  end

  // radius
  reg [RAD_W-1:0] radius;
  always @(*) begin
    if (!rde) begin
      case (modulation)
        MOD_16QAM: radius = CMA_16QAM;
        MOD_64QAM: radius = CMA_64QAM;
        default:   radius = CMA_QPSK;
      endcase
    end else if (modulation == MOD_64QAM) begin
      if (pow1_reg >= T64_7) radius = R64_8;
      else if (pow1_reg >= T64_6) radius = R64_7;
      else if (pow1_reg >= T64_5) radius = R64_6;
      else if (pow1_reg >= T64_4) radius = R64_5;
      else if (pow1_reg >= T64_3) radius = R64_4;
      else if (pow1_reg >= T64_2) radius = R64_3;
      else if (pow1_reg >= T64_1) radius = R64_2;
      else if (pow1_reg >= T64_0) radius = R64_1;
      else radius = R64_0;
    end else begin
      if (pow1_reg >= T16_1) radius = R16_2;
      else if (pow1_reg >= T16_0) radius = R16_1;
      else radius = R16_0;
    end
  end

  // A quarter of the CMA term anchors the RDE error to the constellation
  // scale, because the ring term alone also holds still at about 0.4 of it.
  // The gain term from the decisions then takes out what the anchor leaves.
  reg [RAD_W-1:0] anchor;
  always @(*) begin
    case (modulation)
      MOD_16QAM: anchor = CMA_16QAM >> 2;
      MOD_64QAM: anchor = CMA_64QAM >> 2;
      default:   anchor = {RAD_W{1'b0}};
    endcase
  end

  reg [SYM_W-1:0] y2_i_reg;
  reg [SYM_W-1:0] y2_q_reg;
  reg [POW_W-1:0] pow2_reg;
  reg [RAD_W-1:0] radius_reg;
  reg [POW_W-1:0] pow_err_reg;
  reg signed [DIFF_W-1:0] radius_err_reg;
  wire signed [DIFF_W-1:0] gain_ext = {{(DIFF_W - GAIN_W) {gain[GAIN_W-1]}}, gain};
  wire signed [DIFF_W-1:0] radius_ext = {{(DIFF_W - RAD_W) {1'b0}}, radius + RAD_ROUND};
  wire signed [DIFF_W-1:0] radius_rde = {{(DIFF_W - RAD_W) {1'b0}}, radius + RAD_ROUND + anchor};

  always @(posedge clk) begin
    y2_i_reg <= y1_i_reg;
    y2_q_reg <= y1_q_reg;
    pow2_reg <= pow1_reg;
    radius_reg <= radius + RAD_ROUND;
    pow_err_reg <= rde ? pow1_reg + (pow1_reg >> 2) : pow1_reg;
    radius_err_reg <= rde ? radius_rde + gain_ext : radius_ext;
  end

  // radius error, rounded to 14 bits
  // the low six bits fall off the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] diff = $signed(
      {{(DIFF_W - RAD_W) {1'b0}}, radius_reg}
  ) - $signed(
      {1'b0, pow2_reg}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] diff_err = radius_err_reg - $signed({1'b0, pow_err_reg});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [R_W-1:0] diff_sat;
  wire [R_W-1:0] diff_err_sat;

  dvk_sat #(
      .IN_W (DIFF_W - 6),
      .OUT_W(R_W)
  ) u_diff_sat (
      .din (diff[DIFF_W-1:6]),
      .dout(diff_sat)
  );

  dvk_sat #(
      .IN_W (DIFF_W - 6),
      .OUT_W(R_W)
  ) u_diff_err_sat (
      .din (diff_err[DIFF_W-1:6]),
      .dout(diff_err_sat)
  );

  reg signed [SYM_W-1:0] y3_i_reg;
  reg signed [SYM_W-1:0] y3_q_reg;
  reg signed [  R_W-1:0] r3_reg;
  reg signed [  R_W-1:0] r3_err_reg;

  always @(posedge clk) begin
    y3_i_reg   <= y2_i_reg;
    y3_q_reg   <= y2_q_reg;
    r3_reg     <= diff_sat;
    r3_err_reg <= diff_err_sat;
  end

  // dispersion: ones' complement magnitude, saturated
  localparam integer DISP_W = ERR_W - 1;
  wire [R_W-2:0] r_ones = r3_reg[R_W-2:0] ^ {(R_W - 1) {r3_reg[R_W-1]}};
  wire r_over = |r_ones[R_W-2:DISP_W];
  reg [DISP_W-1:0] disp4_reg;
  reg [DISP_W-1:0] disp5_reg;

  always @(posedge clk) begin
    disp4_reg <= r_over ? {DISP_W{1'b1}} : r_ones[DISP_W-1:0];
    disp5_reg <= disp4_reg;
  end

  // error products
  reg signed [PROD_W-1:0] p4_i_reg;
  reg signed [PROD_W-1:0] p4_q_reg;

  always @(posedge clk) begin
    p4_i_reg <= y3_i_reg * r3_err_reg;
    p4_q_reg <= y3_q_reg * r3_err_reg;
  end

  wire [ERR_W-1:0] e_i;
  wire [ERR_W-1:0] e_q;

  dvk_rnd_sat #(
      .IN_W (PROD_W),
      .SHIFT(8),
      .OUT_W(ERR_W)
  ) u_rnd_i (
      .din (p4_i_reg),
      .dout(e_i)
  );

  dvk_rnd_sat #(
      .IN_W (PROD_W),
      .SHIFT(8),
      .OUT_W(ERR_W)
  ) u_rnd_q (
      .din (p4_q_reg),
      .dout(e_q)
  );

  reg [2*ERR_W-1:0] err_reg;
  always @(posedge clk) begin
    err_reg <= {e_q, e_i};
  end

  assign err  = err_reg;
  assign disp = disp5_reg;

endmodule
