// Band-edge offset tracker. Every bin of both polarizations is weighted by a
// triangle around the upper band edge of the estimate, and by its negative
// around the lower one, and the weighted magnitudes are summed. The sum of a
// block of 32 beats, shifted, moves an estimate that carries FRAC fraction
// bits, and the shift grows by one each time the block count doubles from 8
// to 128, so the loop first pulls in fast and then averages.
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
  localparam integer DEPTH = 7 + LEVELS;
  localparam integer TERM_SHIFT = 9;
  localparam signed [16:0] WINDOW = 17'sd4096;
  localparam signed [16:0] EDGE_CENTRE = 17'sd17408;
  localparam integer FRAC = 7;
  localparam integer OFS_W = 16 + FRAC;
  localparam integer SHIFT0 = LOG_N + 4 - FRAC;
  localparam integer DELTA_W = 13 + FRAC;
  localparam [7:0] LAST_GEAR_BLOCKS = 8'd128;
  localparam [4:0] BLOCK_LAST = 5'd31;

  reg [OFS_W-1:0] offset_reg;
  wire [15:0] offset_int = offset_reg[OFS_W-1:FRAC];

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
        freq_reg   <= {bin, {FREQ_SHIFT{1'b0}}} - offset_int;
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

      // Part of the window's fraction is dropped to keep the tree within 32
      // bits. The term is rounded, because a floor would pull the estimate
      // down by about 1.5 LSB.
      reg signed [TERM_W-1:0] term_reg;

      always @(posedge clk) begin
        term_reg <= prod_reg[TERM_SHIFT+TERM_W-1:TERM_SHIFT] + {{(TERM_W - 1) {1'b0}}, prod_reg[TERM_SHIFT-1]};
      end

      assign terms[k*TERM_W+:TERM_W] = term_reg;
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

  // gear of the block that ends and of the one that the next beat starts
  reg [7:0] gear_reg;
  wire [7:0] gear_next = gear_reg + 8'd1;
  reg [2:0] gear_end;
  reg [2:0] gear_start;

  always @* begin
    if (gear_reg >= 8'd128) gear_end = 3'd5;
    else if (gear_reg >= 8'd64) gear_end = 3'd4;
    else if (gear_reg >= 8'd32) gear_end = 3'd3;
    else if (gear_reg >= 8'd16) gear_end = 3'd2;
    else if (gear_reg >= 8'd8) gear_end = 3'd1;
    else gear_end = 3'd0;
    if (gear_next >= 8'd128) gear_start = 3'd5;
    else if (gear_next >= 8'd64) gear_start = 3'd4;
    else if (gear_next >= 8'd32) gear_start = 3'd3;
    else if (gear_next >= 8'd16) gear_start = 3'd2;
    else if (gear_next >= 8'd8) gear_start = 3'd1;
    else gear_start = 3'd0;
  end

  // A block starts from half an LSB of its shift, so the shift rounds.
  reg signed [ACC_W-1:0] acc_start;

  always @* begin
    case (gear_start)
      3'd0: acc_start = 1 <<< (SHIFT0 - 1);
      3'd1: acc_start = 1 <<< SHIFT0;
      3'd2: acc_start = 1 <<< (SHIFT0 + 1);
      3'd3: acc_start = 1 <<< (SHIFT0 + 2);
      3'd4: acc_start = 1 <<< (SHIFT0 + 3);
      default: acc_start = 1 <<< (SHIFT0 + 4);
    endcase
  end

  // block accumulation
  reg signed [ACC_W-1:0] acc_reg;
  reg signed [ACC_W-1:0] block_reg;
  reg [4:0] count_reg;
  reg decide_reg;
  wire signed [ACC_W-1:0] acc_sum = acc_reg + beat_ext;

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      acc_reg <= 1 <<< (SHIFT0 - 1);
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

  // step of the block, registered before it moves the estimate
  reg signed [ACC_W-1:0] delta_full;
  wire [DELTA_W-1:0] delta;
  reg [DELTA_W-1:0] delta_reg;
  reg update_reg;

  always @* begin
    case (gear_end)
      3'd0: delta_full = block_reg >>> SHIFT0;
      3'd1: delta_full = block_reg >>> (SHIFT0 + 1);
      3'd2: delta_full = block_reg >>> (SHIFT0 + 2);
      3'd3: delta_full = block_reg >>> (SHIFT0 + 3);
      3'd4: delta_full = block_reg >>> (SHIFT0 + 4);
      default: delta_full = block_reg >>> (SHIFT0 + 5);
    endcase
  end

  dvk_sat #(
      .IN_W (ACC_W),
      .OUT_W(DELTA_W)
  ) u_delta_sat (
      .din (delta_full),
      .dout(delta)
  );

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      delta_reg  <= {DELTA_W{1'b0}};
      update_reg <= 1'b0;
    end else begin
      delta_reg  <= delta;
      update_reg <= decide_reg;
    end
  end

  // The estimate starts half an LSB up, so its integer part is rounded.
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      offset_reg <= 1 <<< (FRAC - 1);
    end else if (run && update_reg) begin
      offset_reg <= offset_reg + {{(OFS_W - DELTA_W) {delta_reg[DELTA_W-1]}}, delta_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      gear_reg <= 8'd0;
    end else if (decide_reg && (gear_reg < LAST_GEAR_BLOCKS)) begin
      gear_reg <= gear_next;
    end
  end

  assign offset = offset_int;

endmodule
