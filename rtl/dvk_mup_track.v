// Tap-energy moments and the band-centre determinant of one tap set. Every
// set on the tap bus enters an 11-stage pipeline, and its results come out
// together in the eleventh clock after it: the pair centroid against the
// recentering bands, the moments of the X row and of its cross filter for the
// re-seed, and whether the two rows are close to parallel.
module dvk_mup_track #(
    parameter integer NTAP  = 15,
    parameter integer TAP_W = 12
) (
    input  wire                      clk,
    input  wire                      clear,
    input  wire                      tap_valid,
    input  wire                      tap_epoch,
    input  wire [4*NTAP*2*TAP_W-1:0] taps,
    output wire                      res_valid,
    output wire                      res_epoch,
    output wire                      late,
    output wire                      early,
    output wire                      centred,
    output wire                      singular,
    output wire [              19:0] x_m0,
    output wire [              21:0] x_mag,
    output wire                      x_neg,
    output wire [              19:0] cross_m0,
    output wire [              21:0] cross_mag,
    output wire                      cross_neg
);

  localparam integer STAGES = 11;
  localparam integer CENTRE = 7;
  localparam integer HALF_N = (NTAP + 1) / 2;
  localparam integer COARSE_W = TAP_W - 4;
  localparam integer SQ_W = 2 * COARSE_W - 1;
  localparam integer E_W = SQ_W + 1;
  localparam integer ROW_W = E_W + 1;
  localparam integer DIFF_W = ROW_W + 1;
  localparam integer WT_W = DIFF_W + 3;
  localparam integer M0_W = 20;
  localparam integer M1_W = 24;
  localparam integer PAIR_M0_W = M0_W + 1;
  localparam integer PAIR_M1_W = M1_W + 1;
  localparam integer CMP_W = PAIR_M1_W + 2;
  localparam integer H_W = TAP_W + 4;
  localparam integer HC_W = H_W - 4;
  localparam integer PROD_W = 2 * HC_W;
  localparam integer D_W = PROD_W + 2;
  localparam integer N_W = PROD_W + 1;
  localparam integer DS_W = 16;
  localparam integer DSQ_W = 2 * DS_W;

  // valid and epoch
  reg [STAGES-1:0] valid_reg;
  reg [STAGES-1:0] epoch_reg;

  always @(posedge clk) begin
    if (clear) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], tap_valid};
    end
  end

  always @(posedge clk) begin
    epoch_reg <= {epoch_reg[STAGES-2:0], tap_epoch};
  end

  // tap energies
  reg [SQ_W-1:0] sq_i_reg[0:4*NTAP-1];
  reg [SQ_W-1:0] sq_q_reg[0:4*NTAP-1];
  reg [E_W-1:0] energy_reg[0:4*NTAP-1];
  reg [ROW_W-1:0] row_reg[0:3*NTAP-1];

  genvar t;
  generate
    for (t = 0; t < 4 * NTAP; t = t + 1) begin : g_energy
      // the low four bits of each part do not reach the centroid, and the
      // sign bit of a square is always zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [TAP_W-1:0] tap_i = taps[(2*t)*TAP_W+:TAP_W];
      wire signed [TAP_W-1:0] tap_q = taps[(2*t+1)*TAP_W+:TAP_W];
      wire signed [COARSE_W-1:0] coarse_i = tap_i[TAP_W-1:4];
      wire signed [COARSE_W-1:0] coarse_q = tap_q[TAP_W-1:4];
      wire signed [2*COARSE_W-1:0] prod_i = coarse_i * coarse_i;
      wire signed [2*COARSE_W-1:0] prod_q = coarse_q * coarse_q;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        sq_i_reg[t]   <= prod_i[SQ_W-1:0];
        sq_q_reg[t]   <= prod_q[SQ_W-1:0];
        energy_reg[t] <= {1'b0, sq_i_reg[t]} + {1'b0, sq_q_reg[t]};
      end
    end

    for (t = 0; t < 2 * NTAP; t = t + 1) begin : g_row
      localparam integer ROW = t / NTAP;
      localparam integer K = t % NTAP;
      always @(posedge clk) begin
        row_reg[t] <= {1'b0, energy_reg[2*ROW*NTAP+K]} + {1'b0, energy_reg[(2*ROW+1)*NTAP+K]};
      end
    end

    // filter 1 alone as a third row
    for (t = 0; t < NTAP; t = t + 1) begin : g_cross
      always @(posedge clk) begin
        row_reg[2*NTAP+t] <= {1'b0, energy_reg[NTAP+t]};
      end
    end
  endgenerate

  // moments per row, the third from filter 1 alone
  reg signed [M1_W-1:0] m1_reg[0:2];
  reg [M0_W-1:0] m0_reg[0:2];
  reg [M0_W-1:0] m0_late_reg[0:2];

  genvar p;
  genvar j;
  generate
    for (p = 0; p < 3; p = p + 1) begin : g_moment
      reg signed [DIFF_W-1:0] diff_reg[1:CENTRE];
      reg signed [WT_W-1:0] weight_reg[1:CENTRE];
      wire signed [M1_W-1:0] weight_ext[1:CENTRE];
      reg signed [M1_W-1:0] m1_a_reg[0:3];
      reg signed [M1_W-1:0] m1_b_reg[0:1];
      reg [M0_W-1:0] m0_a_reg[0:HALF_N-1];
      reg [M0_W-1:0] m0_b_reg[0:3];
      reg [M0_W-1:0] m0_c_reg[0:1];

      for (j = 1; j <= CENTRE; j = j + 1) begin : g_arm
        wire signed [DIFF_W-1:0] later = {1'b0, row_reg[p*NTAP+CENTRE+j]};
        wire signed [DIFF_W-1:0] earlier = {1'b0, row_reg[p*NTAP+CENTRE-j]};
        wire signed [WT_W-1:0] diff_ext = {{(WT_W - DIFF_W) {diff_reg[j][DIFF_W-1]}}, diff_reg[j]};
        localparam signed [WT_W-1:0] ARM = j;

        always @(posedge clk) begin
          diff_reg[j]   <= later - earlier;
          weight_reg[j] <= diff_ext * ARM;
        end

        assign weight_ext[j] = {{(M1_W - WT_W) {weight_reg[j][WT_W-1]}}, weight_reg[j]};
      end

      for (j = 0; j < HALF_N; j = j + 1) begin : g_m0_a
        if (2 * j + 1 < NTAP) begin : g_pair
          always @(posedge clk) begin
            m0_a_reg[j] <= {{(M0_W - ROW_W) {1'b0}}, row_reg[p*NTAP+2*j]} +
                {{(M0_W - ROW_W) {1'b0}}, row_reg[p*NTAP+2*j+1]};
          end
        end else begin : g_single
          always @(posedge clk) begin
            m0_a_reg[j] <= {{(M0_W - ROW_W) {1'b0}}, row_reg[p*NTAP+2*j]};
          end
        end
      end

      always @(posedge clk) begin
        m0_b_reg[0] <= m0_a_reg[0] + m0_a_reg[1];
        m0_b_reg[1] <= m0_a_reg[2] + m0_a_reg[3];
        m0_b_reg[2] <= m0_a_reg[4] + m0_a_reg[5];
        m0_b_reg[3] <= m0_a_reg[6] + m0_a_reg[7];
        m0_c_reg[0] <= m0_b_reg[0] + m0_b_reg[1];
        m0_c_reg[1] <= m0_b_reg[2] + m0_b_reg[3];
        m0_reg[p] <= m0_c_reg[0] + m0_c_reg[1];
        m0_late_reg[p] <= m0_reg[p];
      end

      always @(posedge clk) begin
        m1_a_reg[0] <= weight_ext[1] + weight_ext[2];
        m1_a_reg[1] <= weight_ext[3] + weight_ext[4];
        m1_a_reg[2] <= weight_ext[5] + weight_ext[6];
        m1_a_reg[3] <= weight_ext[7];
        m1_b_reg[0] <= m1_a_reg[0] + m1_a_reg[1];
        m1_b_reg[1] <= m1_a_reg[2] + m1_a_reg[3];
        m1_reg[p]   <= m1_b_reg[0] + m1_b_reg[1];
      end
    end
  endgenerate

  // pair centroid against the bands
  reg [PAIR_M0_W-1:0] pair_m0_reg;
  reg signed [PAIR_M1_W-1:0] pair_m1_reg;
  reg [M0_W-1:0] x_m0_reg[0:2];
  reg [21:0] x_mag_reg[0:2];
  reg [2:0] x_neg_reg;
  reg [M0_W-1:0] cross_m0_reg[0:2];
  reg [21:0] cross_mag_reg[0:2];
  reg [2:0] cross_neg_reg;
  reg late_reg;
  reg early_reg;
  reg centred_reg;
  reg [2:0] band_reg;

  wire signed [M1_W-1:0] x_m1 = m1_reg[0];
  wire signed [M1_W-1:0] x_m1_neg = -x_m1;
  wire signed [M1_W-1:0] cross_m1 = m1_reg[2];
  wire signed [M1_W-1:0] cross_m1_neg = -cross_m1;
  wire signed [CMP_W-1:0] m1_ext = {{(CMP_W - PAIR_M1_W) {pair_m1_reg[PAIR_M1_W-1]}}, pair_m1_reg};
  wire signed [CMP_W-1:0] m0_ext = {{(CMP_W - PAIR_M0_W) {1'b0}}, pair_m0_reg};
  wire signed [CMP_W-1:0] late_diff = m1_ext - (m0_ext <<< 1);
  wire signed [CMP_W-1:0] early_sum = m1_ext + (m0_ext <<< 1);
  wire signed [CMP_W-1:0] upper_diff = m1_ext - m0_ext;
  wire signed [CMP_W-1:0] lower_sum = m1_ext + m0_ext;

  // the moments never exceed 22 bits of magnitude, so the top bits of a
  // negated moment are sign bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [M1_W-1:0] x_abs = x_m1[M1_W-1] ? x_m1_neg : x_m1;
  wire [M1_W-1:0] cross_abs = cross_m1[M1_W-1] ? cross_m1_neg : cross_m1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    pair_m0_reg <= {1'b0, m0_late_reg[0]} + {1'b0, m0_late_reg[1]};
    pair_m1_reg <= {m1_reg[0][M1_W-1], m1_reg[0]} + {m1_reg[1][M1_W-1], m1_reg[1]};
    x_m0_reg[0] <= m0_late_reg[0];
    x_mag_reg[0] <= x_abs[21:0];
    x_neg_reg[0] <= x_m1[M1_W-1];
    late_reg <= (late_diff > 0);
    early_reg <= (early_sum < 0);
    centred_reg <= (upper_diff <= 0) && (lower_sum >= 0);
    band_reg <= {late_reg, early_reg, centred_reg};
    x_m0_reg[1] <= x_m0_reg[0];
    x_mag_reg[1] <= x_mag_reg[0];
    x_neg_reg[1] <= x_neg_reg[0];
    x_m0_reg[2] <= x_m0_reg[1];
    x_mag_reg[2] <= x_mag_reg[1];
    x_neg_reg[2] <= x_neg_reg[1];
    cross_m0_reg[0] <= m0_late_reg[2];
    cross_mag_reg[0] <= cross_abs[21:0];
    cross_neg_reg[0] <= cross_m1[M1_W-1];
    cross_m0_reg[1] <= cross_m0_reg[0];
    cross_mag_reg[1] <= cross_mag_reg[0];
    cross_neg_reg[1] <= cross_neg_reg[0];
    cross_m0_reg[2] <= cross_m0_reg[1];
    cross_mag_reg[2] <= cross_mag_reg[1];
    cross_neg_reg[2] <= cross_neg_reg[1];
  end

  // band-centre response per filter
  reg signed [H_W-1:0] h_reg[0:7];

  genvar f;
  genvar c;
  generate
    for (f = 0; f < 4; f = f + 1) begin : g_filter
      for (c = 0; c < 2; c = c + 1) begin : g_part
        reg signed [H_W-1:0] sum_a_reg[0:HALF_N-1];
        reg signed [H_W-1:0] sum_b_reg[0:3];
        reg signed [H_W-1:0] sum_c_reg[0:1];

        for (j = 0; j < HALF_N; j = j + 1) begin : g_sum_a
          wire signed [TAP_W-1:0] first = taps[((f*NTAP+2*j)*2+c)*TAP_W+:TAP_W];
          if (2 * j + 1 < NTAP) begin : g_pair
            wire signed [TAP_W-1:0] second = taps[((f*NTAP+2*j+1)*2+c)*TAP_W+:TAP_W];
            always @(posedge clk) begin
              sum_a_reg[j] <= {{(H_W - TAP_W) {first[TAP_W-1]}}, first} +
                  {{(H_W - TAP_W) {second[TAP_W-1]}}, second};
            end
          end else begin : g_single
            always @(posedge clk) begin
              sum_a_reg[j] <= {{(H_W - TAP_W) {first[TAP_W-1]}}, first};
            end
          end
        end

        always @(posedge clk) begin
          sum_b_reg[0] <= sum_a_reg[0] + sum_a_reg[1];
          sum_b_reg[1] <= sum_a_reg[2] + sum_a_reg[3];
          sum_b_reg[2] <= sum_a_reg[4] + sum_a_reg[5];
          sum_b_reg[3] <= sum_a_reg[6] + sum_a_reg[7];
          sum_c_reg[0] <= sum_b_reg[0] + sum_b_reg[1];
          sum_c_reg[1] <= sum_b_reg[2] + sum_b_reg[3];
          h_reg[2*f+c] <= sum_c_reg[0] + sum_c_reg[1];
        end
      end
    end
  endgenerate

  // determinant and row norms
  // the low four bits of each band-centre sum are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [H_W-1:0] h_full[0:7];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [HC_W-1:0] hc[0:7];

  generate
    for (f = 0; f < 8; f = f + 1) begin : g_coarse
      assign h_full[f] = h_reg[f];
      assign hc[f] = h_full[f][H_W-1:4];
    end
  endgenerate

  reg signed [PROD_W-1:0] prod_reg[0:7];
  reg [PROD_W-1:0] square_reg[0:7];
  reg signed [D_W-1:0] det_a_reg[0:3];
  reg [N_W-1:0] norm_a_reg[0:3];
  reg signed [D_W-1:0] det_i_reg;
  reg signed [D_W-1:0] det_q_reg;
  reg [N_W-1:0] norm_x_reg;
  reg [N_W-1:0] norm_y_reg;
  reg [DS_W-1:0] det_i_sat_reg;
  reg [DS_W-1:0] det_q_sat_reg;
  reg [DS_W-1:0] norm_x_sat_reg;
  reg [DS_W-1:0] norm_y_sat_reg;
  reg [DSQ_W-1:0] det_sq_i_reg;
  reg [DSQ_W-1:0] det_sq_q_reg;
  reg [DSQ_W-1:0] norm_prod_reg;
  reg [DSQ_W-1:0] det_energy_reg;
  reg [DSQ_W-1:0] norm_scaled_reg;
  reg singular_reg;

  integer idx;
  always @(posedge clk) begin
    // h0 = hc[0..1], h1 = hc[2..3], h2 = hc[4..5], h3 = hc[6..7], {I, Q}
    prod_reg[0] <= hc[0] * hc[6];
    prod_reg[1] <= hc[1] * hc[7];
    prod_reg[2] <= hc[2] * hc[4];
    prod_reg[3] <= hc[3] * hc[5];
    prod_reg[4] <= hc[0] * hc[7];
    prod_reg[5] <= hc[1] * hc[6];
    prod_reg[6] <= hc[2] * hc[5];
    prod_reg[7] <= hc[3] * hc[4];
    for (idx = 0; idx < 8; idx = idx + 1) begin
      square_reg[idx] <= hc[idx] * hc[idx];
    end
  end

  wire signed [D_W-1:0] prod_ext[0:7];
  generate
    for (f = 0; f < 8; f = f + 1) begin : g_prod_ext
      assign prod_ext[f] = {{(D_W - PROD_W) {prod_reg[f][PROD_W-1]}}, prod_reg[f]};
    end
  endgenerate

  always @(posedge clk) begin
    det_a_reg[0] <= prod_ext[0] - prod_ext[1];
    det_a_reg[1] <= prod_ext[2] - prod_ext[3];
    det_a_reg[2] <= prod_ext[4] + prod_ext[5];
    det_a_reg[3] <= prod_ext[6] + prod_ext[7];
    norm_a_reg[0] <= {1'b0, square_reg[0]} + {1'b0, square_reg[1]};
    norm_a_reg[1] <= {1'b0, square_reg[2]} + {1'b0, square_reg[3]};
    norm_a_reg[2] <= {1'b0, square_reg[4]} + {1'b0, square_reg[5]};
    norm_a_reg[3] <= {1'b0, square_reg[6]} + {1'b0, square_reg[7]};
    det_i_reg <= det_a_reg[0] - det_a_reg[1];
    det_q_reg <= det_a_reg[2] - det_a_reg[3];
    norm_x_reg <= norm_a_reg[0] + norm_a_reg[1];
    norm_y_reg <= norm_a_reg[2] + norm_a_reg[3];
  end

  // saturated to 16 bits for the squares
  // the low two bits of the determinant and norms are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ D_W-1:0] det_i_shift = det_i_reg >>> 2;
  wire [ D_W-1:0] det_q_shift = det_q_reg >>> 2;
  wire [ N_W-1:0] norm_x_shift = norm_x_reg >> 2;
  wire [ N_W-1:0] norm_y_shift = norm_y_reg >> 2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DS_W-1:0] det_i_sat;
  wire [DS_W-1:0] det_q_sat;

  dvk_sat #(
      .IN_W (D_W),
      .OUT_W(DS_W)
  ) u_sat_i (
      .din (det_i_shift),
      .dout(det_i_sat)
  );

  dvk_sat #(
      .IN_W (D_W),
      .OUT_W(DS_W)
  ) u_sat_q (
      .din (det_q_shift),
      .dout(det_q_sat)
  );

  wire norm_x_over = |norm_x_shift[N_W-1:DS_W];
  wire norm_y_over = |norm_y_shift[N_W-1:DS_W];
  wire signed [DS_W-1:0] det_i_s = det_i_sat_reg;
  wire signed [DS_W-1:0] det_q_s = det_q_sat_reg;
  wire signed [DSQ_W-1:0] det_sq_i = det_i_s * det_i_s;
  wire signed [DSQ_W-1:0] det_sq_q = det_q_s * det_q_s;

  always @(posedge clk) begin
    det_i_sat_reg <= det_i_sat;
    det_q_sat_reg <= det_q_sat;
    norm_x_sat_reg <= norm_x_over ? {DS_W{1'b1}} : norm_x_shift[DS_W-1:0];
    norm_y_sat_reg <= norm_y_over ? {DS_W{1'b1}} : norm_y_shift[DS_W-1:0];
    det_sq_i_reg <= det_sq_i;
    det_sq_q_reg <= det_sq_q;
    norm_prod_reg <= norm_x_sat_reg * norm_y_sat_reg;
    det_energy_reg <= det_sq_i_reg + det_sq_q_reg;
    norm_scaled_reg <= norm_prod_reg >> 4;
    singular_reg <= (det_energy_reg < norm_scaled_reg);
  end

  assign res_valid = valid_reg[STAGES-1];
  assign res_epoch = epoch_reg[STAGES-1];
  assign late = band_reg[2];
  assign early = band_reg[1];
  assign centred = band_reg[0];
  assign singular = singular_reg;
  assign x_m0 = x_m0_reg[2];
  assign x_mag = x_mag_reg[2];
  assign x_neg = x_neg_reg[2];
  assign cross_m0 = cross_m0_reg[2];
  assign cross_mag = cross_mag_reg[2];
  assign cross_neg = cross_neg_reg[2];

endmodule
