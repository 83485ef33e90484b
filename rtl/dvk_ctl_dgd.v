// DGD monitor. Every 64 clocks we sweep the 15 taps of the equalizer, one tap
// index per clock, and sum the first moment of the input-side Gram matrix
// W^H W about the centre tap, with the Y row moved by the framer's offset
// difference. The difference of its two eigenvalues over its trace is the
// delay between the principal states in symbols, and a serial square root
// and a serial division give it in 1/256 symbol.
module dvk_ctl_dgd #(
    parameter integer NTAP    = 15,
    parameter integer TAP_W   = 12,
    parameter integer DGD_W   = 16,
    parameter integer DELTA_W = 5
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [4*NTAP*2*TAP_W-1:0] taps,
    input  wire [       DELTA_W-1:0] delta,
    output wire [         DGD_W-1:0] dgd
);

  localparam integer STEP_W = 7;
  localparam integer WEIGHT_W = DELTA_W + 2;
  localparam integer PROD_W = 2 * TAP_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer TERM_W = SUM_W + WEIGHT_W;
  localparam integer ACC_W = TERM_W + 3;
  localparam integer MAG_W = ACC_W + 1;
  localparam integer NORM_W = 15;
  localparam integer ROOT_W = 16;
  localparam integer NUM_W = ROOT_W + 8;
  localparam integer CENTRE = (NTAP - 1) / 2;

  // schedule of one sweep, in clocks of the step counter
  localparam integer ACC_FIRST = 4;
  localparam integer ACC_LAST = ACC_FIRST + NTAP - 1;
  localparam integer ROOT_LAST = ACC_LAST + 4 + ROOT_W;
  localparam integer DIV_LAST = ROOT_LAST + NUM_W;
  localparam [STEP_W-1:0] T_ACC_FIRST = ACC_FIRST[STEP_W-1:0];
  localparam [STEP_W-1:0] T_ACC_LAST = ACC_LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] T_MAG = T_ACC_LAST + 1'b1;
  localparam [STEP_W-1:0] T_SHIFT = T_MAG + 1'b1;
  localparam [STEP_W-1:0] T_SQUARE = T_SHIFT + 1'b1;
  localparam [STEP_W-1:0] T_SUM = T_SQUARE + 1'b1;
  localparam [STEP_W-1:0] T_ROOT_LAST = ROOT_LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] T_DIV_FIRST = T_ROOT_LAST + 1'b1;
  localparam [STEP_W-1:0] T_DIV_LAST = DIV_LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] T_OUT = T_DIV_LAST + 1'b1;
  localparam [STEP_W-1:0] T_TAP_END = NTAP[STEP_W-1:0];

  reg [STEP_W-1:0] step_reg;

  always @(posedge clk) begin
    if (!rst_n || step_reg == T_OUT) begin
      step_reg <= {STEP_W{1'b0}};
    end else begin
      step_reg <= step_reg + 1'b1;
    end
  end

  // taps of index k = step, filters XX, XY, YX, YY
  wire [3:0] tap_index = (step_reg < T_TAP_END) ? step_reg[3:0] : 4'd0;
  wire signed [WEIGHT_W-1:0] weight_x = $signed({3'b000, tap_index}) - CENTRE[WEIGHT_W-1:0];
  wire signed [WEIGHT_W-1:0] delta_taps = {delta[DELTA_W-1], delta, 1'b0};
  reg signed [TAP_W-1:0] re_reg[0:3];
  reg signed [TAP_W-1:0] im_reg[0:3];
  reg signed [WEIGHT_W-1:0] weight_x1_reg;
  reg signed [WEIGHT_W-1:0] weight_y1_reg;
  integer filter;
  integer tap;

  always @(posedge clk) begin
    for (filter = 0; filter < 4; filter = filter + 1) begin
      for (tap = 0; tap < NTAP; tap = tap + 1) begin
        if (tap_index == tap[3:0]) begin
          re_reg[filter] <= taps[(filter*NTAP+tap)*2*TAP_W+:TAP_W];
          im_reg[filter] <= taps[(filter*NTAP+tap)*2*TAP_W+TAP_W+:TAP_W];
        end
      end
    end
    weight_x1_reg <= weight_x;
    weight_y1_reg <= weight_x + delta_taps;
  end

  // products
  reg signed [PROD_W-1:0] sq_re_reg[0:3];
  reg signed [PROD_W-1:0] sq_im_reg[0:3];
  reg signed [PROD_W-1:0] rr_reg[0:1];
  reg signed [PROD_W-1:0] ii_reg[0:1];
  reg signed [PROD_W-1:0] ri_reg[0:1];
  reg signed [PROD_W-1:0] ir_reg[0:1];
  reg signed [WEIGHT_W-1:0] weight_x2_reg;
  reg signed [WEIGHT_W-1:0] weight_y2_reg;
  integer row;

  always @(posedge clk) begin
    for (filter = 0; filter < 4; filter = filter + 1) begin
      sq_re_reg[filter] <= re_reg[filter] * re_reg[filter];
      sq_im_reg[filter] <= im_reg[filter] * im_reg[filter];
    end
    for (row = 0; row < 2; row = row + 1) begin
      rr_reg[row] <= re_reg[2*row] * re_reg[2*row+1];
      ii_reg[row] <= im_reg[2*row] * im_reg[2*row+1];
      ri_reg[row] <= re_reg[2*row] * im_reg[2*row+1];
      ir_reg[row] <= im_reg[2*row] * re_reg[2*row+1];
    end
    weight_x2_reg <= weight_x1_reg;
    weight_y2_reg <= weight_y1_reg;
  end

  // Gram matrix parts per output row: power difference of the two inputs, the
  // cross product conj(XX) XY or conj(YX) YY, and the energy
  wire signed [SUM_W-1:0] sq_re_0 = {{2{sq_re_reg[0][PROD_W-1]}}, sq_re_reg[0]};
  wire signed [SUM_W-1:0] sq_im_0 = {{2{sq_im_reg[0][PROD_W-1]}}, sq_im_reg[0]};
  wire signed [SUM_W-1:0] sq_re_1 = {{2{sq_re_reg[1][PROD_W-1]}}, sq_re_reg[1]};
  wire signed [SUM_W-1:0] sq_im_1 = {{2{sq_im_reg[1][PROD_W-1]}}, sq_im_reg[1]};
  wire signed [SUM_W-1:0] sq_re_2 = {{2{sq_re_reg[2][PROD_W-1]}}, sq_re_reg[2]};
  wire signed [SUM_W-1:0] sq_im_2 = {{2{sq_im_reg[2][PROD_W-1]}}, sq_im_reg[2]};
  wire signed [SUM_W-1:0] sq_re_3 = {{2{sq_re_reg[3][PROD_W-1]}}, sq_re_reg[3]};
  wire signed [SUM_W-1:0] sq_im_3 = {{2{sq_im_reg[3][PROD_W-1]}}, sq_im_reg[3]};
  wire signed [SUM_W-1:0] rr_0 = {{2{rr_reg[0][PROD_W-1]}}, rr_reg[0]};
  wire signed [SUM_W-1:0] rr_1 = {{2{rr_reg[1][PROD_W-1]}}, rr_reg[1]};
  wire signed [SUM_W-1:0] ii_0 = {{2{ii_reg[0][PROD_W-1]}}, ii_reg[0]};
  wire signed [SUM_W-1:0] ii_1 = {{2{ii_reg[1][PROD_W-1]}}, ii_reg[1]};
  wire signed [SUM_W-1:0] ri_0 = {{2{ri_reg[0][PROD_W-1]}}, ri_reg[0]};
  wire signed [SUM_W-1:0] ri_1 = {{2{ri_reg[1][PROD_W-1]}}, ri_reg[1]};
  wire signed [SUM_W-1:0] ir_0 = {{2{ir_reg[0][PROD_W-1]}}, ir_reg[0]};
  wire signed [SUM_W-1:0] ir_1 = {{2{ir_reg[1][PROD_W-1]}}, ir_reg[1]};

  reg signed [SUM_W-1:0] power_x_reg;
  reg signed [SUM_W-1:0] power_y_reg;
  reg signed [SUM_W-1:0] cross_x_re_reg;
  reg signed [SUM_W-1:0] cross_y_re_reg;
  reg signed [SUM_W-1:0] cross_x_im_reg;
  reg signed [SUM_W-1:0] cross_y_im_reg;
  reg signed [SUM_W-1:0] energy_x_reg;
  reg signed [SUM_W-1:0] energy_y_reg;
  reg signed [WEIGHT_W-1:0] weight_x3_reg;
  reg signed [WEIGHT_W-1:0] weight_y3_reg;

  always @(posedge clk) begin
    power_x_reg <= sq_re_0 + sq_im_0 - sq_re_1 - sq_im_1;
    power_y_reg <= sq_re_2 + sq_im_2 - sq_re_3 - sq_im_3;
    cross_x_re_reg <= rr_0 + ii_0;
    cross_y_re_reg <= rr_1 + ii_1;
    cross_x_im_reg <= ri_0 - ir_0;
    cross_y_im_reg <= ri_1 - ir_1;
    energy_x_reg <= sq_re_0 + sq_im_0 + sq_re_1 + sq_im_1;
    energy_y_reg <= sq_re_2 + sq_im_2 + sq_re_3 + sq_im_3;
    weight_x3_reg <= weight_x2_reg;
    weight_y3_reg <= weight_y2_reg;
  end

  // moment terms, each row with its own weight
  wire signed [TERM_W-1:0] power_x_ext = {{WEIGHT_W{power_x_reg[SUM_W-1]}}, power_x_reg};
  wire signed [TERM_W-1:0] power_y_ext = {{WEIGHT_W{power_y_reg[SUM_W-1]}}, power_y_reg};
  wire signed [TERM_W-1:0] cross_x_re_ext = {{WEIGHT_W{cross_x_re_reg[SUM_W-1]}}, cross_x_re_reg};
  wire signed [TERM_W-1:0] cross_y_re_ext = {{WEIGHT_W{cross_y_re_reg[SUM_W-1]}}, cross_y_re_reg};
  wire signed [TERM_W-1:0] cross_x_im_ext = {{WEIGHT_W{cross_x_im_reg[SUM_W-1]}}, cross_x_im_reg};
  wire signed [TERM_W-1:0] cross_y_im_ext = {{WEIGHT_W{cross_y_im_reg[SUM_W-1]}}, cross_y_im_reg};
  wire signed [TERM_W-1:0] energy_x_ext = {{WEIGHT_W{energy_x_reg[SUM_W-1]}}, energy_x_reg};
  wire signed [TERM_W-1:0] energy_y_ext = {{WEIGHT_W{energy_y_reg[SUM_W-1]}}, energy_y_reg};
  wire signed [TERM_W-1:0] weight_x_ext = {{SUM_W{weight_x3_reg[WEIGHT_W-1]}}, weight_x3_reg};
  wire signed [TERM_W-1:0] weight_y_ext = {{SUM_W{weight_y3_reg[WEIGHT_W-1]}}, weight_y3_reg};

  reg signed  [TERM_W-1:0] diff_x_term_reg;
  reg signed  [TERM_W-1:0] diff_y_term_reg;
  reg signed  [TERM_W-1:0] cross_x_re_term_reg;
  reg signed  [TERM_W-1:0] cross_y_re_term_reg;
  reg signed  [TERM_W-1:0] cross_x_im_term_reg;
  reg signed  [TERM_W-1:0] cross_y_im_term_reg;
  reg signed  [TERM_W-1:0] energy_term_reg;

  always @(posedge clk) begin
    diff_x_term_reg <= weight_x_ext * power_x_ext;
    diff_y_term_reg <= weight_y_ext * power_y_ext;
    cross_x_re_term_reg <= weight_x_ext * cross_x_re_ext;
    cross_y_re_term_reg <= weight_y_ext * cross_y_re_ext;
    cross_x_im_term_reg <= weight_x_ext * cross_x_im_ext;
    cross_y_im_term_reg <= weight_y_ext * cross_y_im_ext;
    energy_term_reg <= energy_x_ext + energy_y_ext;
  end

  // sums over the sweep, the two row terms and the sum in one carry-save add
  wire signed [ACC_W-1:0] diff_x_term = {
    {(ACC_W - TERM_W) {diff_x_term_reg[TERM_W-1]}}, diff_x_term_reg
  };
  wire signed [ACC_W-1:0] diff_y_term = {
    {(ACC_W - TERM_W) {diff_y_term_reg[TERM_W-1]}}, diff_y_term_reg
  };
  wire signed [ACC_W-1:0] cross_x_re_term = {
    {(ACC_W - TERM_W) {cross_x_re_term_reg[TERM_W-1]}}, cross_x_re_term_reg
  };
  wire signed [ACC_W-1:0] cross_y_re_term = {
    {(ACC_W - TERM_W) {cross_y_re_term_reg[TERM_W-1]}}, cross_y_re_term_reg
  };
  wire signed [ACC_W-1:0] cross_x_im_term = {
    {(ACC_W - TERM_W) {cross_x_im_term_reg[TERM_W-1]}}, cross_x_im_term_reg
  };
  wire signed [ACC_W-1:0] cross_y_im_term = {
    {(ACC_W - TERM_W) {cross_y_im_term_reg[TERM_W-1]}}, cross_y_im_term_reg
  };
  wire signed [ACC_W-1:0] energy_term = {
    {(ACC_W - TERM_W) {energy_term_reg[TERM_W-1]}}, energy_term_reg
  };

  reg signed [ACC_W-1:0] diff_acc_reg;
  reg signed [ACC_W-1:0] cross_re_acc_reg;
  reg signed [ACC_W-1:0] cross_im_acc_reg;
  reg signed [ACC_W-1:0] energy_acc_reg;

  always @(posedge clk) begin
    if (step_reg == T_ACC_FIRST) begin
      diff_acc_reg <= diff_x_term + diff_y_term;
      cross_re_acc_reg <= cross_x_re_term + cross_y_re_term;
      cross_im_acc_reg <= cross_x_im_term + cross_y_im_term;
      energy_acc_reg <= energy_term;
    end else if (step_reg > T_ACC_FIRST && step_reg <= T_ACC_LAST) begin
      diff_acc_reg <= diff_acc_reg + diff_x_term + diff_y_term;
      cross_re_acc_reg <= cross_re_acc_reg + cross_x_re_term + cross_y_re_term;
      cross_im_acc_reg <= cross_im_acc_reg + cross_x_im_term + cross_y_im_term;
      energy_acc_reg <= energy_acc_reg + energy_term;
    end
  end

  // magnitudes of the eigenvalue spread parts, the off-diagonal one doubled
  wire signed [MAG_W-1:0] diff_wide = {diff_acc_reg[ACC_W-1], diff_acc_reg};
  wire signed [MAG_W-1:0] cross_re_wide = {cross_re_acc_reg, 1'b0};
  wire signed [MAG_W-1:0] cross_im_wide = {cross_im_acc_reg, 1'b0};

  reg [MAG_W-1:0] mag_diff_reg;
  reg [MAG_W-1:0] mag_re_reg;
  reg [MAG_W-1:0] mag_im_reg;
  reg [MAG_W-1:0] mag_energy_reg;

  always @(posedge clk) begin
    if (step_reg == T_MAG) begin
      mag_diff_reg <= diff_wide[MAG_W-1] ? -diff_wide : diff_wide;
      mag_re_reg <= cross_re_wide[MAG_W-1] ? -cross_re_wide : cross_re_wide;
      mag_im_reg <= cross_im_wide[MAG_W-1] ? -cross_im_wide : cross_im_wide;
      mag_energy_reg <= {1'b0, energy_acc_reg};
    end
  end

  // common shift that brings the largest of the four below 2^15
  wire [MAG_W-1:0] mag_any = mag_diff_reg | mag_re_reg | mag_im_reg | mag_energy_reg;
  reg [5:0] shift;
  integer bit_index;

  always @* begin
    shift = 6'd0;
    for (bit_index = NORM_W; bit_index < MAG_W; bit_index = bit_index + 1) begin
      if (mag_any[bit_index]) begin
        shift = bit_index[5:0] - NORM_W[5:0] + 6'd1;
      end
    end
  end

  // The shift clears every bit above NORM_W, so only the low bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ MAG_W-1:0] shift_diff = mag_diff_reg >> shift;
  wire [ MAG_W-1:0] shift_re = mag_re_reg >> shift;
  wire [ MAG_W-1:0] shift_im = mag_im_reg >> shift;
  wire [ MAG_W-1:0] shift_energy = mag_energy_reg >> shift;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [NORM_W-1:0] norm_diff_reg;
  reg  [NORM_W-1:0] norm_re_reg;
  reg  [NORM_W-1:0] norm_im_reg;
  reg  [NORM_W-1:0] norm_energy_reg;

  always @(posedge clk) begin
    if (step_reg == T_SHIFT) begin
      norm_diff_reg <= shift_diff[NORM_W-1:0];
      norm_re_reg <= shift_re[NORM_W-1:0];
      norm_im_reg <= shift_im[NORM_W-1:0];
      norm_energy_reg <= shift_energy[NORM_W-1:0];
    end
  end

  reg [2*NORM_W-1:0] sq_diff_reg;
  reg [2*NORM_W-1:0] sq_cross_re_reg;
  reg [2*NORM_W-1:0] sq_cross_im_reg;

  always @(posedge clk) begin
    if (step_reg == T_SQUARE) begin
      sq_diff_reg <= norm_diff_reg * norm_diff_reg;
      sq_cross_re_reg <= norm_re_reg * norm_re_reg;
      sq_cross_im_reg <= norm_im_reg * norm_im_reg;
    end
  end

  // square root, two radicand bits per clock
  reg [2*ROOT_W-1:0] radicand_reg;
  reg [ROOT_W-1:0] root_rem_reg;
  reg [ROOT_W-1:0] root_reg;
  wire [ROOT_W+1:0] root_rem_shift = {root_rem_reg, radicand_reg[2*ROOT_W-1-:2]};
  wire [ROOT_W+1:0] root_trial = {root_reg, 2'b01};
  wire root_fits = root_rem_shift >= root_trial;

  // The remainder stays below 2^16 up to the last step, whose remainder is
  // not used, so its top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROOT_W+1:0] root_rem_next = root_fits ? root_rem_shift - root_trial : root_rem_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (step_reg == T_SUM) begin
      radicand_reg <= {2'b00, sq_diff_reg} + {2'b00, sq_cross_re_reg} + {2'b00, sq_cross_im_reg};
      root_rem_reg <= {ROOT_W{1'b0}};
      root_reg <= {ROOT_W{1'b0}};
    end else if (step_reg > T_SUM && step_reg <= T_ROOT_LAST) begin
      radicand_reg <= {radicand_reg[2*ROOT_W-3:0], 2'b00};
      root_rem_reg <= root_rem_next[ROOT_W-1:0];
      root_reg <= {root_reg[ROOT_W-2:0], root_fits};
    end
  end

  // restoring division of 256 x root by the energy, one quotient bit per clock
  reg [NUM_W-1:0] quotient_reg;
  reg [NORM_W-1:0] div_rem_reg;
  wire [NORM_W:0] div_rem_shift = {div_rem_reg, quotient_reg[NUM_W-1]};
  wire div_fits = div_rem_shift >= {1'b0, norm_energy_reg};

  // the remainder is below the divisor, which is below 2^15
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NORM_W:0] div_rem_next = div_fits ? div_rem_shift - {1'b0, norm_energy_reg} : div_rem_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (step_reg == T_ROOT_LAST) begin
      quotient_reg <= {root_reg[ROOT_W-2:0], root_fits, 8'd0};
      div_rem_reg  <= {NORM_W{1'b0}};
    end else if (step_reg >= T_DIV_FIRST && step_reg <= T_DIV_LAST) begin
      div_rem_reg  <= div_rem_next[NORM_W-1:0];
      quotient_reg <= {quotient_reg[NUM_W-2:0], div_fits};
    end
  end

  // result, zero without tap energy, saturated to the field
  reg [DGD_W-1:0] dgd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dgd_reg <= {DGD_W{1'b0}};
    end else if (step_reg == T_OUT) begin
      if (norm_energy_reg == {NORM_W{1'b0}}) begin
        dgd_reg <= {DGD_W{1'b0}};
      end else if (|quotient_reg[NUM_W-1:DGD_W]) begin
        dgd_reg <= {DGD_W{1'b1}};
      end else begin
        dgd_reg <= quotient_reg[DGD_W-1:0];
      end
    end
  end

  assign dgd = dgd_reg;

endmodule
