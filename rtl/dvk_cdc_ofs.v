// Spectral offset tracker. Every bin of both polarizations is weighted +1
// above the estimate and -1 below it, with a linear change within one bin of
// the estimate and of the point opposite it, and the weighted magnitudes are
// summed. Block sums of 32 beats move the estimate by a step that halves on
// every sign change, so no divide is needed.
module dvk_cdc_ofs #(
    parameter integer NFFT   = 32,
    parameter integer DATA_W = 15
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       restart,
    input  wire                       run,
    input  wire                       s_valid,
    input  wire [2*NFFT*2*DATA_W-1:0] s_data,
    output wire [               15:0] offset
);

  localparam integer LOG_N = $clog2(NFFT);
  localparam integer TERMS = 2 * NFFT;
  localparam integer LEVELS = LOG_N + 1;
  localparam integer WORD_W = 2 * DATA_W;
  localparam integer FREQ_SHIFT = 16 - LOG_N;
  localparam integer TERM_W = 18;
  localparam integer SUM_W = TERM_W + LEVELS;
  localparam integer ACC_W = SUM_W + 5;
  localparam integer DEPTH = 6 + LEVELS;
  localparam integer TERM_SHIFT = 9;
  localparam signed [16:0] WINDOW = 17'sd4096;
  localparam signed [16:0] EDGE_CENTRE = 17'sd16384;
  localparam [5:0] GEAR1_BLOCKS = 6'd16;
  localparam [5:0] GEAR2_BLOCKS = 6'd32;
  localparam integer FAST_SHIFT = LOG_N + 5;
  localparam integer MID_SHIFT = LOG_N + 7;
  localparam integer SLOW_SHIFT = LOG_N + 9;
  localparam [5:0] GEAR1_NEXT = 6'd15;
  localparam [5:0] GEAR2_NEXT = 6'd31;
  localparam integer DELTA_W = 13;
  localparam signed [ACC_W-1:0] HALF_FAST = 1 <<< (FAST_SHIFT - 1);
  localparam signed [ACC_W-1:0] HALF_MID = 1 <<< (MID_SHIFT - 1);
  localparam signed [ACC_W-1:0] HALF_SLOW = 1 <<< (SLOW_SHIFT - 1);
  localparam [4:0] BLOCK_LAST = 5'd31;

  reg [15:0] offset_reg;

  // per-bin weighted magnitude
  wire [TERMS*TERM_W-1:0] terms;

  genvar k;
  generate
    for (k = 0; k < TERMS; k = k + 1) begin : g_bin
      localparam integer BIN = k % NFFT;
      wire [LOG_N-1:0] bin = BIN[LOG_N-1:0];
      wire signed [DATA_W-1:0] x_re = s_data[k*WORD_W+:DATA_W];
      wire signed [DATA_W-1:0] x_im = s_data[k*WORD_W+DATA_W+:DATA_W];

      reg signed [15:0] freq_reg;
      reg [DATA_W-1:0] abs_re_reg;
      reg [DATA_W-1:0] abs_im_reg;

      always @(posedge clk) begin
        freq_reg   <= {bin, {FREQ_SHIFT{1'b0}}} - offset_reg;
        abs_re_reg <= x_re[DATA_W-1] ? ({DATA_W{1'b0}} - x_re) : x_re;
        abs_im_reg <= x_im[DATA_W-1] ? ({DATA_W{1'b0}} - x_im) : x_im;
      end

      // half the L1 magnitude, so it fits the 16-bit multiplier
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DATA_W:0] mag_sum = {1'b0, abs_re_reg} + {1'b0, abs_im_reg};
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [16:0] freq_ext = {freq_reg[15], freq_reg};
      reg [DATA_W-1:0] mag_reg;
      reg signed [16:0] dist_reg;
      reg below_reg;

      always @(posedge clk) begin
        mag_reg   <= mag_sum[DATA_W:1];
        dist_reg  <= freq_reg[15] ? (17'sd0 - freq_ext) : freq_ext;
        below_reg <= freq_reg[15];
      end

      // distance from the band-edge centre
      reg [DATA_W-1:0] mag2_reg;
      reg signed [16:0] edge_reg;
      reg below2_reg;

      always @(posedge clk) begin
        mag2_reg   <= mag_reg;
        edge_reg   <= dist_reg - EDGE_CENTRE;
        below2_reg <= below_reg;
      end

      // triangular window, positive above the estimate
      reg [DATA_W-1:0] mag3_reg;
      reg signed [16:0] tri_reg;
      reg below3_reg;

      always @(posedge clk) begin
        mag3_reg   <= mag2_reg;
        tri_reg    <= edge_reg[16] ? (WINDOW + edge_reg) : (WINDOW - edge_reg);
        below3_reg <= below2_reg;
      end

      reg [DATA_W-1:0] mag4_reg;
      reg signed [15:0] weight_reg;

      always @(posedge clk) begin
        mag4_reg <= mag3_reg;
        if (tri_reg[16]) begin
          weight_reg <= 16'sd0;
        end else if (below3_reg) begin
          weight_reg <= 16'sd0 - tri_reg[15:0];
        end else begin
          weight_reg <= tri_reg[15:0];
        end
      end

      // |weight| <= 2^12 and mag <= 2^14 keep the product within 27 bits
      wire signed [15:0] mag_s = {1'b0, mag4_reg};
      reg signed  [31:0] prod_reg;

      always @(posedge clk) begin
        prod_reg <= mag_s * weight_reg;
      end

      // drop part of the window's fraction to keep the tree within 32 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [31:0] term = prod_reg >>> TERM_SHIFT;
      /* verilator lint_on UNUSEDSIGNAL */
      assign terms[k*TERM_W+:TERM_W] = term[TERM_W-1:0];
    end
  endgenerate

  // adder tree, one level per clock
  wire [TERMS*SUM_W-1:0] level[0:LEVELS];

  genvar t;
  genvar s;
  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_leaf
      assign level[0][t*SUM_W+:SUM_W] = {
        {(SUM_W - TERM_W) {terms[t*TERM_W+TERM_W-1]}}, terms[t*TERM_W+:TERM_W]
      };
    end
    for (s = 0; s < LEVELS; s = s + 1) begin : g_level
      for (t = 0; t < (TERMS >> (s + 1)); t = t + 1) begin : g_node
        reg [SUM_W-1:0] node_reg;
        always @(posedge clk) begin
          node_reg <= level[s][2*t*SUM_W+:SUM_W] + level[s][(2*t+1)*SUM_W+:SUM_W];
        end
        assign level[s+1][t*SUM_W+:SUM_W] = node_reg;
      end
      for (t = TERMS >> (s + 1); t < TERMS; t = t + 1) begin : g_pad
        assign level[s+1][t*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  // valid alongside the tree
  reg [DEPTH-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      valid_pipe_reg <= {DEPTH{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[DEPTH-2:0], s_valid};
    end
  end

  wire beat_valid = valid_pipe_reg[DEPTH-1];
  wire signed [SUM_W-1:0] beat_sum = level[LEVELS][SUM_W-1:0];
  wire signed [ACC_W-1:0] beat_ext = {{(ACC_W - SUM_W) {beat_sum[SUM_W-1]}}, beat_sum};

  // block accumulation
  reg signed [ACC_W-1:0] acc_reg;
  reg signed [ACC_W-1:0] block_reg;
  reg [4:0] count_reg;
  reg decide_reg;
  wire signed [ACC_W-1:0] acc_sum = acc_reg + beat_ext;
  reg [5:0] gear_reg;

  // A block starts from half an LSB of its shift, so the shift rounds.
  wire next_fast = (gear_reg < GEAR1_NEXT);
  wire next_mid = (gear_reg < GEAR2_NEXT);
  wire signed [ACC_W-1:0] acc_start = next_fast ? HALF_FAST : (next_mid ? HALF_MID : HALF_SLOW);

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      acc_reg <= HALF_FAST;
      block_reg <= {ACC_W{1'b0}};
      count_reg <= 5'd0;
      decide_reg <= 1'b0;
    end else begin
      decide_reg <= beat_valid && (count_reg == BLOCK_LAST);
      if (beat_valid) begin
        if (count_reg == BLOCK_LAST) begin
          acc_reg   <= acc_start;
          block_reg <= acc_sum;
        end else begin
          acc_reg <= acc_sum;
        end
        count_reg <= count_reg + 5'd1;
      end
    end
  end

  // estimate update, faster gears for the first blocks
  wire fast = (gear_reg < GEAR1_BLOCKS);
  wire mid = (gear_reg < GEAR2_BLOCKS);
  wire signed [ACC_W-1:0] delta_fast = block_reg >>> FAST_SHIFT;
  wire signed [ACC_W-1:0] delta_mid = block_reg >>> MID_SHIFT;
  wire signed [ACC_W-1:0] delta_slow = block_reg >>> SLOW_SHIFT;
  wire [DELTA_W-1:0] delta;

  dvk_sat #(
      .IN_W (ACC_W),
      .OUT_W(DELTA_W)
  ) u_delta_sat (
      .din (fast ? delta_fast : (mid ? delta_mid : delta_slow)),
      .dout(delta)
  );

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      offset_reg <= 16'd0;
    end else if (run && decide_reg) begin
      offset_reg <= offset_reg + {{(16 - DELTA_W) {delta[DELTA_W-1]}}, delta};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      gear_reg <= 6'd0;
    end else if (decide_reg && mid) begin
      gear_reg <= gear_reg + 6'd1;
    end
  end

  assign offset = offset_reg;

endmodule
