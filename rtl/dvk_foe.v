// Frequency offset estimation and derotation. A fourth-power coarse estimate
// loads the frequency word in FO_COARSE, and from EQ_RDE on a second-order
// loop on the CPR's residual phase trims it. A phase ramp built from the word
// runs four valid beats ahead of the data, so each symbol only meets one
// complex multiply here.
module dvk_foe #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_foe_len,
    s_sym_valid,
    s_sym_data,
    s_sym_beat,
    s_sym_suspect,
    s_res_valid,
    s_res_phase,
    s_fcorr_valid,
    s_fcorr_sign,
    m_sym_valid,
    m_sym_data,
    m_sym_beat,
    m_sym_suspect,
    m_sym_phasor,
    fo_est,
    fo_done
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [4-1:0] cfg_foe_len;
  input wire s_sym_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_sym_suspect;
  input wire s_res_valid;
  input wire [DVK_RES_W-1:0] s_res_phase;
  input wire s_fcorr_valid;
  input wire s_fcorr_sign;
  output wire m_sym_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_sym_data;
  output wire [DVK_BEAT_W-1:0] m_sym_beat;
  output wire m_sym_suspect;
  output wire [GRAD_LANES * 2 * DVK_PHS_W-1:0] m_sym_phasor;
  output wire [DVK_FO_W-1:0] fo_est;
  output wire fo_done;

  localparam integer LOG_P = $clog2(SPC);
  localparam integer PHASE_W = DVK_FO_W;
  localparam integer LOOP_W = 32;
  localparam integer LOOP_FRAC = LOOP_W - DVK_FO_W;
  localparam integer LAT = 2;
  localparam integer PHS_BUS_W = GRAD_LANES * 2 * DVK_PHS_W;
  localparam [LOOP_W-1:0] QUARTER_RS = 1 << (LOOP_W - 2);
  localparam integer TREND_SHIFT = 10;
  localparam integer TREND_LIMIT_BIT = 13;
  localparam [DVK_RES_W-1:0] TREND_LIMIT = 1 << TREND_LIMIT_BIT;

  // local reset
  reg rst_n_reg;
  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end
  wire init = !rst_n_reg || acq_restart;

  // loop registers
  // The frequency word is kept as a sum and a carry word, so that the
  // residual, its trend and the word itself meet in carry-save adders and no
  // carry chain follows the trend's subtraction. The carry-propagate add sits
  // on the way out, in front of fo_est and the ramp register.
  reg [LOOP_W-1:0] freq_sum_reg;
  reg [LOOP_W-1:0] freq_carry_reg;
  reg [PHASE_W-1:0] phase_ofs_reg;
  reg [DVK_RES_W-1:0] res_last_reg;
  reg res_seen_reg;
  wire coarse_load;
  wire [DVK_FO_W-1:0] coarse_freq;
  wire fine_en = (seq_state == DVK_ST_EQ_RDE) || (seq_state == DVK_ST_FRAME) ||
      (seq_state == DVK_ST_EQ_DD) || (seq_state == DVK_ST_LOCKED);
  wire signed [LOOP_W-1:0] res_ext = {
    {(LOOP_W - DVK_RES_W) {s_res_phase[DVK_RES_W-1]}}, s_res_phase
  };
  wire signed [LOOP_W-1:0] res_scaled = res_ext <<< 2;
  wire signed [LOOP_W-1:0] freq_step = res_scaled >>> LOG_P;
  wire [PHASE_W-1:0] phase_kick = {
    {(PHASE_W - DVK_RES_W + 2) {s_res_phase[DVK_RES_W-1]}}, s_res_phase[DVK_RES_W-1:2]
  };

  // Trend of the residual. Because 2^10 is a multiple of P, the floor of
  // (4e + 1024d) / P splits into the phase step and an exact trend step.
  wire [DVK_RES_W-1:0] trend = s_res_phase - res_last_reg;
  wire trend_small = (trend[DVK_RES_W-1:TREND_LIMIT_BIT] == {(DVK_RES_W - TREND_LIMIT_BIT) {1'b0}}) ||
      (trend[DVK_RES_W-1:TREND_LIMIT_BIT] == {(DVK_RES_W - TREND_LIMIT_BIT) {1'b1}}) ||
      (trend == TREND_LIMIT);
  wire trend_use = res_seen_reg && trend_small;
  wire [LOOP_W-1:0] trend_ext = {{(LOOP_W - DVK_RES_W) {trend[DVK_RES_W-1]}}, trend};
  wire [LOOP_W-1:0] trend_step = trend_use ? (trend_ext << (TREND_SHIFT - LOG_P)) : {LOOP_W{1'b0}};

  // addends: correction, or residual and trend
  wire [LOOP_W-1:0] addend_a = s_fcorr_valid ? (s_fcorr_sign ? -QUARTER_RS : QUARTER_RS) : freq_step;
  wire [LOOP_W-1:0] addend_b = s_fcorr_valid ? {LOOP_W{1'b0}} : trend_step;

  // two 3:2 levels
  wire [LOOP_W-1:0] level1_sum = freq_sum_reg ^ freq_carry_reg ^ addend_a;
  wire [LOOP_W-1:0] level1_carry = {
    (freq_sum_reg[LOOP_W-2:0] & freq_carry_reg[LOOP_W-2:0]) |
        (freq_sum_reg[LOOP_W-2:0] & addend_a[LOOP_W-2:0]) |
        (freq_carry_reg[LOOP_W-2:0] & addend_a[LOOP_W-2:0]),
    1'b0
  };
  wire [LOOP_W-1:0] level2_sum = level1_sum ^ level1_carry ^ addend_b;
  wire [LOOP_W-1:0] level2_carry = {
    (level1_sum[LOOP_W-2:0] & level1_carry[LOOP_W-2:0]) |
        (level1_sum[LOOP_W-2:0] & addend_b[LOOP_W-2:0]) |
        (level1_carry[LOOP_W-2:0] & addend_b[LOOP_W-2:0]),
    1'b0
  };

  always @(posedge clk) begin
    if (init) begin
      freq_sum_reg   <= {LOOP_W{1'b0}};
      freq_carry_reg <= {LOOP_W{1'b0}};
      phase_ofs_reg  <= {PHASE_W{1'b0}};
    end else if (coarse_load) begin
      freq_sum_reg   <= {coarse_freq, {LOOP_FRAC{1'b0}}};
      freq_carry_reg <= {LOOP_W{1'b0}};
    end else if (s_fcorr_valid || (s_res_valid && fine_en)) begin
      freq_sum_reg   <= level2_sum;
      freq_carry_reg <= level2_carry;
      if (!s_fcorr_valid) begin
        phase_ofs_reg <= phase_ofs_reg + phase_kick;
      end
    end
  end

  // the previous residual word, also one that lost to a load or correction
  always @(posedge clk) begin
    if (init || !fine_en) begin
      res_seen_reg <= 1'b0;
    end else if (s_res_valid) begin
      res_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_res_valid && fine_en) begin
      res_last_reg <= s_res_phase;
    end
  end

  // the low bits of the word are fractions of an fo_est step
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOOP_W-1:0] freq_word = freq_sum_reg + freq_carry_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fo_est = freq_word[LOOP_W-1:LOOP_FRAC];

  // ramp stages 0 and 1
  reg [PHASE_W-1:0] nco_phase_reg;
  reg [PHASE_W-1:0] nco_freq_reg;
  reg [PHASE_W-1:0] nco_ofs_reg;
  reg [PHASE_W-1:0] ramp_base_reg;

  always @(posedge clk) begin
    if (init) begin
      nco_phase_reg <= {PHASE_W{1'b0}};
      nco_freq_reg  <= {PHASE_W{1'b0}};
      nco_ofs_reg   <= {PHASE_W{1'b0}};
      ramp_base_reg <= {PHASE_W{1'b0}};
    end else if (s_sym_valid) begin
      nco_phase_reg <= nco_phase_reg + (nco_freq_reg << LOG_P);
      nco_freq_reg  <= fo_est;
      nco_ofs_reg   <= phase_ofs_reg;
      ramp_base_reg <= nco_phase_reg + nco_ofs_reg;
    end
  end

  // ramp stages 2 and 3 and derotation, per lane
  wire [2*DVK_PHS_W-1:0] phasor_w[0:SPC-1];
  wire [PHS_BUS_W-1:0] grad_phasor;

  genvar lane;
  genvar pol;
  generate
    for (lane = 0; lane < SPC; lane = lane + 1) begin : g_lane
      dvk_foe_ramp_lane #(
          .LANE   (lane),
          .PHASE_W(PHASE_W),
          .PHS_W  (DVK_PHS_W),
          .PHS_ONE(DVK_PHS_ONE)
      ) u_ramp (
          .clk      (clk),
          .init     (init),
          .advance  (s_sym_valid),
          .nco_freq (nco_freq_reg),
          .ramp_base(ramp_base_reg),
          .phasor   (phasor_w[lane])
      );

      for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
        localparam integer IDX = pol * SPC + lane;
        dvk_foe_lane #(
            .SYM_W (DVK_SYM_W),
            .PHS_W (DVK_PHS_W),
            .FRAC_W(10)
        ) u_lane (
            .clk    (clk),
            .sym_in (s_sym_data[IDX*2*DVK_SYM_W+:2*DVK_SYM_W]),
            .phasor (phasor_w[lane]),
            .sym_out(m_sym_data[IDX*2*DVK_SYM_W+:2*DVK_SYM_W])
        );
      end

      if (lane < GRAD_LANES) begin : g_grad
        assign grad_phasor[lane*2*DVK_PHS_W+:2*DVK_PHS_W] = phasor_w[lane];
      end
    end
  endgenerate

  // side channels, aligned with the multiply
  reg [LAT-1:0] valid_pipe_reg;
  reg [DVK_BEAT_W-1:0] beat_pipe_reg[0:LAT-1];
  reg [LAT-1:0] suspect_pipe_reg;
  reg [PHS_BUS_W-1:0] phasor_pipe_reg[0:LAT-1];
  integer stage;

  always @(posedge clk) begin
    if (init) begin
      valid_pipe_reg <= {LAT{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LAT-2:0], s_sym_valid};
    end
  end

  always @(posedge clk) begin
    beat_pipe_reg[0]   <= s_sym_beat;
    phasor_pipe_reg[0] <= grad_phasor;
    suspect_pipe_reg   <= {suspect_pipe_reg[LAT-2:0], s_sym_suspect};
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      beat_pipe_reg[stage]   <= beat_pipe_reg[stage-1];
      phasor_pipe_reg[stage] <= phasor_pipe_reg[stage-1];
    end
  end

  assign m_sym_valid = valid_pipe_reg[LAT-1];
  assign m_sym_beat = beat_pipe_reg[LAT-1];
  assign m_sym_suspect = suspect_pipe_reg[LAT-1];
  assign m_sym_phasor = phasor_pipe_reg[LAT-1];

  // coarse estimate
  dvk_foe_coarse #(
      .SPC      (SPC),
      .SYM_W    (DVK_SYM_W),
      .FO_W     (DVK_FO_W),
      .ST_W     (DVK_ST_W),
      .ST_COARSE(DVK_ST_FO_COARSE)
  ) u_coarse (
      .clk       (clk),
      .init      (init),
      .seq_state (seq_state),
      .cfg_len   (cfg_foe_len),
      .s_valid   (s_sym_valid),
      .s_data    (s_sym_data),
      .s_suspect (s_sym_suspect),
      .load_valid(coarse_load),
      .load_freq (coarse_freq),
      .done      (fo_done)
  );

endmodule
