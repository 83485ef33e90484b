// Training-word correlator for one CPR output.
// Every lane of every beat ends a 64-symbol window of hard quadrants. For each
// of the four word hypotheses we count how many of the 63 differential steps
// match with no extra turn and with an extra turn of +-pi/2 per symbol, and
// take the rotation bit by bit from the majority of the 64 absolute errors.
// The first lane with a hit (and, separately, the first ramp) is reported six
// clocks later.
module dvk_frm_corr #(
    parameter integer SPC = 8,
    parameter integer LANE_W = 3,
    parameter integer SYM_W = 10
) (
    input  wire                   clk,
    input  wire                   clear,
    input  wire                   s_valid,
    input  wire [SPC*2*SYM_W-1:0] s_data,
    input  wire [          127:0] train_x,
    input  wire [          127:0] train_y,
    output reg                    m_hit,
    output reg  [     LANE_W-1:0] m_hit_lane,
    output reg  [            1:0] m_hit_hyp,
    output reg  [            1:0] m_hit_rot,
    output reg                    m_ramp,
    output reg                    m_ramp_minus
);

  localparam integer WIN = 63 + SPC;
  localparam integer NHYP = 4;
  localparam integer HIST_BEATS = (63 + SPC - 1) / SPC;
  localparam integer HIST_W = 12;
  localparam [HIST_W-1:0] HIST_OK = HIST_BEATS[HIST_W-1:0];
  localparam [6:0] DIFF_THRESHOLD = 7'd48;
  localparam [6:0] ROT_THRESHOLD = 7'd33;
  localparam integer DELAY = 5;
  localparam [63:0] STEP_MASK = {{63{1'b1}}, 1'b0};

  // training quadrants as bit planes, conjugation mirrors quadrant q to 3 - q
  wire [63:0] word_lo[0:NHYP-1];
  wire [63:0] word_hi[0:NHYP-1];

  genvar n;
  generate
    for (n = 0; n < 64; n = n + 1) begin : g_word
      assign word_lo[0][n] = train_x[2*n] ^ train_x[2*n+1];
      assign word_hi[0][n] = ~train_x[2*n+1];
      assign word_lo[2][n] = train_y[2*n] ^ train_y[2*n+1];
      assign word_hi[2][n] = ~train_y[2*n+1];
    end
  endgenerate

  assign word_lo[1] = ~word_lo[0];
  assign word_hi[1] = ~word_hi[0];
  assign word_lo[3] = ~word_lo[2];
  assign word_hi[3] = ~word_hi[2];

  // quadrant window as bit planes, oldest symbol in bit 0
  reg [WIN-1:0] win_lo_reg;
  reg [WIN-1:0] win_hi_reg;
  reg [HIST_W-1:0] hist_reg;
  reg [DELAY-1:0] valid_pipe_reg;
  reg [DELAY-1:0] hist_pipe_reg;
  reg [SPC-1:0] new_lo;
  reg [SPC-1:0] new_hi;

  always @(*) begin : quadrants
    integer i;
    for (i = 0; i < SPC; i = i + 1) begin
      new_lo[i] = s_data[i*2*SYM_W+SYM_W-1] ^ s_data[i*2*SYM_W+2*SYM_W-1];
      new_hi[i] = s_data[i*2*SYM_W+2*SYM_W-1];
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      win_lo_reg <= {new_lo, win_lo_reg[WIN-1:SPC]};
      win_hi_reg <= {new_hi, win_hi_reg[WIN-1:SPC]};
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      hist_reg <= {HIST_W{1'b0}};
      valid_pipe_reg <= {DELAY{1'b0}};
      hist_pipe_reg <= {DELAY{1'b0}};
    end else begin
      if (s_valid && hist_reg != HIST_OK) begin
        hist_reg <= hist_reg + 1'b1;
      end
      valid_pipe_reg <= {valid_pipe_reg[DELAY-2:0], s_valid};
      hist_pipe_reg  <= {hist_pipe_reg[DELAY-2:0], s_valid && (hist_reg == HIST_OK)};
    end
  end

  // match vectors and counts per lane and hypothesis
  wire [6:0] diff_count[0:SPC-1][0:NHYP-1][0:2];
  wire [6:0] rot_count [0:SPC-1][0:NHYP-1][0:1];

  genvar k;
  genvar h;
  genvar c;
  generate
    for (k = 0; k < SPC; k = k + 1) begin : g_lane
      wire [63:0] seen_lo = win_lo_reg[k+:64];
      wire [63:0] seen_hi = win_hi_reg[k+:64];

      for (h = 0; h < NHYP; h = h + 1) begin : g_hyp
        // absolute error seen - expected, modulo 4
        wire [63:0] error_lo = seen_lo ^ word_lo[h];
        wire [63:0] error_hi = seen_hi ^ word_hi[h] ^ (~seen_lo & word_lo[h]);

        // the differential error is the change of the absolute error
        wire [63:0] prev_lo = {error_lo[62:0], 1'b0};
        wire [63:0] prev_hi = {error_hi[62:0], 1'b0};
        wire [63:0] step_lo = error_lo ^ prev_lo;
        wire [63:0] step_hi = error_hi ^ prev_hi ^ (~error_lo & prev_lo);
        wire [63:0] diff_bits[0:2];

        assign diff_bits[0] = ~step_lo & ~step_hi & STEP_MASK;
        assign diff_bits[1] = step_lo & ~step_hi & STEP_MASK;
        assign diff_bits[2] = step_lo & step_hi & STEP_MASK;

        for (c = 0; c < 3; c = c + 1) begin : g_diff_count
          dvk_frm_popcount u_count (
              .clk  (clk),
              .bits (diff_bits[c]),
              .count(diff_count[k][h][c])
          );
        end

        dvk_frm_popcount u_rot_lo (
            .clk  (clk),
            .bits (error_lo),
            .count(rot_count[k][h][0])
        );

        dvk_frm_popcount u_rot_hi (
            .clk  (clk),
            .bits (error_hi),
            .count(rot_count[k][h][1])
        );
      end
    end
  endgenerate

  // thresholds
  reg hit_reg[0:SPC-1][0:NHYP-1];
  reg [1:0] rot_reg[0:SPC-1][0:NHYP-1];
  reg plus_reg[0:SPC-1][0:NHYP-1];
  reg minus_reg[0:SPC-1][0:NHYP-1];

  always @(posedge clk) begin : threshold
    integer i;
    integer j;
    for (i = 0; i < SPC; i = i + 1) begin
      for (j = 0; j < NHYP; j = j + 1) begin
        hit_reg[i][j] <= (diff_count[i][j][0] >= DIFF_THRESHOLD);
        rot_reg[i][j] <= {rot_count[i][j][1] >= ROT_THRESHOLD, rot_count[i][j][0] >= ROT_THRESHOLD};
        plus_reg[i][j] <= (diff_count[i][j][1] >= DIFF_THRESHOLD);
        minus_reg[i][j] <= (diff_count[i][j][2] >= DIFF_THRESHOLD);
      end
    end
  end

  // first hit and first ramp, by trees in which the lower lane and then the
  // lower hypothesis win
  localparam integer LEAVES = SPC * NHYP;
  localparam integer TREE_LEVELS = $clog2(LEAVES);
  localparam integer HIT_W = 1 + LANE_W + 2 + 2;
  localparam integer RAMP_W = 2;

  wire [ LEAVES*HIT_W-1:0] hit_level [0:TREE_LEVELS]  /* verilator split_var */;
  wire [LEAVES*RAMP_W-1:0] ramp_level[0:TREE_LEVELS]  /* verilator split_var */;

  genvar leaf;
  genvar level;
  genvar node;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      localparam integer LANE_I = leaf / NHYP;
      localparam integer HYP_I = leaf % NHYP;
      localparam [LANE_W-1:0] LANE_V = LANE_I[LANE_W-1:0];
      localparam [1:0] HYP_V = HYP_I[1:0];
      assign hit_level[0][leaf*HIT_W+:HIT_W] = {
        rot_reg[leaf/NHYP][leaf%NHYP], HYP_V, LANE_V, hit_reg[leaf/NHYP][leaf%NHYP]
      };
      assign ramp_level[0][leaf*RAMP_W+:RAMP_W] = {
        !plus_reg[leaf/NHYP][leaf%NHYP],
        plus_reg[leaf/NHYP][leaf%NHYP] || minus_reg[leaf/NHYP][leaf%NHYP]
      };
    end

    for (level = 1; level <= TREE_LEVELS; level = level + 1) begin : g_tree
      localparam integer NODES = LEAVES >> level;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [ HIT_W-1:0] hit_left = hit_level[level-1][(2*node)*HIT_W+:HIT_W];
        wire [ HIT_W-1:0] hit_right = hit_level[level-1][(2*node+1)*HIT_W+:HIT_W];
        wire [RAMP_W-1:0] ramp_left = ramp_level[level-1][(2*node)*RAMP_W+:RAMP_W];
        wire [RAMP_W-1:0] ramp_right = ramp_level[level-1][(2*node+1)*RAMP_W+:RAMP_W];
        assign hit_level[level][node*HIT_W+:HIT_W] = hit_left[0] ? hit_left : hit_right;
        assign ramp_level[level][node*RAMP_W+:RAMP_W] = ramp_left[0] ? ramp_left : ramp_right;
      end
      assign hit_level[level][LEAVES*HIT_W-1:NODES*HIT_W] = {((LEAVES - NODES) * HIT_W) {1'b0}};
      assign ramp_level[level][LEAVES*RAMP_W-1:NODES*RAMP_W] = {((LEAVES - NODES) * RAMP_W) {1'b0}};
    end
  endgenerate

  // only the root of each tree is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAVES*HIT_W-1:0] hit_top = hit_level[TREE_LEVELS];
  wire [LEAVES*RAMP_W-1:0] ramp_top = ramp_level[TREE_LEVELS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire found = hit_top[0];
  wire ramp_found = ramp_top[0];

  always @(posedge clk) begin : select
    m_hit_lane <= found ? hit_top[1+:LANE_W] : {LANE_W{1'b0}};
    m_hit_hyp <= found ? hit_top[1+LANE_W+:2] : 2'd0;
    m_hit_rot <= found ? hit_top[3+LANE_W+:2] : 2'd0;
    m_ramp_minus <= ramp_found && ramp_top[1];
    if (clear) begin
      m_hit  <= 1'b0;
      m_ramp <= 1'b0;
    end else begin
      m_hit  <= found && valid_pipe_reg[DELAY-1] && hist_pipe_reg[DELAY-1];
      m_ramp <= ramp_found && valid_pipe_reg[DELAY-1] && hist_pipe_reg[DELAY-1];
    end
  end

endmodule
