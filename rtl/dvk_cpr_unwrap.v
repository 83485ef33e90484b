// Quadrant unwrapping of one polarization. Each lane's step against its
// left neighbour gives a correction of -1, 0 or +1 quadrant, and a parallel
// prefix modulo 4 with the carry of the previous beat gives the quadrant.
// A slip turn from the frame unit is added to the carry, and the sum of the
// turns applied so far leaves as a tag with each beat. A step whose size
// after unwrapping reaches the jump threshold flags its lane.
module dvk_cpr_unwrap #(
    parameter integer LANES = 8,
    parameter integer IDX_W = 5
) (
    input  wire                   clk,
    input  wire                   init,
    input  wire                   valid,
    input  wire [LANES*IDX_W-1:0] index_in,
    input  wire                   turn_valid,
    input  wire [            1:0] turn,
    input  wire                   jump_en,
    input  wire [            4:0] jump_thr,
    output wire [LANES*IDX_W-1:0] index_out,
    output wire [    LANES*2-1:0] quad_out,
    output wire [      LANES-1:0] jump_out,
    output wire [            1:0] tag_out
);

  localparam integer LEVELS = $clog2(LANES) + 1;
  localparam integer STAGES = (LEVELS + 1) / 2;
  localparam integer TESTS = 1 << IDX_W;
  localparam integer MID_I = TESTS / 2;
  localparam [IDX_W-1:0] MID = MID_I[IDX_W-1:0];
  localparam [IDX_W:0] HALF_V = MID_I[IDX_W:0];
  localparam integer STEP_W = IDX_W + 1;

  // steps against the left neighbour
  reg [IDX_W-1:0] prev_reg;
  reg [LANES*2-1:0] corr_reg;
  reg [LANES*STEP_W-1:0] step_reg;
  reg [LANES*IDX_W-1:0] index_reg[0:STAGES];
  reg [STAGES-1:0] valid_pipe_reg;
  reg [1:0] carry_reg;
  integer stage;

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_step
      wire [IDX_W-1:0] left;
      if (j == 0) begin : g_first
        assign left = prev_reg;
      end else begin : g_rest
        assign left = index_in[(j-1)*IDX_W+:IDX_W];
      end
      wire signed [STEP_W-1:0] step = $signed(
          {1'b0, index_in[j*IDX_W+:IDX_W]}
      ) - $signed(
          {1'b0, left}
      );
      wire signed [STEP_W-1:0] half = HALF_V;
      always @(posedge clk) begin
        step_reg[j*STEP_W+:STEP_W] <= step;
        if (step < -half) begin
          corr_reg[j*2+:2] <= 2'd1;
        end else if (step > half) begin
          corr_reg[j*2+:2] <= 2'd3;
        end else begin
          corr_reg[j*2+:2] <= 2'd0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (init) begin
      prev_reg <= MID;
    end else if (valid) begin
      prev_reg <= index_in[(LANES-1)*IDX_W+:IDX_W];
    end
  end

  always @(posedge clk) begin
    index_reg[0] <= index_in;
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin
      index_reg[stage] <= index_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (init) begin
      valid_pipe_reg <= {STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], valid};
    end
  end

  // prefix modulo 4, the last level adds the carry
  wire [LANES*2-1:0] level_w[0:LEVELS];
  wire [1:0] last_quad;
  assign level_w[0] = corr_reg;

  genvar l;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam integer SPAN = 1 << (l - 1);
      wire [LANES*2-1:0] comb;
      for (j = 0; j < LANES; j = j + 1) begin : g_lane
        if (l == LEVELS) begin : g_carry
          assign comb[j*2+:2] = level_w[l-1][j*2+:2] + carry_reg;
        end else if (j >= SPAN) begin : g_add
          assign comb[j*2+:2] = level_w[l-1][j*2+:2] + level_w[l-1][(j-SPAN)*2+:2];
        end else begin : g_pass
          assign comb[j*2+:2] = level_w[l-1][j*2+:2];
        end
      end
      if (((l % 2) == 0) || (l == LEVELS)) begin : g_reg
        reg [LANES*2-1:0] level_reg;
        always @(posedge clk) begin
          level_reg <= comb;
        end
        assign level_w[l] = level_reg;
      end else begin : g_wire
        assign level_w[l] = comb;
      end
      if (l == LEVELS) begin : g_last
        assign last_quad = comb[(LANES-1)*2+:2];
      end
    end
  endgenerate

  // carry into the next beat, with the slip turn
  reg  [1:0] applied_reg;
  reg  [1:0] tag_reg;
  wire [1:0] turn_now = turn_valid ? turn : 2'd0;

  always @(posedge clk) begin
    if (init) begin
      carry_reg <= 2'd0;
    end else if (valid_pipe_reg[STAGES-1]) begin
      carry_reg <= last_quad + turn_now;
    end else begin
      carry_reg <= carry_reg + turn_now;
    end
  end

  always @(posedge clk) begin
    if (init) begin
      applied_reg <= 2'd0;
    end else begin
      applied_reg <= applied_reg + turn_now;
    end
    tag_reg <= applied_reg;
  end

  // size of each step after unwrapping, compared in the last unwrap clock
  localparam integer MAG_W = IDX_W;
  reg [LANES-1:0] jump_reg;

  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_jump
      // Adding the correction of B is a flip of the step's top bit, because the step
      // and its unwrapped size both fit in STEP_W bits.
      wire [STEP_W-1:0] unwrapped = step_reg[j*STEP_W+:STEP_W] ^
          {corr_reg[j*2+:2] != 2'd0, {(STEP_W - 1) {1'b0}}};
      // the size is at most B/2, so its top bit is 0
      /* verilator lint_off UNUSEDSIGNAL */
      wire [STEP_W-1:0] size = unwrapped[STEP_W-1] ? -unwrapped : unwrapped;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [MAG_W-1:0] mag_reg[0:STAGES-2];
      integer delay;
      always @(posedge clk) begin
        mag_reg[0] <= size[MAG_W-1:0];
        for (delay = 1; delay <= STAGES - 2; delay = delay + 1) begin
          mag_reg[delay] <= mag_reg[delay-1];
        end
        jump_reg[j] <= jump_en && ({{(6 - MAG_W) {1'b0}}, mag_reg[STAGES-2]} >= {1'b0, jump_thr});
      end
    end
  endgenerate

  assign index_out = index_reg[STAGES];
  assign quad_out  = level_w[LEVELS];
  assign jump_out  = jump_reg;
  assign tag_out   = tag_reg;

endmodule
