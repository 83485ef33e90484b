// Bank coefficient generator. Builds run back to back: each latches the span
// request and the offset estimate, scales the span once, and then feeds four
// bins per clock through the lanes into the inactive bank.
module dvk_cdc_coef #(
    parameter integer NFFT = 32,
    parameter integer DELAY = 8,
    parameter integer LANES = 4,
    parameter integer SPAN_W = 12,
    parameter integer SPAN_LIMIT = 1023
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                restart,
    input  wire [  SPAN_W-1:0] req_span,
    input  wire [        15:0] offset,
    output wire                wr_valid,
    output wire                wr_first,
    output wire [LANES*32-1:0] wr_data,
    output wire [  SPAN_W-1:0] wr_span,
    output wire                build_start
);

  localparam integer LOG_N = $clog2(NFFT);
  localparam integer GROUPS = NFFT / LANES;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer GROUP_W = LOG_N - LANE_W;
  localparam integer ISSUE_START = 4;
  localparam integer LANE_DEPTH = 11;
  localparam integer BUILD_LEN = ISSUE_START + GROUPS + LANE_DEPTH;
  localparam integer COUNT_W = $clog2(BUILD_LEN);
  localparam integer LAST_COUNT = BUILD_LEN - 1;
  localparam integer ISSUE_END = ISSUE_START + GROUPS;
  localparam integer SPAN_LOW = -SPAN_LIMIT;
  localparam signed [SPAN_W-1:0] SPAN_MAX = SPAN_LIMIT[SPAN_W-1:0];
  localparam signed [SPAN_W-1:0] SPAN_MIN = SPAN_LOW[SPAN_W-1:0];
  localparam signed [15:0] SPAN_GAIN = 16'sd27307;
  localparam signed [27:0] SCALE_HALF = 28'sd512;

  // build clock
  reg [COUNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n || restart || (count_reg == LAST_COUNT[COUNT_W-1:0])) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + 1'b1;
    end
  end

  // latched request
  reg signed [SPAN_W-1:0] span_reg;
  reg [15:0] offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      span_reg   <= {SPAN_W{1'b0}};
      offset_reg <= 16'd0;
    end else if (count_reg == {COUNT_W{1'b0}}) begin
      span_reg   <= req_span;
      offset_reg <= offset;
    end
  end

  // span scale
  reg signed [SPAN_W-1:0] span_clamp_reg;
  reg signed [27:0] scale_prod_reg;
  reg [15:0] scale_reg;
  // The clamped span keeps the scale within 16 bits, so the top bits of the
  // rounded product only repeat its sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [27:0] scale_rnd = scale_prod_reg + SCALE_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    span_clamp_reg <= (span_reg > SPAN_MAX) ? SPAN_MAX : ((span_reg < SPAN_MIN) ? SPAN_MIN : span_reg);
    scale_prod_reg <= span_clamp_reg * SPAN_GAIN;
    scale_reg <= scale_rnd[25:10];
  end

  // group issue and write valid
  wire issue = (count_reg >= ISSUE_START[COUNT_W-1:0]) && (count_reg < ISSUE_END[COUNT_W-1:0]);
  wire [GROUP_W-1:0] group = count_reg[GROUP_W-1:0] - ISSUE_START[GROUP_W-1:0];
  wire issue_first = (count_reg == ISSUE_START[COUNT_W-1:0]);
  reg [LANE_DEPTH-1:0] valid_pipe_reg;
  reg [LANE_DEPTH-1:0] first_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      valid_pipe_reg <= {LANE_DEPTH{1'b0}};
      first_pipe_reg <= {LANE_DEPTH{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LANE_DEPTH-2:0], issue};
      first_pipe_reg <= {first_pipe_reg[LANE_DEPTH-2:0], issue_first};
    end
  end

  // lanes
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [LANE_W-1:0] lane_index = l;
      wire [ LOG_N-1:0] bin = {group, lane_index};

      dvk_cdc_coef_lane #(
          .NFFT (NFFT),
          .DELAY(DELAY)
      ) u_lane (
          .clk   (clk),
          .bin   (bin),
          .offset(offset_reg),
          .scale (scale_reg),
          .m_coef(wr_data[l*32+:32])
      );
    end
  endgenerate

  assign wr_valid = valid_pipe_reg[LANE_DEPTH-1];
  assign wr_first = first_pipe_reg[LANE_DEPTH-1];
  assign wr_span = span_clamp_reg;
  assign build_start = (count_reg == {COUNT_W{1'b0}});

endmodule
