// Resampler: Farrow interpolation at the TED's positions and the gearbox.
// Each sample beat is paired with its own timing word through a small FIFO,
// the 2P+1 candidate positions of the beat are computed from that word, every
// lane picks its four-sample window and interpolates, and the gearbox turns
// the 2P-1 to 2P+1 valid results into beats of exactly 2P.
module dvk_rsm #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    s_smp_valid,
    s_smp_data,
    s_smp_suspect,
    s_tim_valid,
    s_tim_mu,
    s_tim_step,
    m_pair_valid,
    m_pair_data,
    m_pair_suspect,
    gb_overflow
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire s_smp_valid;
  input wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] s_smp_data;
  input wire s_smp_suspect;
  input wire s_tim_valid;
  input wire [DVK_MU_W-1:0] s_tim_mu;
  input wire [DVK_STEP_W-1:0] s_tim_step;
  output wire m_pair_valid;
  output wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] m_pair_data;
  output wire m_pair_suspect;
  output wire gb_overflow;

  localparam integer LANES = 2 * SPC;
  localparam integer CAND = LANES + 1;
  localparam integer HIST = 6;
  localparam integer WIN = LANES + HIST;
  localparam integer CPX_W = 2 * DVK_SMP_W;
  localparam integer TIME_W = 2 * CPX_W;
  localparam integer BEAT_W = LANES * TIME_W;
  localparam integer ITEM_W = TIME_W + 1;
  localparam integer CNT_W = $clog2(CAND + 1);
  localparam integer FIFO_DEPTH = 64;
  localparam integer FIFO_AW = 6;
  localparam integer FRAC_W = 15;
  localparam integer JS_W = DVK_STEP_W + 9;
  localparam integer Q_W = FRAC_W + 4;
  localparam integer LIMIT_W = FRAC_W + 9;
  localparam integer FARROW_LAT = 11;
  localparam integer STEP_SHIFT = 6;
  localparam [CNT_W-1:0] COUNT_FULL = LANES[CNT_W-1:0];
  localparam [CNT_W-1:0] COUNT_SHORT = COUNT_FULL - 1'b1;
  localparam [CNT_W-1:0] COUNT_LONG = COUNT_FULL + 1'b1;


  // reset copy
  reg rst_reg;
  always @(posedge clk) begin
    rst_reg <= rst_n;
  end

  // input stages
  reg r1_valid_reg;
  reg r2_valid_reg;
  reg r3_valid_reg;
  reg [BEAT_W-1:0] r1_data_reg;
  reg [BEAT_W-1:0] r2_data_reg;
  reg [BEAT_W-1:0] r3_data_reg;
  reg r1_suspect_reg;
  reg r2_suspect_reg;
  reg r3_suspect_reg;

  // samples reordered by time: {Y, X} per sample
  reg [BEAT_W-1:0] by_time;
  integer i1;
  always @(*) begin
    for (i1 = 0; i1 < LANES; i1 = i1 + 1) begin
      by_time[i1*TIME_W+:CPX_W] = s_smp_data[i1*CPX_W+:CPX_W];
      by_time[i1*TIME_W+CPX_W+:CPX_W] = s_smp_data[(LANES+i1)*CPX_W+:CPX_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_reg) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= s_smp_valid;
      r2_valid_reg <= r1_valid_reg;
      r3_valid_reg <= r2_valid_reg;
    end
    r1_data_reg <= by_time;
    r2_data_reg <= r1_data_reg;
    r3_data_reg <= r2_data_reg;
    r1_suspect_reg <= s_smp_suspect;
    r2_suspect_reg <= r1_suspect_reg;
    r3_suspect_reg <= r2_suspect_reg;
  end

  // timing word FIFO
  reg [DVK_MU_W-1:0] fifo_mu_reg[0:FIFO_DEPTH-1];
  reg [DVK_STEP_W-1:0] fifo_step_reg[0:FIFO_DEPTH-1];
  reg [FIFO_AW-1:0] wr_ptr_reg;
  reg [FIFO_AW-1:0] rd_ptr_reg;
  reg [FIFO_AW:0] fifo_count_reg;

  wire fifo_empty = (fifo_count_reg == {(FIFO_AW + 1) {1'b0}});
  wire fifo_full = fifo_count_reg[FIFO_AW];
  wire pop = r3_valid_reg && !fifo_empty;
  wire push = s_tim_valid && (!fifo_full || pop);

  always @(posedge clk) begin
    if (!rst_reg) begin
      wr_ptr_reg <= {FIFO_AW{1'b0}};
      rd_ptr_reg <= {FIFO_AW{1'b0}};
      fifo_count_reg <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        fifo_count_reg <= fifo_count_reg + 1'b1;
      end else if (pop && !push) begin
        fifo_count_reg <= fifo_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_mu_reg[wr_ptr_reg]   <= s_tim_mu;
      fifo_step_reg[wr_ptr_reg] <= s_tim_step;
    end
  end

  // stage 4: word, window and history
  reg r4_valid_reg;
  reg r4_history_reg;
  reg r4_suspect_reg;
  reg [DVK_MU_W-1:0] r4_mu_reg;
  reg signed [DVK_STEP_W-1:0] r4_step_reg;
  reg [WIN*TIME_W-1:0] r4_window_reg;
  reg [HIST*TIME_W-1:0] history_reg;
  reg history_valid_reg;
  reg previous_suspect_reg;

  always @(posedge clk) begin
    if (!rst_reg) begin
      r4_valid_reg <= 1'b0;
      history_valid_reg <= 1'b0;
      previous_suspect_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg;
      if (r3_valid_reg) begin
        history_valid_reg <= 1'b1;
        previous_suspect_reg <= r3_suspect_reg;
      end else if (acq_restart) begin
        history_valid_reg <= 1'b0;
      end
    end
    if (r3_valid_reg) begin
      history_reg <= r3_data_reg[BEAT_W-1-:HIST*TIME_W];
    end
    r4_history_reg <= history_valid_reg && !acq_restart;
    r4_suspect_reg <= r3_suspect_reg || previous_suspect_reg;
    r4_window_reg <= {r3_data_reg, history_reg};
    r4_mu_reg <= fifo_empty ? {DVK_MU_W{1'b0}} : fifo_mu_reg[rd_ptr_reg];
    r4_step_reg <= fifo_empty ? {DVK_STEP_W{1'b0}} : fifo_step_reg[rd_ptr_reg];
  end

  // stage 5: lane times step
  reg r5_valid_reg;
  reg r5_history_reg;
  reg r5_suspect_reg;
  reg [DVK_MU_W-1:0] r5_mu_reg;
  reg [WIN*TIME_W-1:0] r5_window_reg;
  reg signed [JS_W-1:0] r5_js_reg[0:CAND-1];

  wire signed [JS_W-1:0] step_wide = {
    {(JS_W - DVK_STEP_W) {r4_step_reg[DVK_STEP_W-1]}}, r4_step_reg
  };

  integer i2;
  always @(posedge clk) begin
    if (!rst_reg) begin
      r5_valid_reg <= 1'b0;
    end else begin
      r5_valid_reg <= r4_valid_reg;
    end
    r5_history_reg <= r4_history_reg;
    r5_suspect_reg <= r4_suspect_reg;
    r5_mu_reg <= r4_mu_reg;
    r5_window_reg <= r4_window_reg;
    for (i2 = 0; i2 < CAND; i2 = i2 + 1) begin
      r5_js_reg[i2] <= step_wide * $signed(i2[JS_W-1:0]);
    end
  end

  // stage 6: positions
  reg r6_valid_reg;
  reg r6_history_reg;
  reg r6_suspect_reg;
  reg [WIN*TIME_W-1:0] r6_window_reg;
  reg signed [Q_W-1:0] r6_q_reg[0:CAND-1];

  wire signed [Q_W-1:0] mu_wide = {{(Q_W - DVK_MU_W) {1'b0}}, r5_mu_reg};

  integer i3;
  always @(posedge clk) begin
    if (!rst_reg) begin
      r6_valid_reg <= 1'b0;
    end else begin
      r6_valid_reg <= r5_valid_reg;
    end
    r6_history_reg <= r5_history_reg;
    r6_suspect_reg <= r5_suspect_reg;
    r6_window_reg  <= r5_window_reg;
    for (i3 = 0; i3 < CAND; i3 = i3 + 1) begin
      r6_q_reg[i3] <= mu_wide + r5_js_reg[i3][STEP_SHIFT+:Q_W];
    end
  end

  // stage 7: lane validity, count, parity and window choice
  reg r7_valid_reg;
  reg r7_suspect_reg;
  reg r7_parity_reg;
  reg [CNT_W-1:0] r7_count_reg;
  reg [CAND*4*TIME_W-1:0] r7_taps_reg;
  reg [CAND*FRAC_W-1:0] r7_frac_reg;
  reg parity_reg;

  reg [CAND-1:0] lane_valid;
  reg [CNT_W-1:0] count;
  reg [CAND*4*TIME_W-1:0] taps;
  reg signed [LIMIT_W-1:0] q_wide;
  reg signed [LIMIT_W-1:0] limit;
  reg [1:0] window_sel;

  integer i4;
  always @(*) begin
    for (i4 = 0; i4 < CAND; i4 = i4 + 1) begin
      q_wide = {{(LIMIT_W - Q_W) {r6_q_reg[i4][Q_W-1]}}, r6_q_reg[i4]};
      limit = {LANES[LIMIT_W-FRAC_W-1:0] - i4[LIMIT_W-FRAC_W-1:0], {FRAC_W{1'b0}}};
      lane_valid[i4] = q_wide < limit;
      window_sel = r6_q_reg[i4][FRAC_W+1:FRAC_W];
      case (window_sel)
        2'b11:   taps[i4*4*TIME_W+:4*TIME_W] = r6_window_reg[i4*TIME_W+:4*TIME_W];
        2'b00:   taps[i4*4*TIME_W+:4*TIME_W] = r6_window_reg[(i4+1)*TIME_W+:4*TIME_W];
        default: taps[i4*4*TIME_W+:4*TIME_W] = r6_window_reg[(i4+2)*TIME_W+:4*TIME_W];
      endcase
    end
    count = COUNT_SHORT;
    if (lane_valid[CAND-1]) begin
      count = COUNT_LONG;
    end else if (lane_valid[CAND-2]) begin
      count = COUNT_FULL;
    end
  end

  integer i5;
  always @(posedge clk) begin
    if (!rst_reg) begin
      r7_valid_reg <= 1'b0;
      parity_reg   <= 1'b0;
    end else begin
      r7_valid_reg <= r6_valid_reg && r6_history_reg;
      if (r6_valid_reg) begin
        parity_reg <= parity_reg ^ count[0];
      end
    end
    r7_parity_reg <= parity_reg;
    r7_suspect_reg <= r6_suspect_reg;
    r7_count_reg <= count;
    r7_taps_reg <= taps;
    for (i5 = 0; i5 < CAND; i5 = i5 + 1) begin
      r7_frac_reg[i5*FRAC_W+:FRAC_W] <= r6_q_reg[i5][FRAC_W-1:0];
    end
  end

  // Farrow lanes
  wire [CAND*TIME_W-1:0] interpolated;

  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < CAND; lane = lane + 1) begin : g_lane
      for (part = 0; part < 4; part = part + 1) begin : g_part
        dvk_rsm_farrow #(
            .SMP_W (DVK_SMP_W),
            .FRAC_W(FRAC_W)
        ) u_farrow (
            .clk (clk),
            .x_m1(r7_taps_reg[(lane*4+0)*TIME_W+part*DVK_SMP_W+:DVK_SMP_W]),
            .x_0 (r7_taps_reg[(lane*4+1)*TIME_W+part*DVK_SMP_W+:DVK_SMP_W]),
            .x_1 (r7_taps_reg[(lane*4+2)*TIME_W+part*DVK_SMP_W+:DVK_SMP_W]),
            .x_2 (r7_taps_reg[(lane*4+3)*TIME_W+part*DVK_SMP_W+:DVK_SMP_W]),
            .frac(r7_frac_reg[lane*FRAC_W+:FRAC_W]),
            .y   (interpolated[lane*TIME_W+part*DVK_SMP_W+:DVK_SMP_W])
        );
      end
    end
  endgenerate

  // control alongside the Farrow
  reg [FARROW_LAT-1:0] f_valid_reg;
  reg [FARROW_LAT-1:0] f_parity_reg;
  reg [FARROW_LAT-1:0] f_suspect_reg;
  reg [CNT_W-1:0] f_count_reg[0:FARROW_LAT-1];

  integer i6;
  always @(posedge clk) begin
    if (!rst_reg) begin
      f_valid_reg <= {FARROW_LAT{1'b0}};
    end else begin
      f_valid_reg <= {f_valid_reg[FARROW_LAT-2:0], r7_valid_reg};
    end
    f_parity_reg   <= {f_parity_reg[FARROW_LAT-2:0], r7_parity_reg};
    f_suspect_reg  <= {f_suspect_reg[FARROW_LAT-2:0], r7_suspect_reg};
    f_count_reg[0] <= r7_count_reg;
    for (i6 = 1; i6 < FARROW_LAT; i6 = i6 + 1) begin
      f_count_reg[i6] <= f_count_reg[i6-1];
    end
  end

  // gearbox items: suspect bit above the two polarizations
  reg [CAND*ITEM_W-1:0] items;
  integer i7;
  always @(*) begin
    for (i7 = 0; i7 < CAND; i7 = i7 + 1) begin
      items[i7*ITEM_W+:ITEM_W] = {f_suspect_reg[FARROW_LAT-1], interpolated[i7*TIME_W+:TIME_W]};
    end
  end

  wire gb_valid;
  wire [LANES*ITEM_W-1:0] gb_data;

  dvk_rsm_gearbox #(
      .SPC   (SPC),
      .ITEM_W(ITEM_W),
      .CNT_W (CNT_W)
  ) u_gearbox (
      .clk     (clk),
      .rst_n   (rst_reg),
      .flush   (acq_restart),
      .s_valid (f_valid_reg[FARROW_LAT-1]),
      .s_count (f_count_reg[FARROW_LAT-1]),
      .s_data  (items),
      .s_parity(f_parity_reg[FARROW_LAT-1]),
      .m_valid (gb_valid),
      .m_data  (gb_data),
      .overflow(gb_overflow)
  );

  // output lanes back to polarization order
  reg [2*LANES*CPX_W-1:0] pair_data;
  reg pair_suspect;
  integer i8;
  always @(*) begin
    pair_suspect = 1'b0;
    for (i8 = 0; i8 < LANES; i8 = i8 + 1) begin
      pair_data[i8*CPX_W+:CPX_W] = gb_data[i8*ITEM_W+:CPX_W];
      pair_data[(LANES+i8)*CPX_W+:CPX_W] = gb_data[i8*ITEM_W+CPX_W+:CPX_W];
      pair_suspect = pair_suspect | gb_data[i8*ITEM_W+TIME_W];
    end
  end

  assign m_pair_valid = gb_valid;
  assign m_pair_data = pair_data;
  assign m_pair_suspect = pair_suspect;

endmodule
