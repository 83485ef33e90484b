// Coarse frequency offset estimate by the fourth-power method.
// Neighbouring fourth powers within a beat are correlated, summed over the
// beat and accumulated over 2^len taken beats, and a serial CORDIC then turns
// the accumulated vector into a frequency word. The estimate restarts on
// every entry into FO_COARSE.
module dvk_foe_coarse #(
    parameter integer SPC = 8,
    parameter integer SYM_W = 10,
    parameter integer FO_W = 20,
    parameter integer ST_W = 4,
    parameter [ST_W-1:0] ST_COARSE = 4'd5
) (
    input  wire                     clk,
    input  wire                     init,
    input  wire [         ST_W-1:0] seq_state,
    input  wire [              3:0] cfg_len,
    input  wire                     s_valid,
    input  wire [2*SPC*2*SYM_W-1:0] s_data,
    input  wire                     s_suspect,
    output wire                     load_valid,
    output wire [         FO_W-1:0] load_freq,
    output wire                     done
);

  localparam integer P4_W = 16;
  localparam integer COR_PROD_W = 2 * P4_W;
  localparam integer COR_SUM_W = COR_PROD_W + 1;
  localparam integer COR_W = 14;
  localparam integer COR_SHIFT = 14;
  localparam integer PAIRS = 2 * SPC;
  localparam integer TREE_LEVELS = $clog2(PAIRS);
  localparam integer SUM_W = COR_W + TREE_LEVELS;
  localparam integer ACC_W = 32;
  localparam integer POW_LAT = 6;
  localparam integer TAKE_LAT = POW_LAT + 3 + TREE_LEVELS;
  localparam integer CNT_W = 11;
  localparam [3:0] LEN_MAX = 4'd10;
  localparam integer STEP_W = 6;
  localparam integer ITER = 16;
  localparam integer STEP_LAST = 2 * ITER + 1;
  localparam [STEP_W-1:0] STEP_LOAD = STEP_LAST[STEP_W-1:0];
  localparam [FO_W-1:0] HALF_POS = {3'b001, {(FO_W - 3) {1'b0}}};
  localparam [FO_W-1:0] HALF_NEG = {3'b111, {(FO_W - 3) {1'b0}}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACC = 2'd1;
  localparam [1:0] ST_ANGLE = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  genvar g;

  // fourth powers
  wire [2*P4_W-1:0] pow_w[0:PAIRS-1];

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pow
      dvk_foe_pow4 #(
          .SYM_W(SYM_W),
          .SQ_W (14),
          .P4_W (P4_W)
      ) u_pow4 (
          .clk    (clk),
          .sym_in (s_data[g*2*SYM_W+:2*SYM_W]),
          .pow_out(pow_w[g])
      );
    end
  endgenerate

  // neighbour correlation, leaves of the sum tree
  reg signed [SUM_W-1:0] tree_re_reg[1:2*PAIRS-1];
  reg signed [SUM_W-1:0] tree_im_reg[1:2*PAIRS-1];

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      if ((g % SPC) == 0) begin : g_none
        always @(posedge clk) begin
          tree_re_reg[PAIRS+g] <= {SUM_W{1'b0}};
          tree_im_reg[PAIRS+g] <= {SUM_W{1'b0}};
        end
      end else begin : g_cor
        wire signed [P4_W-1:0] cur_re = pow_w[g][P4_W-1:0];
        wire signed [P4_W-1:0] cur_im = pow_w[g][2*P4_W-1:P4_W];
        wire signed [P4_W-1:0] prev_re = pow_w[g-1][P4_W-1:0];
        wire signed [P4_W-1:0] prev_im = pow_w[g-1][2*P4_W-1:P4_W];
        reg signed [COR_PROD_W-1:0] rr_reg;
        reg signed [COR_PROD_W-1:0] ii_reg;
        reg signed [COR_PROD_W-1:0] ir_reg;
        reg signed [COR_PROD_W-1:0] ri_reg;
        reg signed [COR_SUM_W-1:0] re_reg;
        reg signed [COR_SUM_W-1:0] im_reg;
        wire [COR_W-1:0] re_rnd;
        wire [COR_W-1:0] im_rnd;

        always @(posedge clk) begin
          rr_reg <= cur_re * prev_re;
          ii_reg <= cur_im * prev_im;
          ir_reg <= cur_im * prev_re;
          ri_reg <= cur_re * prev_im;
          re_reg <= {rr_reg[COR_PROD_W-1], rr_reg} + {ii_reg[COR_PROD_W-1], ii_reg};
          im_reg <= {ir_reg[COR_PROD_W-1], ir_reg} - {ri_reg[COR_PROD_W-1], ri_reg};
        end

        dvk_rnd_sat #(
            .IN_W (COR_SUM_W),
            .SHIFT(COR_SHIFT),
            .OUT_W(COR_W)
        ) u_rnd_re (
            .din (re_reg),
            .dout(re_rnd)
        );

        dvk_rnd_sat #(
            .IN_W (COR_SUM_W),
            .SHIFT(COR_SHIFT),
            .OUT_W(COR_W)
        ) u_rnd_im (
            .din (im_reg),
            .dout(im_rnd)
        );

        always @(posedge clk) begin
          tree_re_reg[PAIRS+g] <= {{(SUM_W - COR_W) {re_rnd[COR_W-1]}}, re_rnd};
          tree_im_reg[PAIRS+g] <= {{(SUM_W - COR_W) {im_rnd[COR_W-1]}}, im_rnd};
        end
      end
    end
  endgenerate

  // beat sum, one tree level per clock
  generate
    for (g = 1; g < PAIRS; g = g + 1) begin : g_node
      always @(posedge clk) begin
        tree_re_reg[g] <= tree_re_reg[2*g] + tree_re_reg[2*g+1];
        tree_im_reg[g] <= tree_im_reg[2*g] + tree_im_reg[2*g+1];
      end
    end
  endgenerate

  // state machine and counters
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [CNT_W-1:0] len_reg;
  reg [CNT_W-1:0] take_cnt_reg;
  reg [CNT_W-1:0] got_cnt_reg;
  reg [TAKE_LAT-1:0] take_pipe_reg;
  reg signed [ACC_W-1:0] acc_re_reg;
  reg signed [ACC_W-1:0] acc_im_reg;
  reg [STEP_W-1:0] step_reg;
  reg signed [ACC_W-1:0] cx_reg;
  reg signed [ACC_W-1:0] cy_reg;
  reg signed [ACC_W-1:0] sx_reg;
  reg signed [ACC_W-1:0] sy_reg;
  reg signed [FO_W-1:0] cz_reg;

  wire in_coarse = (seq_state == ST_COARSE);
  wire take_in = (state_reg == ST_ACC) && s_valid && !s_suspect && (take_cnt_reg < len_reg);
  wire take_out = take_pipe_reg[TAKE_LAT-1];
  wire last_sum = (state_reg == ST_ACC) && take_out && (got_cnt_reg == len_reg - 1'b1);
  wire angle_end = (state_reg == ST_ANGLE) && (step_reg == STEP_LOAD);
  wire [3:0] len_clamped = (cfg_len > LEN_MAX) ? LEN_MAX : cfg_len;
  wire [CNT_W-1:0] len_beats = {{(CNT_W - 1) {1'b0}}, 1'b1} << len_clamped;

  always @(*) begin
    state_next = state_reg;
    if (!in_coarse) begin
      state_next = ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:  state_next = ST_ACC;
        ST_ACC:   if (last_sum) state_next = ST_ANGLE;
        ST_ANGLE: if (angle_end) state_next = ST_DONE;
        default:  state_next = state_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (init) begin
      state_reg <= ST_IDLE;
      take_pipe_reg <= {TAKE_LAT{1'b0}};
    end else begin
      state_reg <= state_next;
      if (state_reg == ST_ACC) begin
        take_pipe_reg <= {take_pipe_reg[TAKE_LAT-2:0], take_in};
      end else begin
        take_pipe_reg <= {TAKE_LAT{1'b0}};
      end
    end
  end

  // accumulation
  always @(posedge clk) begin
    if (init) begin
      len_reg <= {CNT_W{1'b0}};
      take_cnt_reg <= {CNT_W{1'b0}};
      got_cnt_reg <= {CNT_W{1'b0}};
      acc_re_reg <= {ACC_W{1'b0}};
      acc_im_reg <= {ACC_W{1'b0}};
    end else if (state_reg == ST_IDLE) begin
      len_reg <= len_beats;
      take_cnt_reg <= {CNT_W{1'b0}};
      got_cnt_reg <= {CNT_W{1'b0}};
      acc_re_reg <= {ACC_W{1'b0}};
      acc_im_reg <= {ACC_W{1'b0}};
    end else if (state_reg == ST_ACC) begin
      if (take_in) begin
        take_cnt_reg <= take_cnt_reg + 1'b1;
      end
      if (take_out) begin
        got_cnt_reg <= got_cnt_reg + 1'b1;
        acc_re_reg  <= acc_re_reg + {{(ACC_W - SUM_W) {tree_re_reg[1][SUM_W-1]}}, tree_re_reg[1]};
        acc_im_reg  <= acc_im_reg + {{(ACC_W - SUM_W) {tree_im_reg[1][SUM_W-1]}}, tree_im_reg[1]};
      end
    end
  end

  // serial CORDIC, two clocks per iteration
  // Step 32 wraps to iteration 15 in four bits, which is intended.
  wire [3:0] iter = step_reg[4:1] - {3'd0, ~step_reg[0]};
  wire [FO_W-1:0] atan_val;
  wire signed [ACC_W-1:0] pre_x = acc_re_reg >>> 2;
  wire signed [ACC_W-1:0] pre_y = acc_im_reg >>> 2;

  dvk_foe_atan u_atan (
      .step (iter),
      .angle(atan_val)
  );

  always @(posedge clk) begin
    if (init || (state_reg != ST_ANGLE)) begin
      step_reg <= {STEP_W{1'b0}};
    end else begin
      step_reg <= step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_ANGLE) begin
      if (step_reg == {STEP_W{1'b0}}) begin
        if (pre_x < 0) begin
          cx_reg <= -pre_x;
          cy_reg <= -pre_y;
          cz_reg <= (pre_y < 0) ? HALF_NEG : HALF_POS;
        end else begin
          cx_reg <= pre_x;
          cy_reg <= pre_y;
          cz_reg <= {FO_W{1'b0}};
        end
      end else if (step_reg[0]) begin
        sx_reg <= cx_reg >>> iter;
        sy_reg <= cy_reg >>> iter;
      end else begin
        if (!cy_reg[ACC_W-1]) begin
          cx_reg <= cx_reg + sy_reg;
          cy_reg <= cy_reg - sx_reg;
          cz_reg <= cz_reg + atan_val;
        end else begin
          cx_reg <= cx_reg - sy_reg;
          cy_reg <= cy_reg + sx_reg;
          cz_reg <= cz_reg - atan_val;
        end
      end
    end
  end

  assign load_valid = angle_end && in_coarse;
  assign load_freq = cz_reg;
  assign done = (state_reg == ST_DONE);

endmodule
