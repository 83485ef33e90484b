// Godard timing detector, frequency-aided PI loop filter and NCO.
// Each bins beat contributes the 2x2 matrix of band-edge products between
// the polarizations. The matrix is scaled to a common exponent and its
// determinant goes through a CORDIC: half its angle is the timing phase, the
// square root of its magnitude is the clock-tone metric. At N=16 the loop
// uses the sum of the last 16 matrices instead. The NCO sends one timing
// word per bins beat to the resampler.
module dvk_ted #(
    parameter integer SPC  = 8,
    parameter integer NFFT = 32
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_tone_thr,
    gb_overflow,
    s_bin_valid,
    s_bin_data,
    s_bin_bank,
    s_bin_offset,
    m_tim_valid,
    m_tim_mu,
    m_tim_step,
    m_tone_valid,
    m_tone_metric,
    m_tone_bank,
    tim_lock,
    tim_loss
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [DVK_TONE_W-1:0] cfg_tone_thr;
  input wire gb_overflow;
  input wire s_bin_valid;
  input wire [2 * NFFT * 2 * DVK_BIN_W-1:0] s_bin_data;
  input wire s_bin_bank;
  input wire [DVK_OFS_W-1:0] s_bin_offset;
  output wire m_tim_valid;
  output wire [DVK_MU_W-1:0] m_tim_mu;
  output wire [DVK_STEP_W-1:0] m_tim_step;
  output wire m_tone_valid;
  output wire [DVK_TONE_W-1:0] m_tone_metric;
  output wire m_tone_bank;
  output wire tim_lock;
  output wire tim_loss;

  localparam integer LOG2_N = $clog2(NFFT);
  localparam integer LOG2_LANES = $clog2(2 * SPC);
  localparam integer LANES = 2 * SPC;
  localparam integer HALF_W = (NFFT >= 64) ? NFFT / 32 : 2;
  localparam integer TAPS = 2 * HALF_W + 1;
  localparam integer LEVELS = $clog2(TAPS);
  localparam integer PAD = 1 << LEVELS;
  localparam integer CPX_W = 2 * DVK_BIN_W;
  localparam integer PROD_W = 2 * DVK_BIN_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer J_W = TERM_W + LEVELS;
  localparam integer WINDOW = (NFFT <= 16) ? 16 : 1;
  localparam integer WINDOW_BITS = $clog2(WINDOW);
  localparam integer SUM_W = J_W + WINDOW_BITS;
  localparam integer NORM_W = 14;
  localparam integer NORM_TOP = NORM_W - 1;
  localparam integer EXP_W = 5;
  localparam integer TOP_KEEP_INT = NORM_TOP - 1;
  localparam [EXP_W-1:0] TOP_KEEP = TOP_KEEP_INT[EXP_W-1:0];
  localparam integer DP_W = 2 * NORM_W;
  localparam integer DET_W = DP_W + 2;
  localparam integer XY_W = 32;
  localparam integer STEPS = 12;
  localparam integer ROOT_W = XY_W / 2;
  localparam integer SHIFT_MAX = NFFT / 8;
  localparam integer SHIFTS = 2 * SHIFT_MAX + 1;
  localparam integer HALF_N = NFFT / 2;
  localparam integer STEP_LIMIT = ((1 << 21) / (2 * SPC + 2) < 32767) ? (1 << 21) / (2 * SPC + 2) : 32767;
  localparam integer INT_W = 32;
  localparam integer LOCK_COUNT = 64;
  localparam integer COUNT_W = 7;
  localparam integer LOCK_LAST_INT = LOCK_COUNT - 1;
  localparam [COUNT_W-1:0] LOCK_LAST = LOCK_LAST_INT[COUNT_W-1:0];
  localparam integer MU_FRAC = 15;
  localparam integer KI_SHIFT = 13;
  localparam integer KF_SHIFT = 16;
  localparam integer KP_SHIFT = 5;
  localparam integer GEAR_SHIFT = 2;
  // A difference of errors beyond an eighth of a turn is taken as a wrap on
  // noise and left out of the slow gear's frequency term.
  localparam signed [15:0] WRAP_GUARD = 16'sd8192;
  // The slow gear starts from the mean of i over the errors of 2^12 symbols.
  localparam integer MEAN_SHIFT = 13 - LOG2_LANES;
  localparam integer MEAN_W = INT_W + MEAN_SHIFT;
  localparam integer MEAN_COUNT_W = MEAN_SHIFT + 1;
  localparam [MEAN_COUNT_W-1:0] MEAN_COUNT_MAX = 1 << MEAN_SHIFT;
  localparam integer TONE_SHIFT = 8;
  localparam integer NCO_W = DVK_MU_W + 9;
  localparam [INT_W-1:0] INTEG_LIMIT = STEP_LIMIT * 256;
  localparam [INT_W-1:0] STEP_LIMIT_W = STEP_LIMIT;
  localparam integer LANES_M1 = LANES - 1;
  localparam integer LANES_P1 = LANES + 1;
  localparam signed [NCO_W-1:0] LANES_SHORT = LANES_M1[NCO_W-1:0];
  localparam signed [NCO_W-1:0] LANES_FULL = LANES[NCO_W-1:0];
  localparam signed [NCO_W-1:0] LANES_LONG = LANES_P1[NCO_W-1:0];
  localparam signed [NCO_W-1:0] ONE_SAMPLE = 1 << MU_FRAC;

  // fixed start steps of the attempts: 0, +1,000 and +500 ppm
  localparam signed [DVK_STEP_W-1:0] START_1 = 16'sd2097;
  localparam signed [DVK_STEP_W-1:0] START_2 = 16'sd1049;
  // A loop whose mean |e| lies below 7/8 of a uniform error's has held the phase.
  localparam [15:0] HELD_SPREAD = 16'd14336;
  localparam integer SPREAD_W = 16 + MEAN_SHIFT;

  // detector pipeline positions, counted in clocks after the input register
  localparam integer AT_TERM = 3;
  localparam integer AT_SUM = AT_TERM + LEVELS;
  localparam integer AT_PICK = AT_SUM + ((WINDOW > 1) ? 2 : 0);
  localparam integer AT_EXP = AT_PICK + 1;
  localparam integer AT_NORM = AT_EXP + 1;
  localparam integer AT_DPROD = AT_NORM + 1;
  localparam integer AT_DPAIR = AT_DPROD + 1;
  localparam integer AT_DET = AT_DPAIR + 1;
  localparam integer AT_CORDIC = AT_DET + 1 + STEPS;
  localparam integer AT_ROOT = AT_CORDIC + 1 + ROOT_W;
  localparam integer AT_TONE = AT_ROOT + 1;
  localparam integer DEPTH = AT_TONE + 1;


  // reset copy
  reg rst_reg;
  always @(posedge clk) begin
    rst_reg <= rst_n;
  end

  wire loop_run = (seq_state >= DVK_ST_TIMING) && !acq_restart;

  // input register and bin-set shift
  reg in_valid_reg;
  reg in_bank_reg;
  reg in_sum_reg;
  // Bins away from both band edges are never read, and synthesis drops their
  // flops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*NFFT*CPX_W-1:0] in_bins_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LOG2_N-1:0] shift_reg;

  wire signed [DVK_OFS_W:0] offset_round = $signed(
      {s_bin_offset[DVK_OFS_W-1], s_bin_offset}
  ) + $signed(
      {{DVK_OFS_W{1'b0}}, 1'b1} << (DVK_OFS_W - 1 - LOG2_N)
  );
  wire signed [LOG2_N+1:0] offset_bins = {
    offset_round[DVK_OFS_W], offset_round[DVK_OFS_W:DVK_OFS_W-LOG2_N]
  };
  wire signed [LOG2_N+1:0] shift_limit = SHIFT_MAX[LOG2_N+1:0];

  always @(posedge clk) begin
    if (!rst_reg) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_bin_valid;
    end
    in_bank_reg <= s_bin_bank;
    in_sum_reg  <= (WINDOW > 1) && (seq_state >= DVK_ST_TIMING);
    in_bins_reg <= s_bin_data;
    if (offset_bins > shift_limit) begin
      shift_reg <= shift_limit[LOG2_N-1:0];
    end else if (offset_bins < -shift_limit) begin
      shift_reg <= -shift_limit[LOG2_N-1:0];
    end else begin
      shift_reg <= offset_bins[LOG2_N-1:0];
    end
  end

  // detector valid, bank and NCO phase along the pipeline
  reg [DEPTH:1] det_valid_reg;
  reg [DEPTH:1] det_bank_reg;
  reg [DEPTH:1] det_sum_reg;
  reg [DVK_MU_W-1:0] det_mu_reg[1:AT_CORDIC];
  reg [DVK_MU_W-1:0] mu_reg;

  integer i1;
  always @(posedge clk) begin
    if (!rst_reg || acq_restart) begin
      det_valid_reg <= {DEPTH{1'b0}};
    end else begin
      det_valid_reg <= {det_valid_reg[DEPTH-1:1], in_valid_reg};
    end
    det_bank_reg  <= {det_bank_reg[DEPTH-1:1], in_bank_reg};
    det_sum_reg   <= {det_sum_reg[DEPTH-1:1], in_sum_reg};
    det_mu_reg[1] <= mu_reg;
    for (i1 = 2; i1 <= AT_CORDIC; i1 = i1 + 1) begin
      det_mu_reg[i1] <= det_mu_reg[i1-1];
    end
  end

  // band-edge bin pairs and their products X_p(a) * conj(X_q(b)), entry 2p + q
  reg [2*TAPS*CPX_W-1:0] edge_a_reg;
  reg [2*TAPS*CPX_W-1:0] edge_b_reg;
  reg [4*TAPS*PROD_W-1:0] prod_rr_reg;
  reg [4*TAPS*PROD_W-1:0] prod_ii_reg;
  reg [4*TAPS*PROD_W-1:0] prod_ir_reg;
  reg [4*TAPS*PROD_W-1:0] prod_ri_reg;
  wire [4*TAPS*J_W-1:0] term_re;
  wire [4*TAPS*J_W-1:0] term_im;

  // position of the shift among the bins a tap can reach, 0 for -SHIFT_MAX
  wire [LOG2_N-1:0] shift_pick = shift_reg + SHIFT_MAX[LOG2_N-1:0];

  genvar tap;
  genvar gp;
  genvar k;
  genvar level;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      for (gp = 0; gp < 2; gp = gp + 1) begin : g_pol
        // The clamped shift reaches only SHIFTS bins around each band edge, so
        // each tap picks its bin from those with a tree of word muxes on the
        // bits of shift_pick, rather than shifting the whole bin word. Level
        // LOG2_N holds the bins, zero beyond SHIFTS, and level 0 the pick.
        for (level = 0; level <= LOG2_N; level = level + 1) begin : g_level
          wire [(1<<level)*CPX_W-1:0] word_a;
          wire [(1<<level)*CPX_W-1:0] word_b;

          for (k = 0; k < (1 << level); k = k + 1) begin : g_word
            if (level == LOG2_N) begin : g_bin
              localparam integer BIN_A = (NFFT + NFFT / 4 + tap - HALF_W + k - SHIFT_MAX) % NFFT;
              localparam integer BIN_B = (BIN_A + HALF_N) % NFFT;
              if (k < SHIFTS) begin : g_used
                assign word_a[k*CPX_W+:CPX_W] = in_bins_reg[(gp*NFFT+BIN_A)*CPX_W+:CPX_W];
                assign word_b[k*CPX_W+:CPX_W] = in_bins_reg[(gp*NFFT+BIN_B)*CPX_W+:CPX_W];
              end else begin : g_pad
                assign word_a[k*CPX_W+:CPX_W] = {CPX_W{1'b0}};
                assign word_b[k*CPX_W+:CPX_W] = {CPX_W{1'b0}};
              end
            end else begin : g_mux
              assign word_a[k*CPX_W+:CPX_W] = shift_pick[LOG2_N-1-level] ?
                  g_level[level+1].word_a[(2*k+1)*CPX_W+:CPX_W] :
                  g_level[level+1].word_a[(2*k)*CPX_W+:CPX_W];
              assign word_b[k*CPX_W+:CPX_W] = shift_pick[LOG2_N-1-level] ?
                  g_level[level+1].word_b[(2*k+1)*CPX_W+:CPX_W] :
                  g_level[level+1].word_b[(2*k)*CPX_W+:CPX_W];
            end
          end
        end

        always @(posedge clk) begin
          edge_a_reg[(gp*TAPS+tap)*CPX_W+:CPX_W] <= g_level[0].word_a;
          edge_b_reg[(gp*TAPS+tap)*CPX_W+:CPX_W] <= g_level[0].word_b;
        end
      end

      for (gp = 0; gp < 4; gp = gp + 1) begin : g_entry
        localparam integer POL_A = gp / 2;
        localparam integer POL_B = gp % 2;
        localparam integer AT = (gp * TAPS + tap) * PROD_W;
        wire signed [DVK_BIN_W-1:0] a_re = edge_a_reg[(POL_A*TAPS+tap)*CPX_W+:DVK_BIN_W];
        wire signed [DVK_BIN_W-1:0] a_im = edge_a_reg[(POL_A*TAPS+tap)*CPX_W+DVK_BIN_W+:DVK_BIN_W];
        wire signed [DVK_BIN_W-1:0] b_re = edge_b_reg[(POL_B*TAPS+tap)*CPX_W+:DVK_BIN_W];
        wire signed [DVK_BIN_W-1:0] b_im = edge_b_reg[(POL_B*TAPS+tap)*CPX_W+DVK_BIN_W+:DVK_BIN_W];
        wire [PROD_W-1:0] rr = prod_rr_reg[AT+:PROD_W];
        wire [PROD_W-1:0] ii = prod_ii_reg[AT+:PROD_W];
        wire [PROD_W-1:0] ir = prod_ir_reg[AT+:PROD_W];
        wire [PROD_W-1:0] ri = prod_ri_reg[AT+:PROD_W];

        always @(posedge clk) begin
          prod_rr_reg[AT+:PROD_W] <= a_re * b_re;
          prod_ii_reg[AT+:PROD_W] <= a_im * b_im;
          prod_ir_reg[AT+:PROD_W] <= a_im * b_re;
          prod_ri_reg[AT+:PROD_W] <= a_re * b_im;
        end

        assign term_re[(gp*TAPS+tap)*J_W+:J_W] = {{(J_W - PROD_W) {rr[PROD_W-1]}}, rr} +
            {{(J_W - PROD_W) {ii[PROD_W-1]}}, ii};
        assign term_im[(gp*TAPS+tap)*J_W+:J_W] = {{(J_W - PROD_W) {ir[PROD_W-1]}}, ir} -
            {{(J_W - PROD_W) {ri[PROD_W-1]}}, ri};
      end
    end
  endgenerate

  // complex terms, then the adder tree over the taps
  reg signed [J_W-1:0] tree_re_reg[0:LEVELS][0:3][0:PAD-1];
  reg signed [J_W-1:0] tree_im_reg[0:LEVELS][0:3][0:PAD-1];

  integer entry1;
  integer k1;
  integer level1;
  always @(posedge clk) begin
    for (entry1 = 0; entry1 < 4; entry1 = entry1 + 1) begin
      for (k1 = 0; k1 < PAD; k1 = k1 + 1) begin
        if (k1 < TAPS) begin
          tree_re_reg[0][entry1][k1] <= term_re[(entry1*TAPS+k1)*J_W+:J_W];
          tree_im_reg[0][entry1][k1] <= term_im[(entry1*TAPS+k1)*J_W+:J_W];
        end else begin
          tree_re_reg[0][entry1][k1] <= {J_W{1'b0}};
          tree_im_reg[0][entry1][k1] <= {J_W{1'b0}};
        end
      end
      for (level1 = 1; level1 <= LEVELS; level1 = level1 + 1) begin
        for (k1 = 0; k1 < (PAD >> level1); k1 = k1 + 1) begin
          tree_re_reg[level1][entry1][k1] <= tree_re_reg[level1-1][entry1][2*k1] + tree_re_reg[level1-1][entry1][2*k1+1];
          tree_im_reg[level1][entry1][k1] <= tree_im_reg[level1-1][entry1][2*k1] + tree_im_reg[level1-1][entry1][2*k1+1];
        end
      end
    end
  end

  // moving sum of the matrix over the last WINDOW valid beats
  wire signed [SUM_W-1:0] pick_part[0:7];

  genvar part_index;
  generate
    if (WINDOW > 1) begin : g_window
      for (part_index = 0; part_index < 8; part_index = part_index + 1) begin : g_part
        reg signed [J_W-1:0] line_reg[0:WINDOW-1];
        reg signed [J_W:0] diff_reg;
        reg signed [J_W-1:0] beat_reg;
        reg signed [J_W-1:0] beat_d_reg;
        reg signed [SUM_W-1:0] sum_reg;
        wire signed [J_W-1:0] newest = part_index[0] ? tree_im_reg[LEVELS][part_index/2][0] :
            tree_re_reg[LEVELS][part_index/2][0];
        wire signed [J_W-1:0] oldest = line_reg[WINDOW-1];
        integer slot;

        // A restart empties the sum along with the beats in flight, so that
        // the beat of the restart clock enters an empty sum.
        always @(posedge clk) begin
          if (!rst_reg || acq_restart) begin
            for (slot = 0; slot < WINDOW; slot = slot + 1) begin
              line_reg[slot] <= {J_W{1'b0}};
            end
            sum_reg <= {SUM_W{1'b0}};
          end else begin
            if (det_valid_reg[AT_SUM]) begin
              line_reg[0] <= newest;
              for (slot = 1; slot < WINDOW; slot = slot + 1) begin
                line_reg[slot] <= line_reg[slot-1];
              end
            end
            if (det_valid_reg[AT_SUM+1]) begin
              sum_reg <= sum_reg + {{(SUM_W - J_W - 1) {diff_reg[J_W]}}, diff_reg};
            end
          end
          diff_reg   <= {newest[J_W-1], newest} - {oldest[J_W-1], oldest};
          beat_reg   <= newest;
          beat_d_reg <= beat_reg;
        end

        assign pick_part[part_index] = det_sum_reg[AT_PICK] ? sum_reg :
            {{(SUM_W - J_W) {beat_d_reg[J_W-1]}}, beat_d_reg};
      end
    end else begin : g_single
      for (part_index = 0; part_index < 8; part_index = part_index + 1) begin : g_part
        assign pick_part[part_index] = part_index[0] ? tree_im_reg[LEVELS][part_index/2][0] :
            tree_re_reg[LEVELS][part_index/2][0];
      end
    end
  endgenerate

  // common exponent
  reg [SUM_W-1:0] magnitude_or;
  reg [EXP_W-1:0] top_bit;
  reg [EXP_W-1:0] exponent_reg;
  reg signed [SUM_W-1:0] j_reg[0:7];
  reg signed [NORM_W-1:0] norm_reg[0:7];
  reg [EXP_W-1:0] exponent_norm_reg;
  reg signed [SUM_W-1:0] part;
  // The exponent leaves only sign copies above the kept bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [NORM_W-1:0] norm_next[0:7];

  integer k2;
  always @(*) begin
    for (k2 = 0; k2 < 8; k2 = k2 + 1) begin
      scaled = j_reg[k2] >>> exponent_reg;
      norm_next[k2] = scaled[NORM_W-1:0];
    end
  end

  integer k7;
  integer k3;
  always @(*) begin
    magnitude_or = {SUM_W{1'b0}};
    for (k7 = 0; k7 < 8; k7 = k7 + 1) begin
      part = pick_part[k7];
      magnitude_or = magnitude_or | (part[SUM_W-1] ? ~part : part);
    end
    top_bit = {EXP_W{1'b0}};
    for (k3 = 0; k3 < SUM_W; k3 = k3 + 1) begin
      if (magnitude_or[k3]) begin
        top_bit = k3[EXP_W-1:0];
      end
    end
  end

  integer k8;
  integer k4;
  always @(posedge clk) begin
    exponent_reg <= (top_bit > TOP_KEEP) ? top_bit - TOP_KEEP : {EXP_W{1'b0}};
    for (k8 = 0; k8 < 8; k8 = k8 + 1) begin
      j_reg[k8] <= pick_part[k8];
    end
    for (k4 = 0; k4 < 8; k4 = k4 + 1) begin
      norm_reg[k4] <= norm_next[k4];
    end
    exponent_norm_reg <= exponent_reg;
  end

  // determinant of [[XX, XY], [YX, YY]]
  reg signed [DP_W-1:0] det_prod_reg[0:7];
  reg signed [DET_W-1:0] det_pair_reg[0:3];
  reg signed [DET_W-1:0] det_re_reg;
  reg signed [DET_W-1:0] det_im_reg;
  reg [EXP_W-1:0] exponent_d_reg[AT_DPROD:AT_TONE];
  reg signed [DET_W-1:0] prod_wide[0:7];

  integer k5;
  always @(*) begin
    for (k5 = 0; k5 < 8; k5 = k5 + 1) begin
      prod_wide[k5] = {{(DET_W - DP_W) {det_prod_reg[k5][DP_W-1]}}, det_prod_reg[k5]};
    end
  end

  integer k6;
  always @(posedge clk) begin
    det_prod_reg[0] <= norm_reg[0] * norm_reg[6];
    det_prod_reg[1] <= norm_reg[1] * norm_reg[7];
    det_prod_reg[2] <= norm_reg[0] * norm_reg[7];
    det_prod_reg[3] <= norm_reg[1] * norm_reg[6];
    det_prod_reg[4] <= norm_reg[2] * norm_reg[4];
    det_prod_reg[5] <= norm_reg[3] * norm_reg[5];
    det_prod_reg[6] <= norm_reg[2] * norm_reg[5];
    det_prod_reg[7] <= norm_reg[3] * norm_reg[4];

    det_pair_reg[0] <= prod_wide[0] - prod_wide[1];
    det_pair_reg[1] <= prod_wide[2] + prod_wide[3];
    det_pair_reg[2] <= prod_wide[4] - prod_wide[5];
    det_pair_reg[3] <= prod_wide[6] + prod_wide[7];

    det_re_reg <= det_pair_reg[0] - det_pair_reg[2];
    det_im_reg <= det_pair_reg[1] - det_pair_reg[3];

    exponent_d_reg[AT_DPROD] <= exponent_norm_reg;
    for (k6 = AT_DPROD + 1; k6 <= AT_TONE; k6 = k6 + 1) begin
      exponent_d_reg[k6] <= exponent_d_reg[k6-1];
    end
  end

  // angle and magnitude
  wire [XY_W-1:0] magnitude;
  wire [15:0] angle;

  dvk_ted_cordic #(
      .IN_W (DET_W),
      .XY_W (XY_W),
      .STEPS(STEPS)
  ) u_cordic (
      .clk      (clk),
      .in_re    (det_re_reg),
      .in_im    (det_im_reg),
      .magnitude(magnitude),
      .angle    (angle)
  );

  // timing error
  reg err_valid_reg;
  reg signed [15:0] err_reg;
  wire [15:0] mu_phase = {det_mu_reg[AT_CORDIC][MU_FRAC-1:0], 1'b0};

  always @(posedge clk) begin
    if (!rst_reg || acq_restart) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= det_valid_reg[AT_CORDIC];
    end
    err_reg <= $signed(16'd0 - angle - mu_phase);
  end

  // tone metric
  wire [ROOT_W-1:0] root;
  reg [DVK_TONE_W-1:0] tone_reg;
  reg tone_valid_reg;
  reg tone_bank_reg;
  // The metric scale drops the low eight bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ROOT_W+31-1:0] tone_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  dvk_ted_isqrt #(
      .IN_W(XY_W)
  ) u_isqrt (
      .clk     (clk),
      .radicand(magnitude),
      .root    (root)
  );

  // the sum of WINDOW matrices takes log2(WINDOW) more bits off the metric
  always @(*) begin
    tone_wide = ({{31{1'b0}}, root} << exponent_d_reg[AT_ROOT]) >> (det_sum_reg[AT_ROOT] ? WINDOW_BITS : 0);
  end

  always @(posedge clk) begin
    if (!rst_reg || acq_restart) begin
      tone_valid_reg <= 1'b0;
    end else begin
      tone_valid_reg <= det_valid_reg[AT_ROOT];
    end
    tone_bank_reg <= det_bank_reg[AT_ROOT];
    tone_reg <= (|tone_wide[ROOT_W+31-1:DVK_TONE_W+TONE_SHIFT]) ? {DVK_TONE_W{1'b1}} :
        tone_wide[TONE_SHIFT+:DVK_TONE_W];
  end

  // Each acquisition attempt starts the loop from a start step. At an attempt
  // end (seq_state falls below TIMING) a loop that ran 2^MEAN_SHIFT errors
  // since its last clear and held the phase hands its mean step to the next
  // attempt, one that ran fewer is tried again from the same step, and any
  // other moves to the next of the three fixed steps.
  reg loop_run_last_reg;
  reg [1:0] start_index_reg;
  reg signed [DVK_STEP_W-1:0] start_step_reg;
  reg signed [MEAN_W-1:0] mean_reg;
  reg [MEAN_COUNT_W-1:0] mean_count_reg;
  reg [SPREAD_W-1:0] spread_reg;

  wire attempt_end = loop_run_last_reg && (seq_state < DVK_ST_TIMING);
  wire mean_full = mean_count_reg == MEAN_COUNT_MAX;
  wire phase_held = spread_reg[SPREAD_W-1:MEAN_SHIFT+11] < HELD_SPREAD[15:11];
  wire signed [MEAN_W-1:0] mean_step = mean_reg >>> (MEAN_SHIFT + 8);
  wire signed [MEAN_W-1:0] step_top = {{(MEAN_W - DVK_STEP_W) {1'b0}}, START_1};
  wire signed [DVK_STEP_W-1:0] held_step = mean_step[MEAN_W-1] ? {DVK_STEP_W{1'b0}} :
      (mean_step > step_top) ? START_1 : mean_step[DVK_STEP_W-1:0];
  wire [1:0] index_next = (start_index_reg == 2'd2) ? 2'd0 : start_index_reg + 2'd1;
  wire [1:0] start_index = (!rst_reg || acq_restart) ? 2'd0 :
      (attempt_end && mean_full && !phase_held) ? index_next : start_index_reg;
  reg signed [DVK_STEP_W-1:0] fixed_step;
  reg signed [DVK_STEP_W-1:0] start_step;

  always @(*) begin
    case (start_index)
      2'd1: fixed_step = START_1;
      2'd2: fixed_step = START_2;
      default: fixed_step = {DVK_STEP_W{1'b0}};
    endcase
    if (!rst_reg || acq_restart) begin
      start_step = {DVK_STEP_W{1'b0}};
    end else if (attempt_end && mean_full) begin
      start_step = phase_held ? held_step : fixed_step;
    end else begin
      start_step = start_step_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_reg) begin
      loop_run_last_reg <= 1'b0;
      start_index_reg   <= 2'd0;
      start_step_reg    <= {DVK_STEP_W{1'b0}};
    end else begin
      loop_run_last_reg <= loop_run;
      start_index_reg   <= start_index;
      start_step_reg    <= start_step;
    end
  end

  wire signed [INT_W-1:0] start_integ = {
    {(INT_W - DVK_STEP_W - 8) {start_step[DVK_STEP_W-1]}}, start_step, 8'd0
  };

  // loop filter
  reg lf_valid_reg;
  reg signed [INT_W-1:0] lf_sum_reg;
  reg signed [INT_W-1:0] lf_prop_reg;
  reg signed [15:0] err_last_reg;
  reg signed [INT_W-1:0] lf_freq_reg;
  reg lf_int_valid_reg;
  reg signed [INT_W-1:0] lf_prop_d_reg;
  reg signed [INT_W-1:0] integ_reg;
  reg signed [DVK_STEP_W-1:0] step_reg;
  reg signed [DVK_STEP_W-1:0] step_use_reg;
  reg signed [DVK_MU_W+1:0] adv_short_reg;
  reg signed [DVK_MU_W+1:0] adv_full_reg;
  reg signed [DVK_MU_W+1:0] adv_long_reg;
  reg lf_slow_reg;
  reg gear_last_reg;
  reg [3:0] mean_rate_reg;

  // gains by the state of the error's own clock, a quarter from EQ_DD on
  wire slow_gear = seq_state >= DVK_ST_EQ_DD;
  wire signed [15:0] err_diff = err_reg - err_last_reg;
  wire signed [INT_W-1:0] err_wide = {{(INT_W - 16) {err_reg[15]}}, err_reg};
  wire diff_wrap = (err_diff > WRAP_GUARD) || (err_diff < -WRAP_GUARD);
  wire signed [15:0] diff_kept = diff_wrap ? 16'sd0 : err_diff;
  wire signed [INT_W-1:0] diff_wide = {{(INT_W - 16) {err_diff[15]}}, err_diff};
  wire signed [INT_W-1:0] kept_wide = {{(INT_W - 16) {diff_kept[15]}}, diff_kept};
  wire signed [INT_W-1:0] int_fast = (err_wide <<< 13) >>> (LOG2_LANES + KI_SHIFT);
  wire signed [INT_W-1:0] int_slow = (err_wide <<< 13) >>> (LOG2_LANES + KI_SHIFT + GEAR_SHIFT);
  wire signed [INT_W-1:0] prop_fast = (err_wide <<< 5) >>> (LOG2_LANES + KP_SHIFT);
  wire signed [INT_W-1:0] prop_slow = (err_wide <<< 5) >>> (LOG2_LANES + KP_SHIFT + GEAR_SHIFT);
  // The frequency gain does not fall with P, so a step error decays over the
  // same number of symbols at every P.
  wire signed [INT_W-1:0] freq_fast = (diff_wide <<< 13) >>> KF_SHIFT;
  wire signed [INT_W-1:0] freq_slow = (kept_wide <<< 13) >>> (KF_SHIFT + GEAR_SHIFT);

  // running mean of i since the clear, over at most the last 2^MEAN_SHIFT errors
  wire signed [INT_W-1:0] mean_now = mean_reg[MEAN_SHIFT+:INT_W];
  wire signed [INT_W-1:0] integ_base = (lf_slow_reg && !gear_last_reg) ? mean_now : integ_reg;
  wire signed [MEAN_W-1:0] mean_gap = ({{MEAN_SHIFT{integ_reg[INT_W-1]}}, integ_reg} <<< MEAN_SHIFT) - mean_reg;
  wire signed [MEAN_W-1:0] mean_start = {{MEAN_SHIFT{start_integ[INT_W-1]}}, start_integ} <<< MEAN_SHIFT;
  wire [15:0] err_size = err_reg[15] ? 16'd0 - err_reg : err_reg;
  reg [15:0] lf_size_reg;
  wire signed [SPREAD_W:0] spread_gap = $signed(
      {1'b0, lf_size_reg, {MEAN_SHIFT{1'b0}}}
  ) - $signed(
      {1'b0, spread_reg}
  );
  // The spread stays within its own width, so the move's top bit goes unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SPREAD_W:0] spread_move = spread_gap >>> mean_rate_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // The rate floor(log2(n+1)) is kept in a register beside n, so that the
  // mean's update does not wait on a compare of the count.
  wire [MEAN_COUNT_W:0] count_one = {1'b0, mean_count_reg} + 1'b1;
  wire [MEAN_COUNT_W:0] count_two = count_one + 1'b1;
  wire rate_up = (count_two & count_one) == {(MEAN_COUNT_W + 1) {1'b0}};

  wire signed [INT_W:0] integ_sum = {integ_base[INT_W-1], integ_base} + {lf_sum_reg[INT_W-1], lf_sum_reg} +
      {lf_freq_reg[INT_W-1], lf_freq_reg};
  wire signed [INT_W:0] integ_limit = {1'b0, INTEG_LIMIT};
  wire signed [INT_W-1:0] step_sum = (integ_reg >>> 8) + lf_prop_d_reg;
  wire signed [INT_W-1:0] step_limit = STEP_LIMIT_W;
  wire signed [NCO_W-1:0] step_nco = {{(NCO_W - DVK_STEP_W) {step_reg[DVK_STEP_W-1]}}, step_reg};
  // The step clamp keeps every advance within the low 18 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NCO_W-1:0] move_short = ((step_nco * LANES_SHORT) >>> 6) - ONE_SAMPLE;
  wire signed [NCO_W-1:0] move_full = (step_nco * LANES_FULL) >>> 6;
  wire signed [NCO_W-1:0] move_long = ((step_nco * LANES_LONG) >>> 6) + ONE_SAMPLE;
  /* verilator lint_on UNUSEDSIGNAL */

  // A gearbox overflow proves the step wrong. We restart the filter from the
  // attempt's start step and drop the errors in flight, but the NCO phase
  // and the words already formed from the old step carry on.
  always @(posedge clk) begin
    if (!rst_reg || !loop_run) begin
      lf_valid_reg <= 1'b0;
      lf_int_valid_reg <= 1'b0;
      err_last_reg <= 16'sd0;
      integ_reg <= start_integ;
      gear_last_reg <= 1'b0;
      mean_reg <= mean_start;
      mean_count_reg <= {MEAN_COUNT_W{1'b0}};
      mean_rate_reg <= 4'd0;
      spread_reg <= {SPREAD_W{1'b0}};
      step_reg <= start_step;
      step_use_reg <= start_step;
    end else begin
      if (gb_overflow) begin
        lf_valid_reg <= 1'b0;
        lf_int_valid_reg <= 1'b0;
        err_last_reg <= 16'sd0;
        integ_reg <= start_integ;
        gear_last_reg <= 1'b0;
        mean_reg <= mean_start;
        mean_count_reg <= {MEAN_COUNT_W{1'b0}};
        mean_rate_reg <= 4'd0;
        spread_reg <= {SPREAD_W{1'b0}};
        step_reg <= start_step;
      end else begin
        lf_valid_reg <= err_valid_reg;
        lf_int_valid_reg <= lf_valid_reg;
        if (err_valid_reg) begin
          err_last_reg <= err_reg;
        end
        if (lf_valid_reg) begin
          gear_last_reg <= lf_slow_reg;
          mean_reg <= mean_reg + (mean_gap >>> mean_rate_reg);
          spread_reg <= spread_reg + spread_move[SPREAD_W-1:0];
          if (mean_count_reg != MEAN_COUNT_MAX) begin
            mean_count_reg <= mean_count_reg + 1'b1;
            if (rate_up) mean_rate_reg <= mean_rate_reg + 1'b1;
          end
          if (integ_sum > integ_limit) begin
            integ_reg <= integ_limit[INT_W-1:0];
          end else if (integ_sum < -integ_limit) begin
            integ_reg <= -integ_limit[INT_W-1:0];
          end else begin
            integ_reg <= integ_sum[INT_W-1:0];
          end
        end
        if (lf_int_valid_reg) begin
          if (step_sum > step_limit) begin
            step_reg <= step_limit[DVK_STEP_W-1:0];
          end else if (step_sum < -step_limit) begin
            step_reg <= -step_limit[DVK_STEP_W-1:0];
          end else begin
            step_reg <= step_sum[DVK_STEP_W-1:0];
          end
        end
      end
      step_use_reg <= step_reg;
    end
    lf_sum_reg <= slow_gear ? int_slow : int_fast;
    lf_freq_reg <= slow_gear ? freq_slow : freq_fast;
    lf_slow_reg <= slow_gear;
    lf_prop_reg <= slow_gear ? prop_slow : prop_fast;
    lf_prop_d_reg <= lf_prop_reg;
    lf_size_reg <= err_size;
    adv_short_reg <= move_short[DVK_MU_W+1:0];
    adv_full_reg <= move_full[DVK_MU_W+1:0];
    adv_long_reg <= move_long[DVK_MU_W+1:0];
  end

  // NCO
  reg tim_valid_reg;
  reg [DVK_MU_W-1:0] tim_mu_reg;
  reg [DVK_STEP_W-1:0] tim_step_reg;
  wire signed [DVK_MU_W+1:0] mu_wide = {2'b00, mu_reg};
  wire signed [DVK_MU_W+1:0] cand_short = mu_wide + adv_short_reg;
  wire signed [DVK_MU_W+1:0] cand_full = mu_wide + adv_full_reg;
  // The long candidate is never negative, so its top bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DVK_MU_W+1:0] cand_long = mu_wide + adv_long_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_reg) begin
      tim_valid_reg <= 1'b0;
    end else begin
      tim_valid_reg <= in_valid_reg;
    end
    if (!rst_reg || !loop_run) begin
      mu_reg <= {DVK_MU_W{1'b0}};
    end else if (in_valid_reg) begin
      if (!cand_short[DVK_MU_W+1]) begin
        mu_reg <= cand_short[DVK_MU_W-1:0];
      end else if (!cand_full[DVK_MU_W+1]) begin
        mu_reg <= cand_full[DVK_MU_W-1:0];
      end else begin
        mu_reg <= cand_long[DVK_MU_W-1:0];
      end
    end
    tim_mu_reg   <= mu_reg;
    tim_step_reg <= step_use_reg;
  end

  // entry into TIMING
  reg [DVK_ST_W-1:0] state_last_reg;
  wire timing_entry = (seq_state == DVK_ST_TIMING) && (state_last_reg != DVK_ST_TIMING);

  always @(posedge clk) begin
    if (!rst_reg) begin
      state_last_reg <= DVK_ST_IDLE;
    end else begin
      state_last_reg <= seq_state;
    end
  end

  // lock detector
  reg lock_reg;
  reg loss_reg;
  reg [COUNT_W-1:0] lock_count_reg;
  wire above = tone_reg > cfg_tone_thr;

  // A fall-back into TIMING drops the lock so that the sequencer waits for a
  // fresh qualification. The loop and the NCO keep their state because they
  // are usually still close.
  always @(posedge clk) begin
    if (!rst_reg || !loop_run || timing_entry) begin
      lock_reg <= 1'b0;
      loss_reg <= 1'b0;
      lock_count_reg <= {COUNT_W{1'b0}};
    end else begin
      loss_reg <= 1'b0;
      if (tone_valid_reg) begin
        if (above != lock_reg) begin
          if (lock_count_reg == LOCK_LAST) begin
            lock_count_reg <= {COUNT_W{1'b0}};
            lock_reg <= above;
            loss_reg <= !above;
          end else begin
            lock_count_reg <= lock_count_reg + 1'b1;
          end
        end else begin
          lock_count_reg <= {COUNT_W{1'b0}};
        end
      end
    end
  end

  assign m_tim_valid = tim_valid_reg;
  assign m_tim_mu = tim_mu_reg;
  assign m_tim_step = tim_step_reg;
  assign m_tone_valid = tone_valid_reg;
  assign m_tone_metric = tone_reg;
  assign m_tone_bank = tone_bank_reg;
  assign tim_lock = lock_reg;
  assign tim_loss = loss_reg;

endmodule
