// Max-log LLRs of one dimension (I or Q) of one symbol.
// The region of |y| picks a slope and an offset per bit, and the result is
// scaled, rounded and saturated to 5 bits, never 0. A bit other than the sign
// whose far side a compressed point of a higher level could reach from |y| is
// held to LLR_CAP in magnitude. Six register stages.
module dvk_dmp_dim #(
    parameter integer QAM64_EN = 1,
    parameter integer SYM_W    = 10,
    parameter integer SCALE_W  = 16,
    parameter integer REACH_W  = 9,
    parameter integer LLR_W    = 5,
    parameter integer LLR_CAP  = 7,
    parameter integer GRID_16  = 57,
    parameter integer GRID_64  = 28
) (
    input  wire               clk,
    input  wire               mod_16,
    input  wire               mod_64,
    input  wire [  SYM_W-1:0] coord,
    input  wire               known,
    input  wire [SCALE_W-1:0] scale,
    input  wire [REACH_W-1:0] reach,
    input  wire [REACH_W-1:0] open_reach,
    output wire [3*LLR_W-1:0] llr
);

  localparam integer MAG_W = SYM_W + 1;
  localparam integer PROD_W = MAG_W + 3;
  localparam integer T_W = PROD_W + 1;
  localparam integer MUL_W = T_W + SCALE_W + 1;
  localparam integer FRAC_W = 14;
  localparam integer NBITS = 3;
  localparam [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam [LLR_W-1:0] LLR_FLOOR = {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1};
  localparam [LLR_W-1:0] LLR_PLUS_ONE = {{(LLR_W - 1) {1'b0}}, 1'b1};
  localparam [LLR_W-1:0] LLR_MINUS_ONE = {LLR_W{1'b1}};
  localparam [LLR_W-1:0] LLR_CAP_POS = LLR_CAP[LLR_W-1:0];
  localparam [LLR_W-1:0] LLR_CAP_NEG = -LLR_CAP_POS;
  localparam integer TOP_W = MUL_W - FRAC_W + 1;
  // rounded product above LLR_CAP, or below -LLR_CAP, read from the top bits
  localparam integer OVER_POS_INT = 2 * LLR_CAP + 1;
  localparam integer OVER_NEG_INT = -2 * LLR_CAP - 2;
  localparam signed [TOP_W-1:0] OVER_POS = OVER_POS_INT[TOP_W-1:0];
  localparam signed [TOP_W-1:0] OVER_NEG = OVER_NEG_INT[TOP_W-1:0];

  localparam integer D16 = GRID_16;
  localparam integer D64 = GRID_64;
  localparam integer EDGE16_1_INT = 2 * D16;
  localparam integer EDGE64_1_INT = 2 * D64;
  localparam integer EDGE64_2_INT = 4 * D64;
  localparam integer EDGE64_3_INT = 6 * D64;
  localparam integer OFS16_A_INT = 4 * D16;
  localparam integer OFS16_B_INT = -4 * D16;
  localparam integer OFS64_A_INT = 4 * D64;
  localparam integer OFS64_B_INT = -8 * D64;
  localparam integer OFS64_C_INT = 12 * D64;
  localparam integer OFS64_D_INT = -12 * D64;
  localparam integer OFS64_E_INT = 24 * D64;
  localparam integer OFS64_F_INT = -20 * D64;
  localparam integer LEVEL16_3_INT = 3 * D16;
  localparam integer LEVEL64_3_INT = 3 * D64;
  localparam integer LEVEL64_5_INT = 5 * D64;
  localparam integer LEVEL64_7_INT = 7 * D64;

  // region thresholds
  localparam [MAG_W-1:0] EDGE16_1 = EDGE16_1_INT[MAG_W-1:0];
  localparam [MAG_W-1:0] EDGE64_1 = EDGE64_1_INT[MAG_W-1:0];
  localparam [MAG_W-1:0] EDGE64_2 = EDGE64_2_INT[MAG_W-1:0];
  localparam [MAG_W-1:0] EDGE64_3 = EDGE64_3_INT[MAG_W-1:0];

  // levels just beyond the boundaries
  localparam [REACH_W-1:0] LEVEL16_3 = LEVEL16_3_INT[REACH_W-1:0];
  localparam [REACH_W-1:0] LEVEL64_3 = LEVEL64_3_INT[REACH_W-1:0];
  localparam [REACH_W-1:0] LEVEL64_5 = LEVEL64_5_INT[REACH_W-1:0];
  localparam [REACH_W-1:0] LEVEL64_7 = LEVEL64_7_INT[REACH_W-1:0];

  // line offsets
  localparam [T_W-1:0] OFS16_A = OFS16_A_INT[T_W-1:0];
  localparam [T_W-1:0] OFS16_B = OFS16_B_INT[T_W-1:0];
  localparam [T_W-1:0] OFS64_A = OFS64_A_INT[T_W-1:0];
  localparam [T_W-1:0] OFS64_B = OFS64_B_INT[T_W-1:0];
  localparam [T_W-1:0] OFS64_C = OFS64_C_INT[T_W-1:0];
  localparam [T_W-1:0] OFS64_D = OFS64_D_INT[T_W-1:0];
  localparam [T_W-1:0] OFS64_E = OFS64_E_INT[T_W-1:0];
  localparam [T_W-1:0] OFS64_F = OFS64_F_INT[T_W-1:0];

  // slope codes: magnitude times 2, 4, 6 or 8
  localparam [1:0] SLOPE_2 = 2'd0;
  localparam [1:0] SLOPE_4 = 2'd1;
  localparam [1:0] SLOPE_6 = 2'd2;
  localparam [1:0] SLOPE_8 = 2'd3;

  wire use_64 = mod_64 & (QAM64_EN != 0);

  // stage 1: magnitude
  reg [MAG_W-1:0] mag_reg;
  reg neg_reg;
  reg known1_reg;

  always @(posedge clk) begin
    mag_reg <= coord[SYM_W-1] ? (~{coord[SYM_W-1], coord} + {{(MAG_W - 1) {1'b0}}, 1'b1}) : {1'b0, coord};
    neg_reg <= coord[SYM_W-1];
    known1_reg <= known;
  end

  // stage 2: region
  reg [MAG_W-1:0] mag2_reg;
  reg neg2_reg;
  reg [1:0] region_reg;
  reg [1:0] region_next;

  always @(*) begin
    region_next = 2'd0;
    if (use_64) begin
      if (mag_reg >= EDGE64_3) begin
        region_next = 2'd3;
      end else if (mag_reg >= EDGE64_2) begin
        region_next = 2'd2;
      end else if (mag_reg >= EDGE64_1) begin
        region_next = 2'd1;
      end
    end else if (mod_16) begin
      if (mag_reg >= EDGE16_1) begin
        region_next = 2'd1;
      end
    end
  end

  // Distances from |y| up to the levels beyond the boundaries, kept modulo
  // 2^REACH_W. They are read only when |y| is below the boundary, where they
  // are exact.
  reg [REACH_W-1:0] low_dist_reg;
  reg [REACH_W-1:0] mid_dist_reg;
  reg [REACH_W-1:0] high_dist_reg;
  reg known2_reg;

  always @(posedge clk) begin
    mag2_reg <= mag_reg;
    neg2_reg <= neg_reg;
    region_reg <= region_next;
    low_dist_reg <= (use_64 ? LEVEL64_3 : LEVEL16_3) - mag_reg[REACH_W-1:0];
    mid_dist_reg <= LEVEL64_5 - mag_reg[REACH_W-1:0];
    high_dist_reg <= LEVEL64_7 - mag_reg[REACH_W-1:0];
    known2_reg <= known1_reg;
  end

  // the nearest level beyond a boundary above |y|, for bits 1 and 2
  reg [  NBITS-1:0] cap_ok_next;
  reg [REACH_W-1:0] cap_dist_next[0:NBITS-1];

  always @(*) begin : cap_select
    integer b;
    cap_ok_next = {NBITS{1'b0}};
    for (b = 0; b < NBITS; b = b + 1) begin
      cap_dist_next[b] = {REACH_W{1'b0}};
    end
    if (use_64) begin
      cap_ok_next[1]   = ~region_reg[1];
      cap_dist_next[1] = mid_dist_reg;
      cap_ok_next[2]   = (region_reg != 2'd3);
      cap_dist_next[2] = (region_reg == 2'd0) ? low_dist_reg : high_dist_reg;
    end else if (mod_16) begin
      cap_ok_next[1]   = ~region_reg[0];
      cap_dist_next[1] = low_dist_reg;
    end
  end

  // slope and offset per bit, offset in units of D
  reg [1:0] slope_code[0:NBITS-1];
  reg slope_neg[0:NBITS-1];
  reg signed [T_W-1:0] offset_next[0:NBITS-1];

  always @(*) begin : select_line
    integer b;
    for (b = 0; b < NBITS; b = b + 1) begin
      slope_code[b]  = SLOPE_2;
      slope_neg[b]   = 1'b0;
      offset_next[b] = {T_W{1'b0}};
    end
    slope_neg[0] = 1'b1;
    if (use_64) begin
      slope_neg[2]   = region_reg[1] ? 1'b0 : 1'b1;
      offset_next[2] = region_reg[1] ? OFS64_D : OFS64_A;
      case (region_reg)
        2'd0: begin
          slope_code[1]  = SLOPE_4;
          offset_next[1] = OFS64_D;
        end
        2'd1: begin
          slope_code[0]  = SLOPE_4;
          offset_next[0] = OFS64_A;
          offset_next[1] = OFS64_B;
        end
        2'd2: begin
          slope_code[0]  = SLOPE_6;
          offset_next[0] = OFS64_C;
          offset_next[1] = OFS64_B;
        end
        default: begin
          slope_code[0]  = SLOPE_8;
          offset_next[0] = OFS64_E;
          slope_code[1]  = SLOPE_4;
          offset_next[1] = OFS64_F;
        end
      endcase
    end else if (mod_16) begin
      offset_next[1] = OFS16_B;
      if (region_reg[0]) begin
        slope_code[0]  = SLOPE_4;
        offset_next[0] = OFS16_A;
      end
    end
  end

  // stage 3: slope times magnitude
  reg [PROD_W-1:0] prod_reg[0:NBITS-1];
  reg signed [T_W-1:0] offset_reg[0:NBITS-1];
  reg slope_neg_reg[0:NBITS-1];
  reg neg3_reg;
  reg [NBITS-1:0] cap_ok3_reg;
  reg [REACH_W-1:0] cap_dist3_reg[0:NBITS-1];
  reg known3_reg;

  always @(posedge clk) begin : product
    integer b;
    for (b = 0; b < NBITS; b = b + 1) begin
      case (slope_code[b])
        SLOPE_2: prod_reg[b] <= {2'b00, mag2_reg, 1'b0};
        SLOPE_4: prod_reg[b] <= {1'b0, mag2_reg, 2'b00};
        SLOPE_6: prod_reg[b] <= {1'b0, mag2_reg, 2'b00} + {2'b00, mag2_reg, 1'b0};
        default: prod_reg[b] <= {mag2_reg, 3'b000};
      endcase
      offset_reg[b] <= offset_next[b];
      slope_neg_reg[b] <= slope_neg[b];
      cap_dist3_reg[b] <= cap_dist_next[b];
    end
    neg3_reg <= neg2_reg;
    cap_ok3_reg <= cap_ok_next;
    known3_reg <= known2_reg;
  end

  // stage 4: line value, bit 0 mirrored for negative coordinates
  reg signed [T_W-1:0] line_reg[0:NBITS-1];
  reg [NBITS-1:0] cap_ok4_reg;
  reg [REACH_W-1:0] cap_dist4_reg[0:NBITS-1];
  reg known4_reg;

  always @(posedge clk) begin : line
    integer b;
    reg signed [T_W-1:0] prod_ext;
    for (b = 0; b < NBITS; b = b + 1) begin
      prod_ext = {1'b0, prod_reg[b]};
      if (b == 0 && neg3_reg) begin
        line_reg[b] <= prod_ext - offset_reg[b];
      end else if (slope_neg_reg[b]) begin
        line_reg[b] <= offset_reg[b] - prod_ext;
      end else begin
        line_reg[b] <= offset_reg[b] + prod_ext;
      end
      cap_dist4_reg[b] <= cap_dist3_reg[b];
    end
    cap_ok4_reg <= cap_ok3_reg;
    known4_reg  <= known3_reg;
  end

  // stage 5: scale, and the reach read alongside. A known symbol is a corner,
  // so any level beyond a boundary above it is in reach.
  reg signed [MUL_W-1:0] scaled_reg[0:NBITS-1];
  reg [NBITS-1:0] cap_reg;
  wire signed [SCALE_W:0] scale_ext = {1'b0, scale};

  always @(posedge clk) begin : multiply
    integer b;
    for (b = 0; b < NBITS; b = b + 1) begin
      scaled_reg[b] <= line_reg[b] * scale_ext;
      cap_reg[b] <= cap_ok4_reg[b] & (known4_reg | (cap_dist4_reg[b] <= reach) | (cap_dist4_reg[b] <= open_reach));
    end
  end

  // stage 6: round and saturate
  genvar g;
  generate
    for (g = 0; g < NBITS; g = g + 1) begin : g_round
      wire [LLR_W-1:0] rounded;
      reg  [LLR_W-1:0] llr_reg;

      dvk_rnd_sat #(
          .IN_W (MUL_W),
          .SHIFT(FRAC_W),
          .OUT_W(LLR_W)
      ) u_rnd_sat (
          .din (scaled_reg[g]),
          .dout(rounded)
      );

      // A product within half an LSB of zero would round to 0, which marks an
      // erasure, so it gives +1 or -1 by its sign instead. The test reads the
      // product's top bits beside the rounding add.
      wire [MUL_W-FRAC_W:0] top = scaled_reg[g][MUL_W-1:FRAC_W-1];
      wire near_zero = (&top) | ~(|top);
      wire over_pos = cap_reg[g] & ($signed(top) >= OVER_POS);
      wire over_neg = cap_reg[g] & ($signed(top) <= OVER_NEG);

      // the 5-bit range is kept symmetric, so -16 becomes -15
      always @(posedge clk) begin
        if (near_zero) begin
          llr_reg <= top[MUL_W-FRAC_W] ? LLR_MINUS_ONE : LLR_PLUS_ONE;
        end else if (over_pos) begin
          llr_reg <= LLR_CAP_POS;
        end else if (over_neg) begin
          llr_reg <= LLR_CAP_NEG;
        end else if (rounded == LLR_MIN) begin
          llr_reg <= LLR_FLOOR;
        end else begin
          llr_reg <= rounded;
        end
      end

      assign llr[g*LLR_W+:LLR_W] = llr_reg;
    end
  endgenerate

endmodule
