// Shadow and active configuration of the control unit. A write lands in the
// shadow, COMMIT copies every shadow but MODE, CD_CTRL and PA_LEN into the
// active set, and ACQ_START copies all of them. Reads return the shadow.
module dvk_ctl_cfg #(
    parameter integer SPC = 8,
    parameter integer NFFT = 32,
    parameter integer QAM64_EN = 1,
    parameter integer TIME_W = 20
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                write,
    input  wire [        31:0] wdata,
    input  wire                start,
    input  wire                commit,
    input  wire                hit_mode,
    input  wire                hit_cd_ctrl,
    input  wire                hit_cd_span,
    input  wire                hit_skew,
    input  wire                hit_los_level,
    input  wire                hit_tone_thr,
    input  wire                hit_foe_len,
    input  wire                hit_pa_len,
    input  wire                hit_rde_dwell,
    input  wire                hit_dd_dwell,
    input  wire                hit_eq_ctrl,
    input  wire                hit_dq_thr,
    input  wire                hit_dq_win,
    input  wire                hit_cpr_ctrl,
    input  wire [         7:0] hit_timeout,
    output wire [        31:0] read_word,
    output wire [         1:0] act_mod,
    output wire                act_pilots,
    output wire [         1:0] act_cd_mode,
    output wire [         7:0] act_cd_range,
    output wire                act_recentre_en,
    output wire                act_reseed_en,
    output wire                act_track_en,
    output wire [        11:0] act_cd_span,
    output wire [        19:0] act_skew,
    output wire [        15:0] act_los_level,
    output wire [        15:0] act_tone_thr,
    output wire [         3:0] act_foe_len,
    output wire [         3:0] act_pa_len,
    output wire [8*TIME_W-1:0] act_timeouts,
    output wire [  TIME_W-1:0] act_rde_dwell,
    output wire [  TIME_W-1:0] act_dd_dwell,
    output wire [        15:0] act_dq_enter,
    output wire [        15:0] act_dq_collapse,
    output wire [  TIME_W-1:0] act_dq_win,
    output wire                act_wj_en,
    output wire [         4:0] act_wj_thr
);

  `include "dvk_defs.vh"

  localparam integer DATA_W = 32;
  localparam integer NTIMEOUT = 8;
  localparam integer SKEW_W = DVK_SKEW_W;
  localparam integer SCALE = 64 / SPC;

  // reset values
  localparam [1:0] MOD_RESET = DVK_MOD_QPSK;
  localparam [1:0] CD_MODE_RESET = DVK_CD_MANUAL;
  localparam [15:0] LOS_LEVEL_RESET = 16'd64;
  // About a quarter of the clean tone metric, which grows fourfold at every
  // second doubling of NFFT because the CDC scales its bins by
  // 2^-floor(log2(NFFT)/2). Half the metric is too close to its spread at N=32.
  localparam integer TONE_THR_FULL = ($clog2(NFFT) % 2 != 0) ? NFFT : NFFT / 2;
  localparam [15:0] TONE_THR_RESET = (TONE_THR_FULL > 65535) ? 16'hFFFF : TONE_THR_FULL[15:0];
  // 8,192 symbols at every P from 8 to 64, 1,024 beats at most
  localparam integer FOE_LEN_FULL = (13 - $clog2(SPC) > 10) ? 10 : 13 - $clog2(SPC);
  localparam [3:0] FOE_LEN_RESET = FOE_LEN_FULL[3:0];
  localparam [3:0] PA_LEN_RESET = 4'd8;
  localparam [2:0] EQ_CTRL_RESET = 3'b111;
  localparam integer RDE_DWELL_CLOCKS = 256 * SCALE;
  localparam integer DD_DWELL_CLOCKS = 256 * SCALE;
  localparam integer DQ_WIN_CLOCKS = 256 * SCALE;
  localparam [15:0] DQ_ENTER_RESET = 16'd3072;
  localparam [15:0] DQ_COLLAPSE_RESET = 16'd3584;
  // the same angle, a sixteenth of a quadrant, in either build
  localparam [4:0] WJ_THR_RESET = (QAM64_EN != 0) ? 5'd6 : 5'd3;
  localparam integer TO_SIGNAL_CLOCKS = 256 * SCALE;
  localparam integer TO_CD_SCAN_CLOCKS = 6000 * SCALE;
  localparam integer TO_TIMING_CLOCKS = 1024 * SCALE;
  localparam integer TO_EQ_CMA_CLOCKS = 4096 * SCALE;
  // The coarse estimate counts beats, not symbols, and takes up to 1,024 of
  // them, so the timeout never drops below 2,048 clocks.
  localparam integer TO_FO_COARSE_CLOCKS = (512 * SCALE > 2048) ? 512 * SCALE : 2048;
  localparam integer TO_EQ_RDE_CLOCKS = 1024 * SCALE;
  localparam integer TO_FRAME_CLOCKS = 768 * SCALE;
  localparam integer TO_EQ_DD_CLOCKS = 1024 * SCALE;
  localparam [8*TIME_W-1:0] TIMEOUT_RESET = {
    TO_EQ_DD_CLOCKS[TIME_W-1:0],
    TO_FRAME_CLOCKS[TIME_W-1:0],
    TO_EQ_RDE_CLOCKS[TIME_W-1:0],
    TO_FO_COARSE_CLOCKS[TIME_W-1:0],
    TO_EQ_CMA_CLOCKS[TIME_W-1:0],
    TO_TIMING_CLOCKS[TIME_W-1:0],
    TO_CD_SCAN_CLOCKS[TIME_W-1:0],
    TO_SIGNAL_CLOCKS[TIME_W-1:0]
  };

  // shadow and active configuration
  integer index;

  reg [1:0] shd_mod_reg;
  reg shd_pilots_reg;
  reg [1:0] shd_cd_mode_reg;
  reg [7:0] shd_cd_range_reg;
  reg [2:0] shd_eq_ctrl_reg;
  reg [11:0] shd_cd_span_reg;
  reg [4*SKEW_W-1:0] shd_skew_reg;
  reg [15:0] shd_los_level_reg;
  reg [15:0] shd_tone_thr_reg;
  reg [3:0] shd_foe_len_reg;
  reg [3:0] shd_pa_len_reg;
  reg [TIME_W-1:0] shd_rde_dwell_reg;
  reg [TIME_W-1:0] shd_dd_dwell_reg;
  reg [8*TIME_W-1:0] shd_timeout_reg;
  reg [15:0] shd_dq_enter_reg;
  reg [15:0] shd_dq_collapse_reg;
  reg [TIME_W-1:0] shd_dq_win_reg;
  reg shd_wj_en_reg;
  reg [4:0] shd_wj_thr_reg;

  reg [1:0] act_mod_reg;
  reg act_pilots_reg;
  reg [1:0] act_cd_mode_reg;
  reg [7:0] act_cd_range_reg;
  reg [2:0] act_eq_ctrl_reg;
  reg [11:0] act_cd_span_reg;
  reg [4*SKEW_W-1:0] act_skew_reg;
  reg [15:0] act_los_level_reg;
  reg [15:0] act_tone_thr_reg;
  reg [3:0] act_foe_len_reg;
  reg [3:0] act_pa_len_reg;
  reg [TIME_W-1:0] act_rde_dwell_reg;
  reg [TIME_W-1:0] act_dd_dwell_reg;
  reg [8*TIME_W-1:0] act_timeout_reg;
  reg [15:0] act_dq_enter_reg;
  reg [15:0] act_dq_collapse_reg;
  reg [TIME_W-1:0] act_dq_win_reg;
  reg act_wj_en_reg;
  reg [4:0] act_wj_thr_reg;

  wire [4*SKEW_W-1:0] wr_skew = {
    wdata[24+:SKEW_W], wdata[16+:SKEW_W], wdata[8+:SKEW_W], wdata[0+:SKEW_W]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      shd_mod_reg <= MOD_RESET;
      shd_pilots_reg <= 1'b0;
      shd_cd_mode_reg <= CD_MODE_RESET;
      shd_cd_range_reg <= 8'd0;
      shd_eq_ctrl_reg <= EQ_CTRL_RESET;
      shd_cd_span_reg <= 12'd0;
      shd_skew_reg <= {(4 * SKEW_W) {1'b0}};
      shd_los_level_reg <= LOS_LEVEL_RESET;
      shd_tone_thr_reg <= TONE_THR_RESET;
      shd_foe_len_reg <= FOE_LEN_RESET;
      shd_pa_len_reg <= PA_LEN_RESET;
      shd_rde_dwell_reg <= RDE_DWELL_CLOCKS[TIME_W-1:0];
      shd_dd_dwell_reg <= DD_DWELL_CLOCKS[TIME_W-1:0];
      shd_timeout_reg <= TIMEOUT_RESET;
      shd_dq_enter_reg <= DQ_ENTER_RESET;
      shd_dq_collapse_reg <= DQ_COLLAPSE_RESET;
      shd_dq_win_reg <= DQ_WIN_CLOCKS[TIME_W-1:0];
      shd_wj_en_reg <= 1'b1;
      shd_wj_thr_reg <= WJ_THR_RESET;
    end else if (write) begin
      if (hit_mode) begin
        shd_mod_reg <= wdata[1:0];
        shd_pilots_reg <= wdata[4];
      end
      if (hit_cd_ctrl) begin
        shd_cd_mode_reg  <= wdata[1:0];
        shd_cd_range_reg <= wdata[15:8];
      end
      if (hit_eq_ctrl) begin
        shd_eq_ctrl_reg <= wdata[2:0];
      end
      if (hit_cd_span) begin
        shd_cd_span_reg <= wdata[11:0];
      end
      if (hit_skew) begin
        shd_skew_reg <= wr_skew;
      end
      if (hit_los_level) begin
        shd_los_level_reg <= wdata[15:0];
      end
      if (hit_tone_thr) begin
        shd_tone_thr_reg <= wdata[15:0];
      end
      if (hit_foe_len) begin
        shd_foe_len_reg <= wdata[3:0];
      end
      if (hit_pa_len) begin
        shd_pa_len_reg <= wdata[3:0];
      end
      if (hit_rde_dwell) begin
        shd_rde_dwell_reg <= wdata[TIME_W-1:0];
      end
      if (hit_dd_dwell) begin
        shd_dd_dwell_reg <= wdata[TIME_W-1:0];
      end
      if (hit_dq_thr) begin
        shd_dq_enter_reg <= wdata[15:0];
        shd_dq_collapse_reg <= wdata[31:16];
      end
      if (hit_dq_win) begin
        shd_dq_win_reg <= wdata[TIME_W-1:0];
      end
      if (hit_cpr_ctrl) begin
        shd_wj_en_reg  <= wdata[0];
        shd_wj_thr_reg <= wdata[12:8];
      end
      for (index = 0; index < NTIMEOUT; index = index + 1) begin
        if (hit_timeout[index]) begin
          shd_timeout_reg[index*TIME_W+:TIME_W] <= wdata[TIME_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      act_mod_reg <= MOD_RESET;
      act_pilots_reg <= 1'b0;
      act_cd_mode_reg <= CD_MODE_RESET;
      act_cd_range_reg <= 8'd0;
      act_eq_ctrl_reg <= EQ_CTRL_RESET;
      act_cd_span_reg <= 12'd0;
      act_skew_reg <= {(4 * SKEW_W) {1'b0}};
      act_los_level_reg <= LOS_LEVEL_RESET;
      act_tone_thr_reg <= TONE_THR_RESET;
      act_foe_len_reg <= FOE_LEN_RESET;
      act_pa_len_reg <= PA_LEN_RESET;
      act_rde_dwell_reg <= RDE_DWELL_CLOCKS[TIME_W-1:0];
      act_dd_dwell_reg <= DD_DWELL_CLOCKS[TIME_W-1:0];
      act_timeout_reg <= TIMEOUT_RESET;
      act_dq_enter_reg <= DQ_ENTER_RESET;
      act_dq_collapse_reg <= DQ_COLLAPSE_RESET;
      act_dq_win_reg <= DQ_WIN_CLOCKS[TIME_W-1:0];
      act_wj_en_reg <= 1'b1;
      act_wj_thr_reg <= WJ_THR_RESET;
    end else begin
      if (start) begin
        act_mod_reg <= shd_mod_reg;
        act_pilots_reg <= shd_pilots_reg;
        act_cd_mode_reg <= shd_cd_mode_reg;
        act_cd_range_reg <= shd_cd_range_reg;
        act_pa_len_reg <= shd_pa_len_reg;
      end
      if (commit) begin
        act_cd_span_reg <= shd_cd_span_reg;
        act_skew_reg <= shd_skew_reg;
        act_los_level_reg <= shd_los_level_reg;
        act_tone_thr_reg <= shd_tone_thr_reg;
        act_foe_len_reg <= shd_foe_len_reg;
        act_rde_dwell_reg <= shd_rde_dwell_reg;
        act_dd_dwell_reg <= shd_dd_dwell_reg;
        act_eq_ctrl_reg <= shd_eq_ctrl_reg;
        act_timeout_reg <= shd_timeout_reg;
        act_dq_enter_reg <= shd_dq_enter_reg;
        act_dq_collapse_reg <= shd_dq_collapse_reg;
        act_dq_win_reg <= shd_dq_win_reg;
        act_wj_en_reg <= shd_wj_en_reg;
        act_wj_thr_reg <= shd_wj_thr_reg;
      end
    end
  end

  wire [DATA_W-1:0] skew_word = {
    3'd0,
    shd_skew_reg[3*SKEW_W+:SKEW_W],
    3'd0,
    shd_skew_reg[2*SKEW_W+:SKEW_W],
    3'd0,
    shd_skew_reg[1*SKEW_W+:SKEW_W],
    3'd0,
    shd_skew_reg[0*SKEW_W+:SKEW_W]
  };

  // the hits are exclusive, so the read mux is an AND-OR
  reg [DATA_W-1:0] shadow_word;

  always @* begin
    shadow_word = {DATA_W{1'b0}};
    shadow_word = shadow_word | ({DATA_W{hit_mode}} & {27'd0, shd_pilots_reg, 2'd0, shd_mod_reg});
    shadow_word = shadow_word | ({DATA_W{hit_cd_ctrl}} & {16'd0, shd_cd_range_reg, 6'd0, shd_cd_mode_reg});
    shadow_word = shadow_word | ({DATA_W{hit_eq_ctrl}} & {29'd0, shd_eq_ctrl_reg});
    shadow_word = shadow_word | ({DATA_W{hit_dq_thr}} & {shd_dq_collapse_reg, shd_dq_enter_reg});
    shadow_word = shadow_word | ({DATA_W{hit_dq_win}} & {{(DATA_W - TIME_W) {1'b0}}, shd_dq_win_reg});
    shadow_word = shadow_word | ({DATA_W{hit_cpr_ctrl}} & {19'd0, shd_wj_thr_reg, 7'd0, shd_wj_en_reg});
    shadow_word = shadow_word | ({DATA_W{hit_cd_span}} & {20'd0, shd_cd_span_reg});
    shadow_word = shadow_word | ({DATA_W{hit_skew}} & skew_word);
    shadow_word = shadow_word | ({DATA_W{hit_los_level}} & {16'd0, shd_los_level_reg});
    shadow_word = shadow_word | ({DATA_W{hit_tone_thr}} & {16'd0, shd_tone_thr_reg});
    shadow_word = shadow_word | ({DATA_W{hit_foe_len}} & {28'd0, shd_foe_len_reg});
    shadow_word = shadow_word | ({DATA_W{hit_pa_len}} & {28'd0, shd_pa_len_reg});
    shadow_word = shadow_word | ({DATA_W{hit_rde_dwell}} & {{(DATA_W - TIME_W) {1'b0}}, shd_rde_dwell_reg});
    shadow_word = shadow_word | ({DATA_W{hit_dd_dwell}} & {{(DATA_W - TIME_W) {1'b0}}, shd_dd_dwell_reg});
    for (index = 0; index < NTIMEOUT; index = index + 1) begin
      shadow_word = shadow_word |
          ({DATA_W{hit_timeout[index]}} & {{(DATA_W - TIME_W) {1'b0}}, shd_timeout_reg[index*TIME_W+:TIME_W]});
    end
  end

  assign read_word = shadow_word;
  assign act_mod = act_mod_reg;
  assign act_pilots = act_pilots_reg;
  assign act_cd_mode = act_cd_mode_reg;
  assign act_cd_range = act_cd_range_reg;
  assign act_recentre_en = act_eq_ctrl_reg[0];
  assign act_reseed_en = act_eq_ctrl_reg[1];
  assign act_track_en = act_eq_ctrl_reg[2];
  assign act_cd_span = act_cd_span_reg;
  assign act_skew = act_skew_reg;
  assign act_los_level = act_los_level_reg;
  assign act_tone_thr = act_tone_thr_reg;
  assign act_foe_len = act_foe_len_reg;
  assign act_pa_len = act_pa_len_reg;
  assign act_timeouts = act_timeout_reg;
  assign act_rde_dwell = act_rde_dwell_reg;
  assign act_dd_dwell = act_dd_dwell_reg;
  assign act_dq_enter = act_dq_enter_reg;
  assign act_dq_collapse = act_dq_collapse_reg;
  assign act_dq_win = act_dq_win_reg;
  assign act_wj_en = act_wj_en_reg;
  assign act_wj_thr = act_wj_thr_reg;

endmodule
