// APB3 register file of the control unit: shadow and active configuration,
// interrupts, sticky errors, event counters and the latched monitor set.
// Every transfer takes exactly one wait state. The access acts at the end of
// the first access clock and completes in the second with registered PRDATA
// and PSLVERR. A transfer that ends with PSLVERR changes nothing.
module dvk_ctl_regs #(
    parameter integer SPC = 8,
    parameter integer NFFT = 32,
    parameter integer CDC_EN = 1,
    parameter integer QAM64_EN = 1,
    parameter integer SNAP_EN = 1,
    parameter integer TIME_W = 20
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                rst_in_n,
    input  wire                s_apb_psel,
    input  wire                s_apb_penable,
    input  wire                s_apb_pwrite,
    input  wire [        11:0] s_apb_paddr,
    input  wire [        31:0] s_apb_pwdata,
    output wire [        31:0] s_apb_prdata,
    output wire                s_apb_pready,
    output wire                s_apb_pslverr,
    output wire                irq,
    output wire                acq_restart,
    output wire                acq_start,
    output wire                acq_stop,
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
    output wire [         4:0] act_wj_thr,
    output wire [         3:0] clip_clear,
    input  wire [         3:0] seq_state,
    input  wire [         3:0] seq_cause,
    input  wire                timeout_fire,
    input  wire                quality_fire,
    input  wire                lock_enter,
    input  wire                lock_leave,
    input  wire                los,
    input  wire                fe_settled,
    input  wire                tim_lock,
    input  wire                eq_conv,
    input  wire                frm_sync,
    input  wire                tap_limit,
    input  wire [         1:0] pa_mode,
    input  wire                ev_los,
    input  wire                ev_gb_ovf,
    input  wire                ev_cd_fail,
    input  wire                ev_frm_loss,
    input  wire [         1:0] ev_slip,
    input  wire                ev_tim_loss,
    input  wire                ev_degen,
    input  wire                ev_tap_limit,
    input  wire                ev_reseed,
    input  wire [        31:0] snr_live,
    input  wire [        19:0] fo_live,
    input  wire [        11:0] cd_live,
    input  wire [        15:0] dgd_live,
    input  wire [       127:0] clip_cnt,
    output wire                snap_ctrl_write,
    output wire                snap_addr_write,
    output wire                snap_data_read,
    output wire [        31:0] snap_wdata,
    input  wire                snap_busy,
    input  wire [        31:0] snap_ctrl_word,
    input  wire [        31:0] snap_addr_word,
    input  wire [        31:0] snap_data_word
);

  `include "dvk_defs.vh"

  localparam integer DATA_W = 32;
  localparam integer WORD_W = 10;
  localparam integer NTIMEOUT = 8;
  localparam integer NINT = 12;
  localparam integer NERR = 5;
  localparam integer SKEW_W = DVK_SKEW_W;
  localparam integer SCALE = 64 / SPC;

  // word addresses
  localparam [WORD_W-1:0] W_BUILD = 10'h000;
  localparam [WORD_W-1:0] W_STATUS = 10'h001;
  localparam [WORD_W-1:0] W_ACQ_CTRL = 10'h002;
  localparam [WORD_W-1:0] W_INT_STATUS = 10'h003;
  localparam [WORD_W-1:0] W_INT_ENABLE = 10'h004;
  localparam [WORD_W-1:0] W_MODE = 10'h008;
  localparam [WORD_W-1:0] W_CD_CTRL = 10'h009;
  localparam [WORD_W-1:0] W_CD_SPAN = 10'h00A;
  localparam [WORD_W-1:0] W_SKEW = 10'h00B;
  localparam [WORD_W-1:0] W_LOS_LEVEL = 10'h00C;
  localparam [WORD_W-1:0] W_TONE_THR = 10'h00D;
  localparam [WORD_W-1:0] W_FOE_LEN = 10'h00E;
  localparam [WORD_W-1:0] W_PA_LEN = 10'h00F;
  localparam [WORD_W-1:0] W_RDE_DWELL = 10'h010;
  localparam [WORD_W-1:0] W_DD_DWELL = 10'h011;
  localparam [WORD_W-1:0] W_EQ_CTRL = 10'h012;
  localparam [WORD_W-1:0] W_DQ_THR = 10'h013;
  localparam [WORD_W-1:0] W_DQ_WIN = 10'h014;
  localparam [WORD_W-1:0] W_CPR_CTRL = 10'h015;
  localparam [WORD_W-1:0] W_TIMEOUT = 10'h020;
  localparam [WORD_W-1:0] W_SNR_EST = 10'h040;
  localparam [WORD_W-1:0] W_FO_EST = 10'h041;
  localparam [WORD_W-1:0] W_CD_EST = 10'h042;
  localparam [WORD_W-1:0] W_DGD_EST = 10'h043;
  localparam [WORD_W-1:0] W_SLIP_CNT = 10'h044;
  localparam [WORD_W-1:0] W_RETRY_CNT = 10'h045;
  localparam [WORD_W-1:0] W_RESEED_CNT = 10'h046;
  localparam [WORD_W-1:0] W_DQ_CNT = 10'h047;
  localparam [WORD_W-1:0] W_CLIP_CNT = 10'h048;
  localparam [WORD_W-1:0] W_SNAP_CTRL = 10'h080;
  localparam [WORD_W-1:0] W_SNAP_ADDR = 10'h081;
  localparam [WORD_W-1:0] W_SNAP_DATA = 10'h082;

  // ACQ_CTRL bits
  localparam integer B_START = 0;
  localparam integer B_STOP = 1;
  localparam integer B_COMMIT = 2;
  localparam integer B_LATCH = 3;

  // reset values
  localparam [1:0] MOD_RESET = DVK_MOD_QPSK;
  localparam [1:0] CD_MODE_RESET = DVK_CD_MANUAL;
  localparam [15:0] LOS_LEVEL_RESET = 16'd64;
  // About a quarter of the clean tone metric, which grows fourfold at every
  // second doubling of NFFT because the CDC scales its bins by
  // 2^-floor(log2(NFFT)/2). Half the metric is too close to its spread at N=32.
  localparam integer TONE_THR_FULL = ($clog2(NFFT) % 2 != 0) ? NFFT : NFFT / 2;
  localparam [15:0] TONE_THR_RESET = (TONE_THR_FULL > 65535) ? 16'hFFFF : TONE_THR_FULL[15:0];
  localparam [3:0] FOE_LEN_RESET = 4'd7;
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

  localparam [DATA_W-1:0] BUILD_VALUE = {
    4'd0, 1'b1, (SNAP_EN != 0), (QAM64_EN != 0), (CDC_EN != 0), NFFT[15:0], SPC[7:0]
  };

  // transfer phases
  reg pready_reg;
  reg pslverr_reg;
  reg [DATA_W-1:0] prdata_reg;
  reg [3:0] clip_clear_reg;

  wire live = rst_n & rst_in_n;
  wire setup = live & s_apb_psel & ~s_apb_penable;
  wire action = live & s_apb_psel & s_apb_penable & ~pready_reg;
  wire [WORD_W-1:0] word = s_apb_paddr[11:2];
  wire aligned = (s_apb_paddr[1:0] == 2'b00);

  // decode
  wire hit_build = aligned & (word == W_BUILD);
  wire hit_status = aligned & (word == W_STATUS);
  wire hit_acq = aligned & (word == W_ACQ_CTRL);
  wire hit_int_status = aligned & (word == W_INT_STATUS);
  wire hit_int_enable = aligned & (word == W_INT_ENABLE);
  wire hit_mode = aligned & (word == W_MODE);
  wire hit_cd_ctrl = aligned & (word == W_CD_CTRL) & (CDC_EN != 0);
  wire hit_cd_span = aligned & (word == W_CD_SPAN) & (CDC_EN != 0);
  wire hit_skew = aligned & (word == W_SKEW);
  wire hit_los_level = aligned & (word == W_LOS_LEVEL);
  wire hit_tone_thr = aligned & (word == W_TONE_THR);
  wire hit_foe_len = aligned & (word == W_FOE_LEN);
  wire hit_pa_len = aligned & (word == W_PA_LEN);
  wire hit_rde_dwell = aligned & (word == W_RDE_DWELL);
  wire hit_dd_dwell = aligned & (word == W_DD_DWELL);
  wire hit_eq_ctrl = aligned & (word == W_EQ_CTRL);
  wire hit_dq_thr = aligned & (word == W_DQ_THR);
  wire hit_dq_win = aligned & (word == W_DQ_WIN);
  wire hit_cpr_ctrl = aligned & (word == W_CPR_CTRL);
  wire hit_dq_cnt = aligned & (word == W_DQ_CNT);
  wire hit_snr = aligned & (word == W_SNR_EST);
  wire hit_fo = aligned & (word == W_FO_EST);
  wire hit_cd_est = aligned & (word == W_CD_EST) & (CDC_EN != 0);
  wire hit_dgd = aligned & (word == W_DGD_EST);
  wire hit_slip = aligned & (word == W_SLIP_CNT);
  wire hit_snap_ctrl = aligned & (word == W_SNAP_CTRL) & (SNAP_EN != 0);
  wire hit_snap_addr = aligned & (word == W_SNAP_ADDR) & (SNAP_EN != 0);
  wire hit_snap_data = aligned & (word == W_SNAP_DATA) & (SNAP_EN != 0);
  wire hit_retry = aligned & (word == W_RETRY_CNT);
  wire hit_reseed = aligned & (word == W_RESEED_CNT);

  // TIMEOUT_x at W_TIMEOUT + state code, CD_SCAN only with the compensator
  reg [NTIMEOUT-1:0] hit_timeout;
  reg [3:0] hit_clip;
  integer index;

  always @* begin
    for (index = 0; index < NTIMEOUT; index = index + 1) begin
      hit_timeout[index] = aligned & (word == W_TIMEOUT + index[WORD_W-1:0] + 1'b1);
    end
    if (CDC_EN == 0) begin
      hit_timeout[1] = 1'b0;
    end
    for (index = 0; index < 4; index = index + 1) begin
      hit_clip[index] = aligned & (word == W_CLIP_CNT + index[WORD_W-1:0]);
    end
  end

  wire hit_writable = hit_acq | hit_int_status | hit_int_enable | hit_mode | hit_cd_ctrl |
      hit_cd_span | hit_skew | hit_los_level | hit_tone_thr | hit_foe_len | hit_pa_len |
      hit_rde_dwell | hit_dd_dwell | hit_eq_ctrl | hit_dq_thr | hit_dq_win | hit_cpr_ctrl |
      (|hit_timeout) | hit_snap_ctrl | hit_snap_addr;
  wire hit_readonly = hit_build | hit_status | hit_snr | hit_fo | hit_cd_est | hit_dgd |
      hit_slip | hit_retry | hit_reseed | hit_dq_cnt | (|hit_clip) | hit_snap_data;

  // write values that the build cannot take
  wire [1:0] wr_mod = s_apb_pwdata[1:0];
  wire mod_bad = (wr_mod == 2'd3) | ((wr_mod == DVK_MOD_64QAM) & (QAM64_EN == 0));
  wire cd_mode_bad = (s_apb_pwdata[1:0] == 2'd3);
  reg skew_bad;

  always @* begin
    skew_bad = 1'b0;
    for (index = 0; index < 4; index = index + 1) begin
      if ($signed(
              s_apb_pwdata[8*index+:SKEW_W]
          ) > 5'sd8 || $signed(
              s_apb_pwdata[8*index+:SKEW_W]
          ) < -5'sd8) begin
        skew_bad = 1'b1;
      end
    end
  end

  wire acq_both = s_apb_pwdata[B_START] & s_apb_pwdata[B_STOP];
  wire snap_ctrl_bad = (s_apb_pwdata[1:0] == 2'd3) | snap_busy;
  wire value_bad = (hit_mode & mod_bad) | (hit_cd_ctrl & cd_mode_bad) | (hit_skew & skew_bad) |
      (hit_acq & acq_both) | (hit_snap_ctrl & snap_ctrl_bad);

  wire error = s_apb_pwrite ? (~hit_writable | value_bad) :
      (~(hit_writable | hit_readonly) | (hit_snap_data & snap_busy));
  wire write_ok = action & s_apb_pwrite & ~error;
  wire read_ok = action & ~s_apb_pwrite & ~error;

  // actions
  wire acq_write = write_ok & hit_acq;
  wire do_start = acq_write & s_apb_pwdata[B_START];
  wire do_stop = acq_write & s_apb_pwdata[B_STOP];
  wire do_commit = acq_write & (s_apb_pwdata[B_COMMIT] | s_apb_pwdata[B_START]);
  wire do_latch = (acq_write & s_apb_pwdata[B_LATCH]) | (read_ok & hit_status);

  // shadow and active configuration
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
    s_apb_pwdata[24+:SKEW_W],
    s_apb_pwdata[16+:SKEW_W],
    s_apb_pwdata[8+:SKEW_W],
    s_apb_pwdata[0+:SKEW_W]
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
    end else if (write_ok) begin
      if (hit_mode) begin
        shd_mod_reg <= wr_mod;
        shd_pilots_reg <= s_apb_pwdata[4];
      end
      if (hit_cd_ctrl) begin
        shd_cd_mode_reg  <= s_apb_pwdata[1:0];
        shd_cd_range_reg <= s_apb_pwdata[15:8];
      end
      if (hit_eq_ctrl) begin
        shd_eq_ctrl_reg <= s_apb_pwdata[2:0];
      end
      if (hit_cd_span) begin
        shd_cd_span_reg <= s_apb_pwdata[11:0];
      end
      if (hit_skew) begin
        shd_skew_reg <= wr_skew;
      end
      if (hit_los_level) begin
        shd_los_level_reg <= s_apb_pwdata[15:0];
      end
      if (hit_tone_thr) begin
        shd_tone_thr_reg <= s_apb_pwdata[15:0];
      end
      if (hit_foe_len) begin
        shd_foe_len_reg <= s_apb_pwdata[3:0];
      end
      if (hit_pa_len) begin
        shd_pa_len_reg <= s_apb_pwdata[3:0];
      end
      if (hit_rde_dwell) begin
        shd_rde_dwell_reg <= s_apb_pwdata[TIME_W-1:0];
      end
      if (hit_dd_dwell) begin
        shd_dd_dwell_reg <= s_apb_pwdata[TIME_W-1:0];
      end
      if (hit_dq_thr) begin
        shd_dq_enter_reg <= s_apb_pwdata[15:0];
        shd_dq_collapse_reg <= s_apb_pwdata[31:16];
      end
      if (hit_dq_win) begin
        shd_dq_win_reg <= s_apb_pwdata[TIME_W-1:0];
      end
      if (hit_cpr_ctrl) begin
        shd_wj_en_reg  <= s_apb_pwdata[0];
        shd_wj_thr_reg <= s_apb_pwdata[12:8];
      end
      for (index = 0; index < NTIMEOUT; index = index + 1) begin
        if (hit_timeout[index]) begin
          shd_timeout_reg[index*TIME_W+:TIME_W] <= s_apb_pwdata[TIME_W-1:0];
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
      if (do_start) begin
        act_mod_reg <= shd_mod_reg;
        act_pilots_reg <= shd_pilots_reg;
        act_cd_mode_reg <= shd_cd_mode_reg;
        act_cd_range_reg <= shd_cd_range_reg;
        act_pa_len_reg <= shd_pa_len_reg;
      end
      if (do_commit) begin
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

  // interrupts and sticky errors
  reg [NINT-1:0] int_status_reg;
  reg [NINT-1:0] int_enable_reg;
  reg [NERR-1:0] error_reg;

  wire [NINT-1:0] int_events = {
    quality_fire,
    ev_tap_limit,
    ev_degen,
    ev_tim_loss,
    |ev_slip,
    ev_frm_loss,
    timeout_fire,
    ev_cd_fail,
    ev_gb_ovf,
    lock_leave,
    lock_enter,
    ev_los
  };
  wire [NERR-1:0] err_events = {ev_frm_loss, ev_tim_loss, timeout_fire, ev_cd_fail, ev_gb_ovf};
  wire [NINT-1:0] int_clear = (write_ok & hit_int_status) ? s_apb_pwdata[NINT-1:0] : {NINT{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {NINT{1'b0}};
      int_enable_reg <= {NINT{1'b0}};
      error_reg <= {NERR{1'b0}};
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_events;
      if (write_ok & hit_int_enable) begin
        int_enable_reg <= s_apb_pwdata[NINT-1:0];
      end
      error_reg <= (do_start ? {NERR{1'b0}} : error_reg) | err_events;
    end
  end

  // clear-on-read counters
  localparam [DATA_W-1:0] COUNT_MAX = {DATA_W{1'b1}};

  reg [DATA_W-1:0] slip_cnt_reg;
  reg [DATA_W-1:0] retry_cnt_reg;
  reg [DATA_W-1:0] slip_cnt_next;
  reg [DATA_W-1:0] retry_cnt_next;
  reg [DATA_W-1:0] reseed_cnt_reg;
  reg [DATA_W-1:0] reseed_cnt_next;
  reg [DATA_W-1:0] dq_cnt_reg;
  reg [DATA_W-1:0] dq_cnt_next;

  // both polarizations can slip in one clock
  wire [1:0] slip_count = {1'b0, ev_slip[0]} + {1'b0, ev_slip[1]};
  wire [DATA_W:0] slip_sum = {1'b0, slip_cnt_reg} + {{(DATA_W - 1) {1'b0}}, slip_count};

  always @* begin
    if (read_ok & hit_slip) begin
      slip_cnt_next = {{(DATA_W - 2) {1'b0}}, slip_count};
    end else if (slip_sum[DATA_W]) begin
      slip_cnt_next = COUNT_MAX;
    end else begin
      slip_cnt_next = slip_sum[DATA_W-1:0];
    end
    if (read_ok & hit_retry) begin
      retry_cnt_next = {{(DATA_W - 1) {1'b0}}, timeout_fire};
    end else if (timeout_fire && retry_cnt_reg != COUNT_MAX) begin
      retry_cnt_next = retry_cnt_reg + 1'b1;
    end else begin
      retry_cnt_next = retry_cnt_reg;
    end
    if (read_ok & hit_reseed) begin
      reseed_cnt_next = {{(DATA_W - 1) {1'b0}}, ev_reseed};
    end else if (ev_reseed && reseed_cnt_reg != COUNT_MAX) begin
      reseed_cnt_next = reseed_cnt_reg + 1'b1;
    end else begin
      reseed_cnt_next = reseed_cnt_reg;
    end
    if (read_ok & hit_dq_cnt) begin
      dq_cnt_next = {{(DATA_W - 1) {1'b0}}, quality_fire};
    end else if (quality_fire && dq_cnt_reg != COUNT_MAX) begin
      dq_cnt_next = dq_cnt_reg + 1'b1;
    end else begin
      dq_cnt_next = dq_cnt_reg;
    end
  end

  // latched monitor set
  reg [DATA_W-1:0] snr_latch_reg;
  reg [19:0] fo_latch_reg;
  reg [11:0] cd_latch_reg;
  reg [15:0] dgd_latch_reg;
  reg acq_restart_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slip_cnt_reg <= {DATA_W{1'b0}};
      retry_cnt_reg <= {DATA_W{1'b0}};
      reseed_cnt_reg <= {DATA_W{1'b0}};
      dq_cnt_reg <= {DATA_W{1'b0}};
      snr_latch_reg <= {DATA_W{1'b0}};
      fo_latch_reg <= 20'd0;
      cd_latch_reg <= 12'd0;
      dgd_latch_reg <= 16'd0;
      acq_restart_reg <= 1'b0;
    end else begin
      slip_cnt_reg   <= slip_cnt_next;
      retry_cnt_reg  <= retry_cnt_next;
      reseed_cnt_reg <= reseed_cnt_next;
      dq_cnt_reg     <= dq_cnt_next;
      if (do_latch) begin
        snr_latch_reg <= snr_live;
        fo_latch_reg  <= fo_live;
        cd_latch_reg  <= cd_live;
        dgd_latch_reg <= dgd_live;
      end
      acq_restart_reg <= do_start;
    end
  end

  // read data
  wire [DATA_W-1:0] status_word = {
    6'd0,
    pa_mode,
    3'd0,
    error_reg,
    seq_cause,
    seq_state,
    1'b0,
    tap_limit,
    frm_sync,
    eq_conv,
    tim_lock,
    fe_settled,
    los,
    (seq_state == DVK_ST_LOCKED)
  };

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

  reg [DATA_W-1:0] read_word;

  // the hits are exclusive, so the read mux is an AND-OR
  always @* begin
    read_word = {DATA_W{1'b0}};
    read_word = read_word | ({DATA_W{hit_build}} & BUILD_VALUE);
    read_word = read_word | ({DATA_W{hit_status}} & status_word);
    read_word = read_word | ({DATA_W{hit_int_status}} & {{(DATA_W - NINT) {1'b0}}, int_status_reg});
    read_word = read_word | ({DATA_W{hit_int_enable}} & {{(DATA_W - NINT) {1'b0}}, int_enable_reg});
    read_word = read_word | ({DATA_W{hit_mode}} & {27'd0, shd_pilots_reg, 2'd0, shd_mod_reg});
    read_word = read_word | ({DATA_W{hit_cd_ctrl}} & {16'd0, shd_cd_range_reg, 6'd0, shd_cd_mode_reg});
    read_word = read_word | ({DATA_W{hit_eq_ctrl}} & {29'd0, shd_eq_ctrl_reg});
    read_word = read_word | ({DATA_W{hit_dq_thr}} & {shd_dq_collapse_reg, shd_dq_enter_reg});
    read_word = read_word | ({DATA_W{hit_dq_win}} & {{(DATA_W - TIME_W) {1'b0}}, shd_dq_win_reg});
    read_word = read_word | ({DATA_W{hit_cpr_ctrl}} & {19'd0, shd_wj_thr_reg, 7'd0, shd_wj_en_reg});
    read_word = read_word | ({DATA_W{hit_cd_span}} & {20'd0, shd_cd_span_reg});
    read_word = read_word | ({DATA_W{hit_skew}} & skew_word);
    read_word = read_word | ({DATA_W{hit_los_level}} & {16'd0, shd_los_level_reg});
    read_word = read_word | ({DATA_W{hit_tone_thr}} & {16'd0, shd_tone_thr_reg});
    read_word = read_word | ({DATA_W{hit_foe_len}} & {28'd0, shd_foe_len_reg});
    read_word = read_word | ({DATA_W{hit_pa_len}} & {28'd0, shd_pa_len_reg});
    read_word = read_word | ({DATA_W{hit_rde_dwell}} & {{(DATA_W - TIME_W) {1'b0}}, shd_rde_dwell_reg});
    read_word = read_word | ({DATA_W{hit_dd_dwell}} & {{(DATA_W - TIME_W) {1'b0}}, shd_dd_dwell_reg});
    for (index = 0; index < NTIMEOUT; index = index + 1) begin
      read_word = read_word |
          ({DATA_W{hit_timeout[index]}} & {{(DATA_W - TIME_W) {1'b0}}, shd_timeout_reg[index*TIME_W+:TIME_W]});
    end
    read_word = read_word | ({DATA_W{hit_snr}} & snr_latch_reg);
    read_word = read_word | ({DATA_W{hit_fo}} & {{(DATA_W - 20) {fo_latch_reg[19]}}, fo_latch_reg});
    read_word = read_word | ({DATA_W{hit_cd_est}} & {{(DATA_W - 12) {cd_latch_reg[11]}}, cd_latch_reg});
    read_word = read_word | ({DATA_W{hit_dgd}} & {16'd0, dgd_latch_reg});
    read_word = read_word | ({DATA_W{hit_slip}} & slip_cnt_reg);
    read_word = read_word | ({DATA_W{hit_retry}} & retry_cnt_reg);
    read_word = read_word | ({DATA_W{hit_reseed}} & reseed_cnt_reg);
    read_word = read_word | ({DATA_W{hit_dq_cnt}} & dq_cnt_reg);
    for (index = 0; index < 4; index = index + 1) begin
      read_word = read_word | ({DATA_W{hit_clip[index]}} & clip_cnt[index*DATA_W+:DATA_W]);
    end
    read_word = read_word | ({DATA_W{hit_snap_ctrl}} & snap_ctrl_word);
    read_word = read_word | ({DATA_W{hit_snap_addr}} & snap_addr_word);
    read_word = read_word | ({DATA_W{hit_snap_data}} & snap_data_word);
  end

  // The clip clear is registered from the setup phase so that it is high in
  // the clock whose count the read takes straight from the FE.
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg <= {DATA_W{1'b0}};
      clip_clear_reg <= 4'd0;
    end else begin
      pready_reg <= action;
      pslverr_reg <= action & error;
      prdata_reg <= read_ok ? read_word : {DATA_W{1'b0}};
      clip_clear_reg <= (setup & ~s_apb_pwrite) ? hit_clip : 4'd0;
    end
  end

  assign s_apb_pready = pready_reg & live;
  assign s_apb_pslverr = pslverr_reg & pready_reg & live;
  assign s_apb_prdata = prdata_reg;
  assign irq = |(int_status_reg & int_enable_reg);
  assign acq_restart = acq_restart_reg;
  assign acq_start = do_start;
  assign acq_stop = do_stop;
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
  assign clip_clear = clip_clear_reg;
  assign snap_ctrl_write = write_ok & hit_snap_ctrl;
  assign snap_addr_write = write_ok & hit_snap_addr;
  assign snap_data_read = read_ok & hit_snap_data;
  assign snap_wdata = s_apb_pwdata;

endmodule
