// Error and power sums of the counted known symbols of one polarization, and
// the largest compression of a counted symbol towards the centre, also while
// the measurement is still open. Each beat's squares go through a lane tree
// into saturating accumulators, and the frame-start beat hands the closed sums
// over and starts new ones. The compression takes a shorter path of its own,
// with two compares per stage, which the cap's open reach needs.
module dvk_dmp_meas #(
    parameter integer SPC = 8,
    parameter integer SYM_W = 10,
    parameter integer AMP_W = 8,
    parameter integer ACC_W = 32,
    parameter integer CNT_W = 16,
    parameter integer COMP_W = 8
) (
    input  wire                   clk,
    input  wire                   clear,
    input  wire                   s_valid,
    input  wire                   s_start,
    input  wire [SPC*2*SYM_W-1:0] s_data,
    input  wire [        SPC-1:0] s_count,
    input  wire [      2*SPC-1:0] s_ref,
    input  wire [      AMP_W-1:0] corner,
    output reg                    m_valid,
    output reg  [      ACC_W-1:0] m_err_sum,
    output reg  [      ACC_W-1:0] m_pow_sum,
    output reg  [      CNT_W-1:0] m_count,
    output reg  [     COMP_W-1:0] m_comp,
    output wire [     COMP_W-1:0] m_comp_open
);

  localparam integer ERR_W = SYM_W + 1;
  localparam integer SQ_W = 2 * ERR_W - 1;
  localparam integer SUM2_W = SQ_W + 1;
  localparam integer LOG2P = $clog2(SPC);
  localparam integer TREE_W = SUM2_W + LOG2P;
  localparam integer TCNT_W = LOG2P + 1;
  localparam integer DELAY = 3 + LOG2P;
  // The compression tree takes the I and Q words of every lane and two levels
  // per stage. Its root is delayed to the open maximum and to the accumulator.
  localparam integer COMP_STAGES = (LOG2P + 1) / 2;
  localparam integer OPEN_DELAY = 3 - COMP_STAGES;
  localparam integer ACC_DELAY = 2 + LOG2P - COMP_STAGES;
  localparam integer COMP_DELAY = (OPEN_DELAY > ACC_DELAY) ? OPEN_DELAY : ACC_DELAY;
  localparam integer FLAG_W = (DELAY > 4) ? DELAY : 4;

  // stage 1: errors against the reference corner
  reg signed [ERR_W-1:0] err_i_reg[0:SPC-1];
  reg signed [ERR_W-1:0] err_q_reg[0:SPC-1];
  reg signed [SYM_W-1:0] sym_i_reg[0:SPC-1];
  reg signed [SYM_W-1:0] sym_q_reg[0:SPC-1];
  reg [SPC-1:0] count1_reg;

  wire signed [ERR_W-1:0] corner_pos = {3'b000, corner};
  wire signed [ERR_W-1:0] corner_neg = -corner_pos;

  always @(posedge clk) begin : error
    integer k;
    reg signed [ERR_W-1:0] ext_i;
    reg signed [ERR_W-1:0] ext_q;
    for (k = 0; k < SPC; k = k + 1) begin
      ext_i = {s_data[k*2*SYM_W+SYM_W-1], s_data[k*2*SYM_W+:SYM_W]};
      ext_q = {s_data[k*2*SYM_W+2*SYM_W-1], s_data[k*2*SYM_W+SYM_W+:SYM_W]};
      err_i_reg[k] <= ext_i - (s_ref[2*k] ? corner_neg : corner_pos);
      err_q_reg[k] <= ext_q - (s_ref[2*k+1] ? corner_neg : corner_pos);
      sym_i_reg[k] <= s_data[k*2*SYM_W+:SYM_W];
      sym_q_reg[k] <= s_data[k*2*SYM_W+SYM_W+:SYM_W];
    end
    count1_reg <= s_count;
  end

  // stage 2: squares
  reg [SQ_W-1:0] err_i2_reg [0:SPC-1];
  reg [SQ_W-1:0] err_q2_reg [0:SPC-1];
  reg [SQ_W-1:0] sym_i2_reg [0:SPC-1];
  reg [SQ_W-1:0] sym_q2_reg [0:SPC-1];
  reg [ SPC-1:0] count2_reg;

  always @(posedge clk) begin : square
    integer k;
    reg signed [SQ_W-1:0] wide_ei;
    reg signed [SQ_W-1:0] wide_eq;
    reg signed [SQ_W-1:0] wide_si;
    reg signed [SQ_W-1:0] wide_sq;
    for (k = 0; k < SPC; k = k + 1) begin
      wide_ei = {{(SQ_W - ERR_W) {err_i_reg[k][ERR_W-1]}}, err_i_reg[k]};
      wide_eq = {{(SQ_W - ERR_W) {err_q_reg[k][ERR_W-1]}}, err_q_reg[k]};
      wide_si = {{(SQ_W - SYM_W) {sym_i_reg[k][SYM_W-1]}}, sym_i_reg[k]};
      wide_sq = {{(SQ_W - SYM_W) {sym_q_reg[k][SYM_W-1]}}, sym_q_reg[k]};
      err_i2_reg[k] <= wide_ei * wide_ei;
      err_q2_reg[k] <= wide_eq * wide_eq;
      sym_i2_reg[k] <= wide_si * wide_si;
      sym_q2_reg[k] <= wide_sq * wide_sq;
    end
    count2_reg <= count1_reg;
  end

  // stage 3: complex power, uncounted lanes zeroed
  reg [SPC*SUM2_W-1:0] err2_reg;
  reg [SPC*SUM2_W-1:0] pow2_reg;
  reg [SPC-1:0] count3_reg;

  always @(posedge clk) begin : power
    integer k;
    for (k = 0; k < SPC; k = k + 1) begin
      err2_reg[k*SUM2_W+:SUM2_W] <= count2_reg[k] ? ({1'b0, err_i2_reg[k]} + {1'b0, err_q2_reg[k]}) : {SUM2_W{1'b0}};
      pow2_reg[k*SUM2_W+:SUM2_W] <= count2_reg[k] ? ({1'b0, sym_i2_reg[k]} + {1'b0, sym_q2_reg[k]}) : {SUM2_W{1'b0}};
    end
    count3_reg <= count2_reg;
  end

  // lane trees
  wire [TREE_W-1:0] err_beat;
  wire [TREE_W-1:0] pow_beat;
  wire [TCNT_W-1:0] count_beat;

  dvk_dmp_tree #(
      .N    (SPC),
      .IN_W (SUM2_W),
      .OUT_W(TREE_W)
  ) u_err_tree (
      .clk(clk),
      .din(err2_reg),
      .sum(err_beat)
  );

  dvk_dmp_tree #(
      .N    (SPC),
      .IN_W (SUM2_W),
      .OUT_W(TREE_W)
  ) u_pow_tree (
      .clk(clk),
      .din(pow2_reg),
      .sum(pow_beat)
  );

  dvk_dmp_tree #(
      .N    (SPC),
      .IN_W (1),
      .OUT_W(TCNT_W)
  ) u_count_tree (
      .clk(clk),
      .din(count3_reg),
      .sum(count_beat)
  );

  // negative compressions count as 0 and large ones saturate
  function automatic [COMP_W-1:0] clamp_comp;
    input signed [ERR_W-1:0] value;
    begin
      if (value[ERR_W-1]) begin
        clamp_comp = {COMP_W{1'b0}};
      end else if (|value[ERR_W-2:COMP_W]) begin
        clamp_comp = {COMP_W{1'b1}};
      end else begin
        clamp_comp = value[COMP_W-1:0];
      end
    end
  endfunction

  // compression per dimension, uncounted lanes zeroed
  reg [2*SPC*COMP_W-1:0] short_reg;

  always @(posedge clk) begin : shortfall
    integer k;
    reg signed [ERR_W-1:0] ext_i;
    reg signed [ERR_W-1:0] ext_q;
    reg signed [ERR_W-1:0] short_i;
    reg signed [ERR_W-1:0] short_q;
    for (k = 0; k < SPC; k = k + 1) begin
      ext_i   = {s_data[k*2*SYM_W+SYM_W-1], s_data[k*2*SYM_W+:SYM_W]};
      ext_q   = {s_data[k*2*SYM_W+2*SYM_W-1], s_data[k*2*SYM_W+SYM_W+:SYM_W]};
      short_i = s_ref[2*k] ? ext_i + corner_pos : corner_pos - ext_i;
      short_q = s_ref[2*k+1] ? ext_q + corner_pos : corner_pos - ext_q;
      short_reg[2*k*COMP_W+:COMP_W] <= s_count[k] ? clamp_comp(short_i) : {COMP_W{1'b0}};
      short_reg[(2*k+1)*COMP_W+:COMP_W] <= s_count[k] ? clamp_comp(short_q) : {COMP_W{1'b0}};
    end
  end

  wire [COMP_W-1:0] comp_root;

  dvk_dmp_tree #(
      .N     (2 * SPC),
      .IN_W  (COMP_W),
      .OUT_W (COMP_W),
      .MAX   (1),
      .LEVELS(2)
  ) u_comp_tree (
      .clk(clk),
      .din(short_reg),
      .sum(comp_root)
  );

  // beat maximum delayed by 0 to COMP_DELAY clocks
  reg [COMP_DELAY*COMP_W-1:0] comp_pipe_reg;
  wire [(COMP_DELAY+1)*COMP_W-1:0] comp_line = {comp_pipe_reg, comp_root};

  always @(posedge clk) begin
    comp_pipe_reg <= comp_line[COMP_DELAY*COMP_W-1:0];
  end

  wire [COMP_W-1:0] comp_open_beat = comp_line[OPEN_DELAY*COMP_W+:COMP_W];
  wire [COMP_W-1:0] comp_beat = comp_line[ACC_DELAY*COMP_W+:COMP_W];

  // valid and start alongside the data
  reg  [FLAG_W-1:0] valid_pipe_reg;
  reg  [FLAG_W-1:0] start_pipe_reg;

  always @(posedge clk) begin
    if (clear) begin
      valid_pipe_reg <= {FLAG_W{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[FLAG_W-2:0], s_valid};
    end
    start_pipe_reg <= {start_pipe_reg[FLAG_W-2:0], s_start};
  end

  wire beat_valid = valid_pipe_reg[DELAY-1];
  wire beat_start = start_pipe_reg[DELAY-1];

  // The open maximum of the cap takes a beat four clocks after its input
  // register, so every beat's compare sees all beats before it.
  reg [COMP_W-1:0] comp_open_reg;

  always @(posedge clk) begin
    if (clear) begin
      comp_open_reg <= {COMP_W{1'b0}};
    end else if (valid_pipe_reg[3]) begin
      if (start_pipe_reg[3] | (comp_open_beat > comp_open_reg)) begin
        comp_open_reg <= comp_open_beat;
      end
    end
  end

  // accumulators
  reg [ACC_W-1:0] err_acc_reg;
  reg [ACC_W-1:0] pow_acc_reg;
  reg [CNT_W-1:0] count_acc_reg;
  reg [COMP_W-1:0] comp_acc_reg;

  wire [ACC_W:0] err_add = {1'b0, err_acc_reg} + {{(ACC_W + 1 - TREE_W) {1'b0}}, err_beat};
  wire [ACC_W:0] pow_add = {1'b0, pow_acc_reg} + {{(ACC_W + 1 - TREE_W) {1'b0}}, pow_beat};
  wire [CNT_W:0] count_add = {1'b0, count_acc_reg} + {{(CNT_W + 1 - TCNT_W) {1'b0}}, count_beat};

  wire [ACC_W-1:0] err_beat_ext = {{(ACC_W - TREE_W) {1'b0}}, err_beat};
  wire [ACC_W-1:0] pow_beat_ext = {{(ACC_W - TREE_W) {1'b0}}, pow_beat};
  wire [CNT_W-1:0] count_beat_ext = {{(CNT_W - TCNT_W) {1'b0}}, count_beat};

  always @(posedge clk) begin
    if (clear) begin
      err_acc_reg <= {ACC_W{1'b0}};
      pow_acc_reg <= {ACC_W{1'b0}};
      count_acc_reg <= {CNT_W{1'b0}};
      comp_acc_reg <= {COMP_W{1'b0}};
      m_valid <= 1'b0;
    end else begin
      m_valid <= beat_valid & beat_start;
      if (beat_valid) begin
        if (beat_start) begin
          err_acc_reg   <= err_beat_ext;
          pow_acc_reg   <= pow_beat_ext;
          count_acc_reg <= count_beat_ext;
          comp_acc_reg  <= comp_beat;
        end else begin
          err_acc_reg   <= err_add[ACC_W] ? {ACC_W{1'b1}} : err_add[ACC_W-1:0];
          pow_acc_reg   <= pow_add[ACC_W] ? {ACC_W{1'b1}} : pow_add[ACC_W-1:0];
          count_acc_reg <= count_add[CNT_W] ? {CNT_W{1'b1}} : count_add[CNT_W-1:0];
          comp_acc_reg  <= (comp_beat > comp_acc_reg) ? comp_beat : comp_acc_reg;
        end
      end
    end
  end

  assign m_comp_open = comp_open_reg;

  // closed sums
  always @(posedge clk) begin
    if (beat_valid & beat_start) begin
      m_err_sum <= err_acc_reg;
      m_pow_sum <= pow_acc_reg;
      m_count   <= count_acc_reg;
      m_comp    <= comp_acc_reg;
    end
  end

endmodule
