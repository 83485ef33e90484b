// Front end: clip counting, skew, DC removal, AGC and Gram-Schmidt per
// polarization, plus the power meter behind LOS and the suspect bit.
// Every loop register updates from a pipelined beat sum and is used by later
// beats. The drop is judged on the power of at least 32 symbols, so below P=32
// it sums several beats, and the output join holds a beat until every window
// that can show a drop of its samples has been evaluated.
module dvk_fe #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    s_adc_valid,
    s_adc_xi,
    s_adc_xq,
    s_adc_yi,
    s_adc_yq,
    cfg_skew,
    cfg_los_level,
    clip_clear,
    m_smp_valid,
    m_smp_data,
    m_smp_suspect,
    los,
    fe_settled,
    clip_cnt
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire s_adc_valid;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_xi;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_xq;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_yi;
  input wire [2 * SPC * DVK_ADC_W-1:0] s_adc_yq;
  input wire [4 * DVK_SKEW_W-1:0] cfg_skew;
  input wire [DVK_POW_W-1:0] cfg_los_level;
  input wire [4-1:0] clip_clear;
  output wire m_smp_valid;
  output wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] m_smp_data;
  output wire m_smp_suspect;
  output wire los;
  output wire fe_settled;
  output wire [4 * DVK_CNT_W-1:0] clip_cnt;

  localparam integer LANES = 2 * SPC;
  localparam integer L2 = $clog2(LANES);
  localparam integer ADC_W = DVK_ADC_W;
  localparam integer HIST = 16;
  localparam integer HIST_BEATS = (HIST + LANES - 1) / LANES;
  localparam integer WIN = HIST + LANES;
  localparam integer D_W = 14;
  // Below P=64 the loop registers carry extra low bits, so that every loop
  // keeps the time constant in symbols that it has at P=64.
  localparam integer EXTRA_W = (L2 < 7) ? 7 - L2 : 0;
  localparam integer DC_W = 21 + EXTRA_W;
  localparam integer USE_W = 16;
  localparam integer G_W = USE_W + EXTRA_W;
  localparam integer Z_W = DVK_SMP_W;
  localparam integer SQ_W = 2 * Z_W;
  localparam integer ZSUM_W = SQ_W + 1 + L2;
  localparam integer XSUM_W = ADC_W + L2;
  localparam integer RAW_SQ_W = 2 * ADC_W;
  localparam integer PSUM_W = RAW_SQ_W + L2 + 2;
  localparam integer CLIP_W = L2 + 2;
  localparam integer CSUM_W = L2 + 4;
  localparam integer V_W = 12;
  localparam integer HOLD = 96;
  localparam integer HOLD_W = 7;
  localparam integer SETTLE_W = 7 + EXTRA_W;
  localparam integer DROP_BEATS = (SPC < 32) ? 32 / SPC : 1;
  localparam integer DROP_L2 = $clog2(DROP_BEATS);
  localparam integer DROP_W = DVK_POW_W + DROP_L2;
  localparam integer AT_POWER = L2 + 5;
  localparam integer AT_EVENT = AT_POWER + ((DROP_BEATS > 1) ? 1 : 0);
  localparam integer AT_SUS = AT_EVENT + 1;
  localparam integer JOIN = (AT_SUS > 10) ? AT_SUS : 10;
  localparam integer SUS_PAD = JOIN - AT_SUS;
  localparam integer DATA_PAD = JOIN - 10;
  localparam integer BURST = 2 * SPC;
  localparam signed [G_W+2:0] GAIN_LIMIT = (32768 << EXTRA_W) - 1;
  localparam signed [G_W+2:0] C1_LIMIT = 32767 << EXTRA_W;
  localparam signed [G_W+2:0] GAIN_STEP = 128;
  localparam signed [G_W+2:0] C2_STEP = 256;
  localparam [3:0] DEBOUNCE_LAST = 4'd15;
  localparam [SETTLE_W-1:0] SETTLE_LAST = (96 << EXTRA_W) - 1;
  localparam signed [G_W-1:0] GAIN_INIT = 4096 << EXTRA_W;
  localparam signed [G_W-1:0] C2_INIT = 16384 << EXTRA_W;
  localparam signed [4:0] SKEW_MAX = 5'sd8;
  localparam [ADC_W-1:0] CODE_LOW = 8'h80;
  localparam [ADC_W-1:0] CODE_HIGH = 8'h7F;

  genvar trib;
  genvar lane;
  genvar pol;

  // reset copy
  reg rst_reg;
  always @(posedge clk) begin
    rst_reg <= rst_n;
  end

  // stage 1: input register
  reg s1_valid_reg;
  reg [4*LANES*ADC_W-1:0] s1_codes_reg;

  always @(posedge clk) begin
    if (!rst_reg) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_adc_valid;
    end
    s1_codes_reg <= {s_adc_yq, s_adc_yi, s_adc_xq, s_adc_xi};
  end

  // history fill
  reg [2:0] fill_reg;
  wire history_full = fill_reg >= HIST_BEATS[2:0];

  always @(posedge clk) begin
    if (!rst_reg || acq_restart) begin
      fill_reg <= 3'd0;
    end else if (s1_valid_reg && !history_full) begin
      fill_reg <= fill_reg + 3'd1;
    end
  end

  // stage 2 control
  reg s2_raw_valid_reg;
  reg s2_valid_reg;

  always @(posedge clk) begin
    if (!rst_reg) begin
      s2_raw_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s2_raw_valid_reg <= s1_valid_reg;
      s2_valid_reg <= s1_valid_reg && history_full && !acq_restart;
    end
  end

  // valid bits along the data path, stage 3 to 12+L2
  localparam integer VDEPTH = 12 + L2 + JOIN;
  reg [VDEPTH:3] data_valid_reg;
  reg [VDEPTH:3] raw_valid_reg;

  always @(posedge clk) begin
    if (!rst_reg) begin
      data_valid_reg <= {(VDEPTH - 2) {1'b0}};
      raw_valid_reg  <= {(VDEPTH - 2) {1'b0}};
    end else begin
      data_valid_reg <= {data_valid_reg[VDEPTH-1:3], s2_valid_reg};
      raw_valid_reg  <= {raw_valid_reg[VDEPTH-1:3], s2_raw_valid_reg};
    end
  end

  // loop registers
  reg signed [DC_W-1:0] dc_reg[0:3];
  reg signed [G_W-1:0] gain_reg[0:3];
  reg signed [G_W-1:0] c1_reg[0:1];
  reg signed [G_W-1:0] c2_reg[0:1];

  // per-tributary pipeline
  wire [4*LANES*Z_W-1:0] z_all;
  wire [4*XSUM_W-1:0] x_sum;
  wire [4*ZSUM_W-1:0] z_sum;
  wire [4*CLIP_W-1:0] clip_sum;
  wire [4*LANES*(RAW_SQ_W+1)-1:0] raw_squares;

  generate
    for (trib = 0; trib < 4; trib = trib + 1) begin : g_trib
      reg [HIST*ADC_W-1:0] history_reg;
      wire [WIN*ADC_W-1:0] window = {s1_codes_reg[trib*LANES*ADC_W+:LANES*ADC_W], history_reg};
      wire signed [4:0] skew_raw = cfg_skew[trib*DVK_SKEW_W+:DVK_SKEW_W];
      wire signed [4:0] skew = (skew_raw > SKEW_MAX) ? SKEW_MAX : (skew_raw < -SKEW_MAX) ? -SKEW_MAX : skew_raw;
      wire [4:0] start = skew + 5'd8;
      reg [LANES*ADC_W-1:0] x_reg;
      reg [LANES*2-1:0] clip_flag_reg;
      reg [LANES*(RAW_SQ_W+1)-1:0] raw_sq_reg;
      reg [LANES*D_W-1:0] d_reg;
      reg [LANES*32-1:0] gain_prod_reg;
      reg [LANES*Z_W-1:0] z_reg;
      reg [LANES*(SQ_W+1)-1:0] z_sq_reg;

      always @(posedge clk) begin
        if (s1_valid_reg) begin
          history_reg <= window[LANES*ADC_W+:HIST*ADC_W];
        end
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [31:0] pick = lane + {27'd0, start};
        wire [ADC_W-1:0] raw_code = s1_codes_reg[(trib*LANES+lane)*ADC_W+:ADC_W];
        wire signed [ADC_W-1:0] raw = raw_code;
        wire signed [ADC_W-1:0] x = x_reg[lane*ADC_W+:ADC_W];
        wire signed [D_W-1:0] x_scaled = {{(D_W - ADC_W - 4) {x[ADC_W-1]}}, x, 4'd0};
        wire signed [DC_W-1:0] dc_now = dc_reg[trib];
        wire signed [D_W-1:0] dc_part = {dc_now[DC_W-1], dc_now[DC_W-1:8+EXTRA_W]};
        wire signed [D_W-1:0] d = d_reg[lane*D_W+:D_W];
        wire signed [31:0] d_wide = {{(32 - D_W) {d[D_W-1]}}, d};
        wire signed [USE_W-1:0] g_now = gain_reg[trib][G_W-1:EXTRA_W];
        wire signed [31:0] g_wide = {{(32 - USE_W) {g_now[USE_W-1]}}, g_now};
        wire [Z_W-1:0] z_next;
        wire signed [Z_W-1:0] z = z_reg[lane*Z_W+:Z_W];
        wire signed [SQ_W-1:0] z_sq = z * z;
        wire signed [RAW_SQ_W-1:0] raw_sq = raw * raw;

        always @(posedge clk) begin
          x_reg[lane*ADC_W+:ADC_W] <= window[pick*ADC_W+:ADC_W];
          clip_flag_reg[lane*2+:2] <= {1'b0, (raw_code == CODE_LOW) || (raw_code == CODE_HIGH)};
          raw_sq_reg[lane*(RAW_SQ_W+1)+:RAW_SQ_W+1] <= {1'b0, raw_sq};
          d_reg[lane*D_W+:D_W] <= x_scaled - dc_part;
          gain_prod_reg[lane*32+:32] <= d_wide * g_wide;
          z_reg[lane*Z_W+:Z_W] <= z_next;
          z_sq_reg[lane*(SQ_W+1)+:SQ_W+1] <= {1'b0, z_sq};
        end

        dvk_rnd_sat #(
            .IN_W (32),
            .SHIFT(16),
            .OUT_W(Z_W)
        ) u_gain_round (
            .din (gain_prod_reg[lane*32+:32]),
            .dout(z_next)
        );
      end

      assign z_all[trib*LANES*Z_W+:LANES*Z_W] = z_reg;
      assign raw_squares[trib*LANES*(RAW_SQ_W+1)+:LANES*(RAW_SQ_W+1)] = raw_sq_reg;

      dvk_fe_tree #(
          .COUNT(LANES),
          .IN_W (ADC_W),
          .OUT_W(XSUM_W)
      ) u_x_tree (
          .clk  (clk),
          .terms(x_reg),
          .sum  (x_sum[trib*XSUM_W+:XSUM_W])
      );

      dvk_fe_tree #(
          .COUNT(LANES),
          .IN_W (2),
          .OUT_W(CLIP_W)
      ) u_clip_tree (
          .clk  (clk),
          .terms(clip_flag_reg),
          .sum  (clip_sum[trib*CLIP_W+:CLIP_W])
      );

      dvk_fe_tree #(
          .COUNT(LANES),
          .IN_W (SQ_W + 1),
          .OUT_W(ZSUM_W)
      ) u_z_tree (
          .clk  (clk),
          .terms(z_sq_reg),
          .sum  (z_sum[trib*ZSUM_W+:ZSUM_W])
      );
    end
  endgenerate

  reg signed [DC_W-1:0] dc_next[0:3];
  reg signed [G_W+2:0] gain_sum;
  reg signed [G_W-1:0] gain_next[0:3];
  reg signed [XSUM_W-1:0] x_total;
  reg signed [DC_W-1:0] dc_mean;
  // Means and loop gains drop the low bits of the sums.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ZSUM_W-1:0] z_total;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [G_W+2:0] z_mean;

  // DC and gain loops
  integer i1;
  always @(posedge clk) begin
    for (i1 = 0; i1 < 4; i1 = i1 + 1) begin
      if (!rst_reg || acq_restart) begin
        dc_reg[i1]   <= {DC_W{1'b0}};
        gain_reg[i1] <= GAIN_INIT;
      end else begin
        if (data_valid_reg[2+L2]) begin
          dc_reg[i1] <= dc_next[i1];
        end
        if (data_valid_reg[6+L2]) begin
          gain_reg[i1] <= gain_next[i1];
        end
      end
    end
  end

  integer i2;
  always @(*) begin
    for (i2 = 0; i2 < 4; i2 = i2 + 1) begin
      x_total = x_sum[i2*XSUM_W+:XSUM_W];
      dc_mean = {{(DC_W - XSUM_W - 12 + L2) {x_total[XSUM_W-1]}}, x_total, {(12 - L2) {1'b0}}};
      dc_next[i2] = dc_reg[i2] - (dc_reg[i2] >>> (4 + EXTRA_W)) + (dc_mean >>> 4);
      z_total = z_sum[i2*ZSUM_W+:ZSUM_W];
      z_mean = {{(3 + EXTRA_W) {1'b0}}, z_total[ZSUM_W-1:L2+5]};
      gain_sum = {{3{gain_reg[i2][G_W-1]}}, gain_reg[i2]} + GAIN_STEP - z_mean;
      if (gain_sum < 0) begin
        gain_next[i2] = {G_W{1'b0}};
      end else if (gain_sum > GAIN_LIMIT) begin
        gain_next[i2] = GAIN_LIMIT[G_W-1:0];
      end else begin
        gain_next[i2] = gain_sum[G_W-1:0];
      end
    end
  end

  // Gram-Schmidt per polarization
  wire [2*LANES*2*Z_W-1:0] gs_out;
  wire [2*ZSUM_W-1:0] iq_sum;
  wire [2*ZSUM_W-1:0] qq_sum;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      reg [LANES*Z_W-1:0] i6_reg;
      reg [LANES*Z_W-1:0] i7_reg;
      reg [LANES*Z_W-1:0] i8_reg;
      reg [LANES*Z_W-1:0] i9_reg;
      reg [LANES*Z_W-1:0] i10_reg;
      reg [LANES*Z_W-1:0] q6_reg;
      reg [LANES*26-1:0] c1_prod_reg;
      reg [LANES*28-1:0] v14_reg;
      reg [LANES*V_W-1:0] v_reg;
      reg [LANES*28-1:0] c2_prod_reg;
      reg [LANES*Z_W-1:0] q10_reg;
      reg [LANES*(SQ_W+1)-1:0] iq_reg;
      reg [LANES*(SQ_W+1)-1:0] qq_reg;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire signed [Z_W-1:0] z_i = z_all[((2*pol)*LANES+lane)*Z_W+:Z_W];
        wire signed [Z_W-1:0] z_q = z_all[((2*pol+1)*LANES+lane)*Z_W+:Z_W];
        wire signed [25:0] c1_wide = {{10{c1_reg[pol][G_W-1]}}, c1_reg[pol][G_W-1:EXTRA_W]};
        wire signed [25:0] zi_wide = {{(26 - Z_W) {z_i[Z_W-1]}}, z_i};
        wire signed [Z_W-1:0] q6 = q6_reg[lane*Z_W+:Z_W];
        wire signed [27:0] q6_scaled = {{(14 - Z_W) {q6[Z_W-1]}}, q6, 14'd0};
        wire signed [25:0] c1_prod = c1_prod_reg[lane*26+:26];
        wire signed [27:0] c1_prod_wide = {{2{c1_prod[25]}}, c1_prod};
        wire [V_W-1:0] v_next;
        wire signed [V_W-1:0] v = v_reg[lane*V_W+:V_W];
        wire signed [27:0] v_wide = {{(28 - V_W) {v[V_W-1]}}, v};
        wire signed [27:0] c2_wide = {{12{c2_reg[pol][G_W-1]}}, c2_reg[pol][G_W-1:EXTRA_W]};
        wire [Z_W-1:0] q_next;
        wire signed [Z_W-1:0] i_out = i10_reg[lane*Z_W+:Z_W];
        wire signed [Z_W-1:0] q_out = q10_reg[lane*Z_W+:Z_W];
        wire signed [SQ_W-1:0] iq = i_out * q_out;
        wire signed [SQ_W-1:0] qq = q_out * q_out;

        always @(posedge clk) begin
          i6_reg[lane*Z_W+:Z_W] <= z_i;
          q6_reg[lane*Z_W+:Z_W] <= z_q;
          c1_prod_reg[lane*26+:26] <= c1_wide * zi_wide;
          v14_reg[lane*28+:28] <= q6_scaled - c1_prod_wide;
          v_reg[lane*V_W+:V_W] <= v_next;
          c2_prod_reg[lane*28+:28] <= c2_wide * v_wide;
          q10_reg[lane*Z_W+:Z_W] <= q_next;
          iq_reg[lane*(SQ_W+1)+:SQ_W+1] <= {iq[SQ_W-1], iq};
          qq_reg[lane*(SQ_W+1)+:SQ_W+1] <= {1'b0, qq};
        end

        dvk_rnd_sat #(
            .IN_W (28),
            .SHIFT(14),
            .OUT_W(V_W)
        ) u_v_round (
            .din (v14_reg[lane*28+:28]),
            .dout(v_next)
        );

        dvk_rnd_sat #(
            .IN_W (28),
            .SHIFT(14),
            .OUT_W(Z_W)
        ) u_q_round (
            .din (c2_prod_reg[lane*28+:28]),
            .dout(q_next)
        );

        assign gs_out[((pol*LANES)+lane)*2*Z_W+:2*Z_W] = {q_out, i_out};
      end

      always @(posedge clk) begin
        i7_reg  <= i6_reg;
        i8_reg  <= i7_reg;
        i9_reg  <= i8_reg;
        i10_reg <= i9_reg;
      end

      dvk_fe_tree #(
          .COUNT(LANES),
          .IN_W (SQ_W + 1),
          .OUT_W(ZSUM_W)
      ) u_iq_tree (
          .clk  (clk),
          .terms(iq_reg),
          .sum  (iq_sum[pol*ZSUM_W+:ZSUM_W])
      );

      dvk_fe_tree #(
          .COUNT(LANES),
          .IN_W (SQ_W + 1),
          .OUT_W(ZSUM_W)
      ) u_qq_tree (
          .clk  (clk),
          .terms(qq_reg),
          .sum  (qq_sum[pol*ZSUM_W+:ZSUM_W])
      );
    end
  endgenerate

  // Gram-Schmidt coefficient loops
  reg signed [G_W+2:0] c1_sum[0:1];
  reg signed [G_W+2:0] c2_sum[0:1];
  reg signed [ZSUM_W-1:0] iq_total;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ZSUM_W-1:0] c1_step;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ZSUM_W-1:0] qq_total;
  /* verilator lint_on UNUSEDSIGNAL */

  integer i3;
  always @(*) begin
    for (i3 = 0; i3 < 2; i3 = i3 + 1) begin
      iq_total = iq_sum[i3*ZSUM_W+:ZSUM_W];
      qq_total = qq_sum[i3*ZSUM_W+:ZSUM_W];
      c1_step = iq_total >>> (L2 + 3);
      c1_sum[i3] = $signed({{3{c1_reg[i3][G_W-1]}}, c1_reg[i3]}) + c1_step[G_W+2:0];
      c2_sum[i3] = {{3{c2_reg[i3][G_W-1]}}, c2_reg[i3]} + C2_STEP - {{(2 + EXTRA_W) {1'b0}}, qq_total[ZSUM_W-1:L2+4]};
    end
  end

  integer i4;
  always @(posedge clk) begin
    for (i4 = 0; i4 < 2; i4 = i4 + 1) begin
      if (!rst_reg || acq_restart) begin
        c1_reg[i4] <= {G_W{1'b0}};
        c2_reg[i4] <= C2_INIT;
      end else if (data_valid_reg[11+L2]) begin
        if (c1_sum[i4] > C1_LIMIT) begin
          c1_reg[i4] <= C1_LIMIT[G_W-1:0];
        end else if (c1_sum[i4] < -C1_LIMIT) begin
          c1_reg[i4] <= -C1_LIMIT[G_W-1:0];
        end else begin
          c1_reg[i4] <= c1_sum[i4][G_W-1:0];
        end
        if (c2_sum[i4] < 0) begin
          c2_reg[i4] <= {G_W{1'b0}};
        end else if (c2_sum[i4] > GAIN_LIMIT) begin
          c2_reg[i4] <= GAIN_LIMIT[G_W-1:0];
        end else begin
          c2_reg[i4] <= c2_sum[i4][G_W-1:0];
        end
      end
    end
  end

  // clip counters
  reg [DVK_CNT_W-1:0] clip_count_reg[0:3];
  reg [DVK_CNT_W:0] clip_add[0:3];

  integer i5;
  always @(*) begin
    for (i5 = 0; i5 < 4; i5 = i5 + 1) begin
      clip_add[i5] = {1'b0, clip_count_reg[i5]} + {{(DVK_CNT_W + 1 - CLIP_W) {1'b0}}, clip_sum[i5*CLIP_W+:CLIP_W]};
    end
  end

  integer i6;
  always @(posedge clk) begin
    for (i6 = 0; i6 < 4; i6 = i6 + 1) begin
      if (!rst_reg) begin
        clip_count_reg[i6] <= {DVK_CNT_W{1'b0}};
      end else if (clip_clear[i6]) begin
        clip_count_reg[i6] <= raw_valid_reg[2+L2] ?
            {{(DVK_CNT_W - CLIP_W) {1'b0}}, clip_sum[i6*CLIP_W+:CLIP_W]} : {DVK_CNT_W{1'b0}};
      end else if (raw_valid_reg[2+L2]) begin
        clip_count_reg[i6] <= clip_add[i6][DVK_CNT_W] ? {DVK_CNT_W{1'b1}} : clip_add[i6][DVK_CNT_W-1:0];
      end
    end
  end

  // power and clip totals over the four tributaries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PSUM_W:0] power_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [CSUM_W-1:0] clip_pair_reg  [0:1];
  reg  [CSUM_W-1:0] clip_total_reg;

  dvk_fe_tree #(
      .COUNT(4 * LANES),
      .IN_W (RAW_SQ_W + 1),
      .OUT_W(PSUM_W + 1)
  ) u_power_tree (
      .clk  (clk),
      .terms(raw_squares),
      .sum  (power_sum)
  );

  always @(posedge clk) begin
    clip_pair_reg[0] <= {2'b00, clip_sum[0+:CLIP_W]} + {2'b00, clip_sum[CLIP_W+:CLIP_W]};
    clip_pair_reg[1] <= {2'b00, clip_sum[2*CLIP_W+:CLIP_W]} + {2'b00, clip_sum[3*CLIP_W+:CLIP_W]};
    clip_total_reg   <= clip_pair_reg[0] + clip_pair_reg[1];
  end

  // beat power
  reg [DVK_POW_W-1:0] pw_reg;
  reg burst_reg;
  wire [PSUM_W-L2:0] pw_full = power_sum[PSUM_W:L2];
  wire [DVK_POW_W-1:0] pw_now = (|pw_full[PSUM_W-L2:DVK_POW_W]) ? {DVK_POW_W{1'b1}} : pw_full[DVK_POW_W-1:0];

  always @(posedge clk) begin
    pw_reg <= pw_now;
    burst_reg <= clip_total_reg > BURST[CSUM_W-1:0];
  end

  // drop window
  wire [DROP_W-1:0] event_window;
  wire [DVK_POW_W-1:0] event_pw;
  wire event_burst;

  generate
    if (DROP_BEATS > 1) begin : g_window
      // prefix_reg[k] holds the power of the last k beats that left stage
      // AT_POWER, so each sum takes one add per beat.
      reg [DROP_W-1:0] prefix_reg[1:DROP_BEATS-1];
      reg [DROP_W-1:0] window_reg;
      reg [DVK_POW_W-1:0] pw_late_reg;
      reg burst_late_reg;
      wire [DROP_W-1:0] pw_wide = {{DROP_L2{1'b0}}, pw_reg};
      integer k;

      always @(posedge clk) begin
        window_reg <= pw_wide + prefix_reg[DROP_BEATS-1];
        pw_late_reg <= pw_reg;
        burst_late_reg <= burst_reg;
        if (!rst_reg) begin
          for (k = 1; k < DROP_BEATS; k = k + 1) begin
            prefix_reg[k] <= {DROP_W{1'b0}};
          end
        end else if (raw_valid_reg[AT_POWER]) begin
          prefix_reg[1] <= pw_wide;
          for (k = 2; k < DROP_BEATS; k = k + 1) begin
            prefix_reg[k] <= prefix_reg[k-1] + pw_wide;
          end
        end
      end

      assign event_window = window_reg;
      assign event_pw = pw_late_reg;
      assign event_burst = burst_late_reg;
    end else begin : g_single
      assign event_window = pw_reg;
      assign event_pw = pw_reg;
      assign event_burst = burst_reg;
    end
  endgenerate

  // events, meter and suspect flag
  reg [DVK_POW_W-1:0] meter_reg;
  reg [HOLD_W-1:0] hold_reg;
  reg sus_reg;
  wire [DROP_W+1:0] meter_wide = {{(DROP_L2 + 2) {1'b0}}, meter_reg};
  wire [DROP_W+1:0] meter_scaled = meter_wide << DROP_L2;

  // The events are evaluated combinationally in stage AT_EVENT, because a
  // registered event would compare the drop with a meter one beat older.
  wire event_now = ({event_window, 2'b00} < meter_scaled) || (event_pw < cfg_los_level) || event_burst;

  always @(posedge clk) begin
    sus_reg <= event_now || (hold_reg != {HOLD_W{1'b0}});
    if (!rst_reg) begin
      meter_reg <= {DVK_POW_W{1'b0}};
      hold_reg  <= HOLD[HOLD_W-1:0];
    end else begin
      if (raw_valid_reg[AT_EVENT]) begin
        meter_reg <= meter_reg - (meter_reg >> 3) + (event_pw >> 3);
      end
      if (acq_restart) begin
        hold_reg <= HOLD[HOLD_W-1:0];
      end else if (raw_valid_reg[AT_EVENT]) begin
        if (event_now) begin
          hold_reg <= HOLD[HOLD_W-1:0];
        end else if (hold_reg != {HOLD_W{1'b0}}) begin
          hold_reg <= hold_reg - 1'b1;
        end
      end
    end
  end

  // loss of signal and settling
  reg los_reg;
  reg [3:0] debounce_reg;
  reg settled_reg;
  reg [SETTLE_W-1:0] settle_count_reg;

  wire los_disagree = (meter_reg < cfg_los_level) != los_reg;
  wire los_flip = raw_valid_reg[AT_SUS] && los_disagree && (debounce_reg == DEBOUNCE_LAST);
  wire los_next = los_flip ? !los_reg : los_reg;

  always @(posedge clk) begin
    if (!rst_reg) begin
      los_reg <= 1'b1;
      debounce_reg <= 4'd0;
    end else if (raw_valid_reg[AT_SUS]) begin
      los_reg <= los_next;
      if (los_disagree && !los_flip) begin
        debounce_reg <= debounce_reg + 4'd1;
      end else begin
        debounce_reg <= 4'd0;
      end
    end

    // A beat counts towards settling only when LOS was clear before and after it.
    if (!rst_reg || acq_restart || los_next) begin
      settled_reg <= 1'b0;
      settle_count_reg <= {SETTLE_W{1'b0}};
    end else if (raw_valid_reg[AT_SUS] && !los_reg && !settled_reg) begin
      if (settle_count_reg == SETTLE_LAST) begin
        settled_reg <= 1'b1;
      end
      settle_count_reg <= settle_count_reg + 1'b1;
    end
  end

  // align the flag and the data at the join
  reg sus_pad_reg[0:SUS_PAD];
  reg [2*LANES*2*Z_W-1:0] data_pad_reg[0:DATA_PAD];

  integer i7;
  always @(posedge clk) begin
    sus_pad_reg[0]  <= sus_reg;
    data_pad_reg[0] <= gs_out;
    for (i7 = 1; i7 <= SUS_PAD; i7 = i7 + 1) begin
      sus_pad_reg[i7] <= sus_pad_reg[i7-1];
    end
    for (i7 = 1; i7 <= DATA_PAD; i7 = i7 + 1) begin
      data_pad_reg[i7] <= data_pad_reg[i7-1];
    end
  end

  // join: release a beat once every drop window over its samples is known
  localparam integer SUS_HIST = HIST_BEATS + DROP_BEATS;
  reg held_valid_reg[0:DROP_BEATS-1];
  reg [2*LANES*2*Z_W-1:0] held_data_reg[0:DROP_BEATS-1];
  reg [SUS_HIST-1:0] sus_hist_reg;
  reg out_valid_reg;
  reg [2*LANES*2*Z_W-1:0] out_data_reg;
  reg out_suspect_reg;
  wire join_raw = raw_valid_reg[JOIN+1];
  wire join_data = data_valid_reg[JOIN+1];
  wire join_sus = sus_pad_reg[SUS_PAD];

  integer i8;
  always @(posedge clk) begin
    if (!rst_reg) begin
      for (i8 = 0; i8 < DROP_BEATS; i8 = i8 + 1) begin
        held_valid_reg[i8] <= 1'b0;
      end
      sus_hist_reg  <= {SUS_HIST{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= join_raw && held_valid_reg[DROP_BEATS-1];
      if (join_raw) begin
        held_valid_reg[0] <= join_data;
        for (i8 = 1; i8 < DROP_BEATS; i8 = i8 + 1) begin
          held_valid_reg[i8] <= held_valid_reg[i8-1];
        end
        sus_hist_reg <= {sus_hist_reg[SUS_HIST-2:0], join_sus};
      end
    end
    out_suspect_reg <= join_sus || (|sus_hist_reg);
    out_data_reg <= held_data_reg[DROP_BEATS-1];
    if (join_raw) begin
      held_data_reg[0] <= data_pad_reg[DATA_PAD];
      for (i8 = 1; i8 < DROP_BEATS; i8 = i8 + 1) begin
        held_data_reg[i8] <= held_data_reg[i8-1];
      end
    end
  end

  assign m_smp_valid = out_valid_reg;
  assign m_smp_data = out_data_reg;
  assign m_smp_suspect = out_suspect_reg;
  assign los = los_reg;
  assign fe_settled = settled_reg;
  assign clip_cnt = {clip_count_reg[3], clip_count_reg[2], clip_count_reg[1], clip_count_reg[0]};

endmodule
