// Unit testbench of dvk_ctl, checked every clock against a model of the
// interface and control chapters
module ctl_unit_tb;

  parameter int SPC = 8;
  parameter int NFFT = 32;
  parameter int CDC_EN = 1;
  parameter int QAM64_EN = 1;
  parameter int SNAP_EN = 1;
  parameter int SEED = 1;
  parameter int RANDOM_XFERS = 3000;

  localparam int SCALE = 64 / SPC;
  localparam int WATCHDOG = 400000;

  // states and causes
  localparam bit [3:0] IDLE = 0, SIGNAL = 1, CD_SCAN = 2, TIMING = 3, EQ_CMA = 4;
  localparam bit [3:0] FO_COARSE = 5, EQ_RDE = 6, FRAME = 7, EQ_DD = 8, LOCKED = 9;
  localparam bit [2:0] C_NONE = 0, C_TIMEOUT = 1, C_LOS = 2, C_TIMING = 3;
  localparam bit [2:0] C_OVERFLOW = 4, C_FRAME = 5, C_CD_FAIL = 6, C_STOP = 7;

  // addresses
  localparam bit [11:0] A_BUILD = 12'h000, A_STATUS = 12'h004, A_ACQ = 12'h008;
  localparam bit [11:0] A_INT_STATUS = 12'h00C, A_INT_ENABLE = 12'h010;
  localparam bit [11:0] A_MODE = 12'h020, A_CD_CTRL = 12'h024, A_CD_SPAN = 12'h028;
  localparam bit [11:0] A_SKEW = 12'h02C, A_LOS_LEVEL = 12'h030, A_TONE_THR = 12'h034;
  localparam bit [11:0] A_FOE_LEN = 12'h038, A_PA_LEN = 12'h03C;
  localparam bit [11:0] A_RDE_DWELL = 12'h040, A_DD_DWELL = 12'h044;
  localparam bit [11:0] A_SNR = 12'h100, A_FO = 12'h104, A_CD_EST = 12'h108;
  localparam bit [11:0] A_SLIP = 12'h110, A_RETRY = 12'h114, A_CLIP = 12'h120;
  localparam bit [11:0] A_SNAP_CTRL = 12'h200, A_SNAP_ADDR = 12'h204, A_SNAP_DATA = 12'h208;

  function automatic bit [11:0] a_timeout(int state);
    return 12'h080 + 12'(4 * state);
  endfunction

  // clock, reset and counters
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  bit   random_on = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL ctl_unit: watchdog at cycle %0d", cyc);
      $finish;
    end
  end

  // APB and status drive
  logic psel = 0, penable = 0, pwrite = 0;
  logic [11:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic los = 0, fe_settled = 0, cd_done = 0, cd_fail = 0, tim_lock = 0, tim_loss = 0;
  logic gb_overflow = 0, eq_conv = 0, fo_done = 0, frm_sync = 0, frm_loss = 0;
  logic frm_degen = 0, frm_slip = 0, mon_valid = 0;
  logic [11:0] cd_est = 0;
  logic [19:0] fo_est = 0;
  logic [31:0] sig_pow = 0, noise_var = 0;
  logic [ 3:0] clip_inc = 0;

  wire  [31:0] prdata;
  wire pready, pslverr, irq, acq_restart, cfg_pilots, force_erase;
  wire [3:0] seq_state, clip_clear, cfg_foe_len, cfg_pa_len;
  wire [1:0] cfg_mod, cfg_cd_mode;
  wire [19:0] cfg_skew;
  wire [15:0] cfg_los_level, cfg_tone_thr;
  wire [11:0] cfg_cd_span;
  wire [127:0] clip_cnt;

  // FE clip counters as the FE contract gives them
  logic [31:0] fe_clip[4];
  longint clip_made[4];
  longint clip_read[4];
  longint slip_made = 0;
  longint slip_read = 0;

  initial begin
    for (int i = 0; i < 4; i++) begin
      fe_clip[i]   = 0;
      clip_made[i] = 0;
      clip_read[i] = 0;
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      fe_clip[i]   <= (clip_clear[i] ? 32'd0 : fe_clip[i]) + 32'(clip_inc[i]);
      clip_made[i] <= clip_made[i] + longint'(clip_inc[i]);
    end
  end

  assign clip_cnt = {fe_clip[3], fe_clip[2], fe_clip[1], fe_clip[0]};

  dvk_ctl #(
      .SPC     (SPC),
      .NFFT    (NFFT),
      .CDC_EN  (CDC_EN),
      .QAM64_EN(QAM64_EN),
      .SNAP_EN (SNAP_EN)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .irq          (irq),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_mod      (cfg_mod),
      .cfg_pilots   (cfg_pilots),
      .cfg_skew     (cfg_skew),
      .cfg_los_level(cfg_los_level),
      .clip_clear   (clip_clear),
      .cfg_cd_mode  (cfg_cd_mode),
      .cfg_cd_span  (cfg_cd_span),
      .cfg_tone_thr (cfg_tone_thr),
      .cfg_foe_len  (cfg_foe_len),
      .cfg_pa_len   (cfg_pa_len),
      .force_erase  (force_erase),
      .los          (los),
      .fe_settled   (fe_settled),
      .clip_cnt     (clip_cnt),
      .cd_est       (cd_est),
      .cd_done      (cd_done),
      .cd_fail      (cd_fail),
      .tim_lock     (tim_lock),
      .tim_loss     (tim_loss),
      .gb_overflow  (gb_overflow),
      .eq_conv      (eq_conv),
      .fo_est       (fo_est),
      .fo_done      (fo_done),
      .frm_sync     (frm_sync),
      .frm_loss     (frm_loss),
      .frm_degen    (frm_degen),
      .frm_slip     (frm_slip),
      .mon_valid    (mon_valid),
      .sig_pow      (sig_pow),
      .noise_var    (noise_var)
  );

  // model

  int log2_table[64];

  initial begin
    for (int i = 0; i < 64; i++) begin
      log2_table[i] = int'($floor(256.0 * $ln(1.0 + i / 64.0) / $ln(2.0) + 0.5));
    end
  end

  function automatic int log2_fixed(bit [15:0] w);
    int e;
    int idx;
    if (w == 0) return 0;
    e = 0;
    for (int b = 0; b < 16; b++) if (w[b]) e = b;
    idx = ((int'(w) << (15 - e)) >> 9) & 63;
    return 256 * e + log2_table[idx];
  endfunction

  // Es/N0 from corner power and noise, with the mean-to-corner power ratio
  function automatic bit [15:0] snr_word(bit [15:0] sig, bit [15:0] noise, bit [1:0] mod);
    longint d;
    longint p;
    int ratio;
    if (sig <= noise) return 16'h8000;
    case (mod)
      1: ratio = int'($floor(2560.0 * $log10(5.0 / 9.0) + 0.5));
      2: ratio = int'($floor(2560.0 * $log10(21.0 * 28 * 28 / (196.0 * 196)) + 0.5));
      default: ratio = 0;
    endcase
    d = longint'(log2_fixed(sig - noise)) - longint'(log2_fixed(noise));
    p = d * 12330 + 2048;
    return 16'((p >>> 12) + ratio);
  endfunction

  // half the clean tone metric: N for even log2(N), 2N for odd
  function automatic bit [15:0] tone_reset();
    int n;
    int half;
    n = 0;
    while ((1 << n) < NFFT) n++;
    half = (n % 2 == 1) ? NFFT : NFFT / 2;
    return half > 65535 ? 16'hFFFF : 16'(half);
  endfunction

  // model state
  bit m_rstq;
  bit m_pready, m_pslverr;
  bit [31:0] m_prdata;
  bit [ 3:0] m_clip_clear;
  bit s_los, s_los_p, s_fe, s_cdd, s_cdf, s_cdf_p, s_tl, s_tloss, s_gb, s_eq, s_fod;
  bit s_fs, s_fl, s_dg, s_dg_p, s_slip, s_mv;
  bit [11:0] s_cd;
  bit [19:0] s_fo;
  bit [31:0] s_sig, s_noise;
  bit [1:0] shd_mod, act_mod, shd_cdm, act_cdm;
  bit shd_pil, act_pil;
  bit [11:0] shd_span, act_span;
  bit [4:0] shd_skew[4], act_skew[4];
  bit [15:0] shd_los, act_los, shd_tone, act_tone;
  bit [3:0] shd_foe, act_foe, shd_pa, act_pa;
  bit [19:0] shd_rde, act_rde, shd_dd, act_dd;
  bit [19:0] shd_to[1:8], act_to[1:8];
  bit [9:0] m_int, m_ien;
  bit [4:0] m_err;
  bit [31:0] m_slip, m_retry, m_snr_lat;
  bit [19:0] m_fo_lat;
  bit [11:0] m_cd_lat;
  bit m_restart;
  bit [3:0] m_state;
  bit [2:0] m_cause;
  int m_d;
  bit m_to_seen, m_dw_seen, m_erase;
  bit m_pipe_v[5];
  bit [31:0] m_pipe[5];
  bit [31:0] m_snr;
  int m_timeouts = 0;

  function automatic bit [19:0] to_reset(int state);
    case (state)
      1: return 20'(256 * SCALE);
      2: return 20'(6000 * SCALE);
      3: return 20'(1024 * SCALE);
      4: return 20'(4096 * SCALE);
      5: return 20'(512 * SCALE > 2048 ? 512 * SCALE : 2048);
      6: return 20'(1024 * SCALE);
      7: return 20'(768 * SCALE);
      default: return 20'(1024 * SCALE);
    endcase
  endfunction

  task automatic model_reset();
    m_pready = 0;
    m_pslverr = 0;
    m_prdata = 0;
    m_clip_clear = 0;
    {s_los, s_los_p, s_fe, s_cdd, s_cdf, s_cdf_p, s_tl, s_tloss, s_gb, s_eq, s_fod} = 0;
    {s_fs, s_fl, s_dg, s_dg_p, s_slip, s_mv} = 0;
    shd_mod = 0;
    act_mod = 0;
    shd_cdm = 0;
    act_cdm = 0;
    shd_pil = 0;
    act_pil = 0;
    shd_span = 0;
    act_span = 0;
    for (int i = 0; i < 4; i++) begin
      shd_skew[i] = 0;
      act_skew[i] = 0;
    end
    shd_los  = 64;
    act_los  = 64;
    shd_tone = tone_reset();
    act_tone = tone_reset();
    shd_foe  = 7;
    act_foe  = 7;
    shd_pa   = 8;
    act_pa   = 8;
    shd_rde  = 20'(256 * SCALE);
    act_rde  = shd_rde;
    shd_dd   = 20'(256 * SCALE);
    act_dd   = shd_dd;
    for (int s = 1; s <= 8; s++) begin
      shd_to[s] = to_reset(s);
      act_to[s] = to_reset(s);
    end
    m_int = 0;
    m_ien = 0;
    m_err = 0;
    m_slip = 0;
    m_retry = 0;
    m_snr_lat = 0;
    m_fo_lat = 0;
    m_cd_lat = 0;
    m_restart = 0;
    m_state = IDLE;
    m_cause = C_NONE;
    m_d = 0;
    m_to_seen = 0;
    m_dw_seen = 0;
    m_erase = 1;
    for (int i = 0; i < 5; i++) m_pipe_v[i] = 0;
    m_snr = 0;
  endtask

  // register decode: exists, writable, read value
  function automatic bit reg_exists(bit [11:0] a, output bit writable);
    writable = 0;
    if (a[1:0] != 0) return 0;
    case (a)
      A_BUILD, A_STATUS, A_SNR, A_FO, A_SLIP, A_RETRY: return 1;
      A_CLIP, A_CLIP + 4, A_CLIP + 8, A_CLIP + 12: return 1;
      A_CD_EST: return CDC_EN != 0;
      A_ACQ, A_INT_STATUS, A_INT_ENABLE, A_MODE, A_SKEW, A_LOS_LEVEL, A_TONE_THR,
      A_FOE_LEN, A_PA_LEN, A_RDE_DWELL, A_DD_DWELL: begin
        writable = 1;
        return 1;
      end
      A_CD_CTRL, A_CD_SPAN: begin
        writable = CDC_EN != 0;
        return CDC_EN != 0;
      end
      default: begin
        for (int s = 1; s <= 8; s++) begin
          if (a == a_timeout(s) && (s != 2 || CDC_EN != 0)) begin
            writable = 1;
            return 1;
          end
        end
        return 0;
      end
    endcase
  endfunction

  function automatic bit value_bad(bit [11:0] a, bit [31:0] v);
    case (a)
      A_MODE: return v[1:0] == 3 || (v[1:0] == 2 && QAM64_EN == 0);
      A_CD_CTRL: return v[1:0] == 3;
      A_SKEW: begin
        for (int i = 0; i < 4; i++) begin
          int f;
          f = int'($signed(v[8*i+:5]));
          if (f > 8 || f < -8) return 1;
        end
        return 0;
      end
      A_ACQ: return v[0] && v[1];
      default: return 0;
    endcase
  endfunction

  function automatic bit [31:0] status_word();
    return {
      11'd0, m_err, 1'b0, m_cause, m_state, 2'd0, s_fs, s_eq, s_tl, s_fe, s_los, m_state == LOCKED
    };
  endfunction

  function automatic bit [31:0] read_value(bit [11:0] a);
    case (a)
      A_BUILD: return {4'd0, 1'b0, 1'b0, QAM64_EN != 0, CDC_EN != 0, 16'(NFFT), 8'(SPC)};
      A_STATUS: return status_word();
      A_ACQ: return 0;
      A_INT_STATUS: return 32'(m_int);
      A_INT_ENABLE: return 32'(m_ien);
      A_MODE: return {27'd0, shd_pil, 2'd0, shd_mod};
      A_CD_CTRL: return 32'(shd_cdm);
      A_CD_SPAN: return 32'(shd_span);
      A_SKEW: return {3'd0, shd_skew[3], 3'd0, shd_skew[2], 3'd0, shd_skew[1], 3'd0, shd_skew[0]};
      A_LOS_LEVEL: return 32'(shd_los);
      A_TONE_THR: return 32'(shd_tone);
      A_FOE_LEN: return 32'(shd_foe);
      A_PA_LEN: return 32'(shd_pa);
      A_RDE_DWELL: return 32'(shd_rde);
      A_DD_DWELL: return 32'(shd_dd);
      A_SNR: return m_snr_lat;
      A_FO: return 32'($signed(m_fo_lat));
      A_CD_EST: return 32'($signed(m_cd_lat));
      A_SLIP: return m_slip;
      A_RETRY: return m_retry;
      A_CLIP: return fe_clip[0];
      A_CLIP + 4: return fe_clip[1];
      A_CLIP + 8: return fe_clip[2];
      A_CLIP + 12: return fe_clip[3];
      default: begin
        for (int s = 1; s <= 8; s++) if (a == a_timeout(s)) return 32'(shd_to[s]);
        return 0;
      end
    endcase
  endfunction

  // one clock of the model, from the values before the edge
  task automatic model_step();
    bit live, setup, action, writable, exists, err, w_ok, r_ok;
    bit start, stop, commit, latch, enter, tfire, lock_in, lock_out;
    bit [3:0] nstate;
    bit [2:0] ncause;
    bit [9:0] events, clear;
    bit [4:0] errs;
    bit adv;
    bit [3:0] adv_to;
    bit [31:0] rv;
    bit hold;
    bit [19:0] cur_to, cur_dw;
    bit [31:0] snr_now;
    bit [ 1:0] mod_now;

    if (!m_rstq) begin
      model_reset();
      m_rstq = rst_n;
      return;
    end

    mod_now = act_mod;
    live = m_rstq && rst_n;
    setup = live && psel && !penable;
    action = live && psel && penable && !m_pready;
    exists = reg_exists(paddr, writable);
    err = pwrite ? (!writable || value_bad(paddr, pwdata)) : !exists;
    w_ok = action && pwrite && !err;
    r_ok = action && !pwrite && !err;
    rv = read_value(paddr);
    start = w_ok && paddr == A_ACQ && pwdata[0];
    stop = w_ok && paddr == A_ACQ && pwdata[1];
    commit = w_ok && paddr == A_ACQ && (pwdata[0] || pwdata[2]);
    latch = (w_ok && paddr == A_ACQ && pwdata[3]) || (r_ok && paddr == A_STATUS);

    // timeout and dwell compares take the active set before this edge
    cur_to = (m_state >= SIGNAL && m_state <= EQ_DD) ? act_to[m_state] : 20'd0;
    cur_dw = (m_state == EQ_RDE) ? act_rde : act_dd;

    // sequencer rules
    hold = m_d >= 4;
    adv = 0;
    adv_to = m_state;
    case (m_state)
      SIGNAL: begin
        adv = !s_los && s_fe;
        adv_to = (CDC_EN != 0 && act_cdm == 2) ? CD_SCAN : TIMING;
      end
      CD_SCAN: begin
        adv = s_cdd;
        adv_to = TIMING;
      end
      TIMING: begin
        adv = s_tl;
        adv_to = EQ_CMA;
      end
      EQ_CMA: begin
        adv = s_eq;
        adv_to = FO_COARSE;
      end
      FO_COARSE: begin
        adv = s_fod;
        adv_to = (act_mod == 1 || act_mod == 2) ? EQ_RDE : FRAME;
      end
      EQ_RDE: begin
        adv = m_dw_seen;
        adv_to = FRAME;
      end
      FRAME: begin
        adv = s_fs;
        adv_to = EQ_DD;
      end
      EQ_DD: begin
        adv = m_dw_seen;
        adv_to = LOCKED;
      end
      default: adv = 0;
    endcase
    nstate = m_state;
    ncause = m_cause;
    enter  = 1;
    tfire  = 0;
    if (start) begin
      nstate = SIGNAL;
      ncause = C_NONE;
    end else if (stop) begin
      nstate = IDLE;
      ncause = C_STOP;
    end else if (m_state >= CD_SCAN && m_state <= LOCKED && s_los) begin
      nstate = SIGNAL;
      ncause = C_LOS;
    end else if (m_state >= EQ_CMA && m_state <= LOCKED && s_gb) begin
      nstate = TIMING;
      ncause = C_OVERFLOW;
    end else if (m_state >= EQ_CMA && m_state <= LOCKED && s_tloss) begin
      nstate = TIMING;
      ncause = C_TIMING;
    end else if ((m_state == EQ_DD || m_state == LOCKED) && s_fl) begin
      nstate = FRAME;
      ncause = C_FRAME;
    end else if (m_state == CD_SCAN && hold && s_cdf) begin
      nstate = SIGNAL;
      ncause = C_CD_FAIL;
    end else if (hold && adv) begin
      nstate = adv_to;
    end else if (m_state >= SIGNAL && m_state <= EQ_DD && m_to_seen) begin
      nstate = SIGNAL;
      ncause = C_TIMEOUT;
      tfire  = 1;
    end else begin
      enter = 0;
    end
    lock_in = enter && nstate == LOCKED && m_state != LOCKED;
    lock_out = enter && m_state == LOCKED && nstate != LOCKED;

    // events
    events = {
      s_dg && !s_dg_p,
      s_tloss,
      s_slip,
      s_fl,
      tfire,
      s_cdf && !s_cdf_p,
      s_gb,
      lock_out,
      lock_in,
      s_los && !s_los_p
    };
    errs = {s_fl, s_tloss, tfire, s_cdf && !s_cdf_p, s_gb};
    clear = (w_ok && paddr == A_INT_STATUS) ? pwdata[9:0] : 10'd0;

    // APB results
    m_pready = action;
    m_pslverr = action && err;
    m_prdata = r_ok ? rv : 0;
    m_clip_clear = 0;
    if (setup && !pwrite && paddr >= A_CLIP && paddr <= A_CLIP + 12 && paddr[1:0] == 0)
      m_clip_clear[(paddr-A_CLIP)/4] = 1;

    // registers
    if (w_ok) begin
      case (paddr)
        A_MODE: begin
          shd_mod = pwdata[1:0];
          shd_pil = pwdata[4];
        end
        A_CD_CTRL: shd_cdm = pwdata[1:0];
        A_CD_SPAN: shd_span = pwdata[11:0];
        A_SKEW: for (int i = 0; i < 4; i++) shd_skew[i] = pwdata[8*i+:5];
        A_LOS_LEVEL: shd_los = pwdata[15:0];
        A_TONE_THR: shd_tone = pwdata[15:0];
        A_FOE_LEN: shd_foe = pwdata[3:0];
        A_PA_LEN: shd_pa = pwdata[3:0];
        A_RDE_DWELL: shd_rde = pwdata[19:0];
        A_DD_DWELL: shd_dd = pwdata[19:0];
        A_INT_ENABLE: m_ien = pwdata[9:0];
        default: for (int s = 1; s <= 8; s++) if (paddr == a_timeout(s)) shd_to[s] = pwdata[19:0];
      endcase
    end
    // the shadow values before this edge are what a commit copies
    if (start) begin
      act_mod = shd_mod;
      act_pil = shd_pil;
      act_cdm = shd_cdm;
    end
    if (commit) begin
      act_span = shd_span;
      for (int i = 0; i < 4; i++) act_skew[i] = shd_skew[i];
      act_los  = shd_los;
      act_tone = shd_tone;
      act_foe  = shd_foe;
      act_pa   = shd_pa;
      act_rde  = shd_rde;
      act_dd   = shd_dd;
      for (int s = 1; s <= 8; s++) act_to[s] = shd_to[s];
    end

    m_int = (m_int & ~clear) | events;
    m_err = (start ? 5'd0 : m_err) | errs;
    if (r_ok && paddr == A_SLIP) m_slip = 32'(s_slip);
    else if (s_slip && m_slip != 32'hFFFF_FFFF) m_slip = m_slip + 1;
    if (r_ok && paddr == A_RETRY) m_retry = 32'(tfire);
    else if (tfire && m_retry != 32'hFFFF_FFFF) m_retry = m_retry + 1;
    if (tfire) m_timeouts++;
    if (latch) begin
      m_snr_lat = m_snr;
      m_fo_lat  = s_fo;
      m_cd_lat  = s_cd;
    end
    m_restart = start;

    m_to_seen = !enter && (m_d >= int'(cur_to)) && m_state >= SIGNAL && m_state <= EQ_DD;
    m_dw_seen = !enter && (m_d >= int'(cur_dw));
    m_d = enter ? 0 : (m_d == 20'hFFFFF ? m_d : m_d + 1);
    m_state = nstate;
    m_cause = ncause;
    m_erase = nstate != LOCKED;

    // SNR pipeline, six edges from the sampled mon_valid, with the active
    // modulation of the clock before the first
    snr_now = {
      snr_word(s_sig[31:16], s_noise[31:16], mod_now), snr_word(s_sig[15:0], s_noise[15:0], mod_now)
    };
    if (m_pipe_v[4]) m_snr = m_pipe[4];
    for (int i = 4; i > 0; i--) begin
      m_pipe_v[i] = m_pipe_v[i-1];
      m_pipe[i]   = m_pipe[i-1];
    end
    m_pipe_v[0] = s_mv;
    m_pipe[0] = snr_now;

    // sampled inputs
    s_los_p = s_los;
    s_cdf_p = s_cdf;
    s_dg_p = s_dg;
    s_los = los;
    s_fe = fe_settled;
    s_cdd = cd_done;
    s_cdf = cd_fail;
    s_tl = tim_lock;
    s_tloss = tim_loss;
    s_gb = gb_overflow;
    s_eq = eq_conv;
    s_fod = fo_done;
    s_fs = frm_sync;
    s_fl = frm_loss;
    s_dg = frm_degen;
    s_slip = frm_slip;
    s_mv = mon_valid;
    m_rstq = rst_n;
  endtask

  always @(posedge clk) begin
    s_cd <= cd_est;
    s_fo <= fo_est;
    s_sig <= sig_pow;
    s_noise <= noise_var;
    model_step();
    if (frm_slip) slip_made <= slip_made + 1;
  end

  // compare every clock
  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cyc, what);
    end
  endtask

  int random_state_clocks[16];

  always @(negedge clk) begin
    bit live;
    live = m_rstq && rst_n;
    if (random_on) random_state_clocks[seq_state]++;
    check(pready == (m_pready && live), $sformatf("pready %b", pready));
    if (pready) begin
      check(pslverr == m_pslverr, $sformatf("pslverr %b", pslverr));
      check(prdata == m_prdata, $sformatf("prdata %h model %h", prdata, m_prdata));
    end else begin
      check(!pslverr, "pslverr without pready");
    end
    check(seq_state == m_state, $sformatf("state %0d model %0d", seq_state, m_state));
    check(force_erase == m_erase, "force_erase");
    check(acq_restart == m_restart, "acq_restart");
    check(irq == |(m_int & m_ien), "irq");
    check(clip_clear == m_clip_clear, "clip_clear");
    check(cfg_mod == act_mod && cfg_pilots == act_pil, "cfg_mod/pilots");
    check(cfg_cd_mode == act_cdm && cfg_cd_span == act_span, "cfg_cd");
    check(cfg_skew == {act_skew[3], act_skew[2], act_skew[1], act_skew[0]}, "cfg_skew");
    check(cfg_los_level == act_los && cfg_tone_thr == act_tone, "cfg_los/tone");
    check(cfg_foe_len == act_foe && cfg_pa_len == act_pa, "cfg_foe/pa");
  end

  // replay trace for the reference model
  // Inputs and outputs are written as they stand in each clock, in the order the model's unit
  // driver reads its inputs, so the replay compares the C++ model with the RTL clock by clock.
  int trace_fd = 0;
  string trace_name;

  initial begin
    if ($value$plusargs("trace=%s", trace_name)) trace_fd = $fopen(trace_name, "w");
  end

  always @(negedge clk) begin
    if (trace_fd != 0) begin
      $fwrite(trace_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", rst_n,
              psel, penable, pwrite, paddr, pwdata, {
              gb_overflow, frm_slip, frm_degen, frm_loss, frm_sync, fo_done, eq_conv, tim_loss,
              tim_lock, cd_fail, cd_done, fe_settled, los}, $signed(fo_est), $signed(cd_est),
              mon_valid, sig_pow, noise_var, fe_clip[0], fe_clip[1], fe_clip[2], fe_clip[3]);
      $fwrite(trace_fd, " | %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", prdata, pready,
              pslverr, irq, seq_state, force_erase, acq_restart, clip_clear, cfg_mod, cfg_cd_mode,
              cfg_cd_span, cfg_skew, cfg_los_level);
    end
  end

  final begin
    if (trace_fd != 0) $fclose(trace_fd);
  end

  // APB driver

  int last_action = 0;

  task automatic xfer(input bit wr, input bit [11:0] a, input bit [31:0] wd, output bit [31:0] rd,
                      output bit err);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = wd;
    @(negedge clk);
    penable = 1;
    check(!pready, "pready in the first access clock");
    @(negedge clk);
    last_action = cyc;
    check(pready, "no pready in the second access clock");
    rd  = prdata;
    err = pslverr;
    if (!wr && !err && a >= A_CLIP && a <= A_CLIP + 12) clip_read[(a-A_CLIP)/4] += rd;
    if (!wr && !err && a == A_SLIP) slip_read += rd;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(bit [11:0] a, bit [31:0] d, bit expect_err = 0);
    bit [31:0] rd;
    bit err;
    xfer(1, a, d, rd, err);
    check(err == expect_err, $sformatf("write %h=%h pslverr %b, expected %b", a, d, err, expect_err
          ));
  endtask

  task automatic rd(bit [11:0] a, output bit [31:0] d, input bit expect_err = 0);
    bit err;
    xfer(0, a, 0, d, err);
    check(err == expect_err, $sformatf("read %h pslverr %b, expected %b", a, err, expect_err));
  endtask

  task automatic rd_expect(bit [11:0] a, bit [31:0] expected);
    bit [31:0] d;
    rd(a, d);
    check(d == expected, $sformatf("read %h = %h, expected %h", a, d, expected));
  endtask

  task automatic clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  // wait for the state given, with a bound
  task automatic wait_state(bit [3:0] st, int bound);
    int start;
    start = cyc;
    while (seq_state != st && cyc - start < bound) @(negedge clk);
    check(seq_state == st, $sformatf("state %0d not reached, at %0d", st, seq_state));
  endtask

  task automatic flags(bit v);
    fe_settled = v;
    cd_done = v;
    tim_lock = v;
    eq_conv = v;
    fo_done = v;
    frm_sync = v;
  endtask

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 0;
    clocks(n);
    rst_n = 1;
  endtask

  // tests

  task automatic test_reset_values();
    bit [31:0] d;
    rd_expect(A_BUILD, {4'd0, 1'b0, 1'b0, QAM64_EN != 0, CDC_EN != 0, 16'(NFFT), 8'(SPC)});
    rd_expect(A_STATUS, 0);
    rd_expect(A_INT_STATUS, 0);
    rd_expect(A_INT_ENABLE, 0);
    rd_expect(A_MODE, 0);
    rd_expect(A_SKEW, 0);
    rd_expect(A_LOS_LEVEL, 64);
    rd_expect(A_TONE_THR, 32'(tone_reset()));
    rd_expect(A_FOE_LEN, 7);
    rd_expect(A_PA_LEN, 8);
    rd_expect(A_RDE_DWELL, 256 * SCALE);
    rd_expect(A_DD_DWELL, 256 * SCALE);
    rd_expect(a_timeout(1), 256 * SCALE);
    rd_expect(a_timeout(3), 1024 * SCALE);
    rd_expect(a_timeout(4), 4096 * SCALE);
    rd_expect(a_timeout(5), 512 * SCALE > 2048 ? 512 * SCALE : 2048);
    rd_expect(a_timeout(6), 1024 * SCALE);
    rd_expect(a_timeout(7), 768 * SCALE);
    rd_expect(a_timeout(8), 1024 * SCALE);
    if (CDC_EN != 0) begin
      rd_expect(a_timeout(2), 6000 * SCALE);
      rd_expect(A_CD_CTRL, 0);
      rd_expect(A_CD_SPAN, 0);
      rd_expect(A_CD_EST, 0);
    end
    rd_expect(A_SNR, 0);
    rd_expect(A_FO, 0);
    rd_expect(A_SLIP, 0);
    rd_expect(A_RETRY, 0);
    rd_expect(A_ACQ, 0);
    check(seq_state == IDLE && force_erase, "IDLE with erase after reset");
  endtask

  task automatic test_errors();
    bit [31:0] d;
    // bad addresses, unaligned, absent features
    rd(12'h018, d, 1);
    rd(12'h022, d, 1);
    rd(12'h080, d, 1);
    rd(12'h10C, d, 1);
    rd(12'hFFC, d, 1);
    rd(A_SNAP_CTRL, d, 1);
    rd(A_SNAP_ADDR, d, 1);
    rd(A_SNAP_DATA, d, 1);
    wr(A_SNAP_CTRL, 1, 1);
    wr(12'h0A4, 5, 1);
    wr(A_MODE + 1, 1, 1);
    // read-only registers
    wr(A_BUILD, 1, 1);
    wr(A_STATUS, 1, 1);
    wr(A_SNR, 1, 1);
    wr(A_FO, 1, 1);
    wr(A_SLIP, 1, 1);
    wr(A_RETRY, 1, 1);
    wr(A_CLIP + 4, 1, 1);
    // values the build lacks
    wr(A_MODE, 32'h13, 1);
    wr(A_MODE, 32'h12, QAM64_EN == 0);
    rd_expect(A_MODE, QAM64_EN != 0 ? 32'h12 : 32'h0);
    wr(A_MODE, 32'h11);
    wr(A_MODE, 32'h3, 1);
    rd_expect(A_MODE, 32'h11);
    wr(A_SKEW, 32'h09_00_00_00, 1);
    wr(A_SKEW, 32'h00_00_17_00, 1);
    wr(A_SKEW, 32'h18_08_1F_01);
    rd_expect(A_SKEW, 32'h18_08_1F_01);
    wr(A_ACQ, 32'h3, 1);
    check(seq_state == IDLE, "ACQ_START with ACQ_STOP changed the state");
    if (CDC_EN != 0) begin
      wr(A_CD_CTRL, 3, 1);
      wr(A_CD_CTRL, 2);
      rd_expect(A_CD_CTRL, 2);
      wr(A_CD_SPAN, 32'hFFF);
      rd_expect(A_CD_SPAN, 32'hFFF);
      wr(A_CD_EST, 0, 1);
    end else begin
      wr(A_CD_CTRL, 2, 1);
      rd(A_CD_CTRL, d, 1);
      wr(A_CD_SPAN, 1, 1);
      rd(A_CD_SPAN, d, 1);
      rd(A_CD_EST, d, 1);
      wr(a_timeout(2), 9, 1);
      rd(a_timeout(2), d, 1);
    end
  endtask

  task automatic test_shadow();
    bit [31:0] d;
    wr(A_TONE_THR, 32'h1234);
    wr(A_MODE, 32'h11);
    clocks(2);
    check(cfg_tone_thr == tone_reset(), "tone threshold changed before COMMIT");
    wr(A_ACQ, 32'h4);
    check(cfg_tone_thr == 16'h1234, "COMMIT did not copy TONE_THR");
    check(cfg_mod == 0 && !cfg_pilots, "COMMIT copied MODE");
    check(seq_state == IDLE, "COMMIT moved the sequencer");
    // a write after COMMIT lands in the shadow only
    wr(A_TONE_THR, 32'h0042);
    rd_expect(A_TONE_THR, 32'h42);
    check(cfg_tone_thr == 16'h1234, "write after COMMIT reached the active set");
  endtask

  // ACQ_START with every flag high walks QPSK to LOCKED as the control
  // chapter's example gives it
  task automatic test_walk();
    int a;
    wr(A_MODE, 0);
    if (CDC_EN != 0) wr(A_CD_CTRL, 0);
    wr(A_DD_DWELL, 10);
    flags(1);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = A_ACQ;
    pwdata = 1;
    @(negedge clk);
    penable = 1;
    @(negedge clk);
    a = cyc;
    check(seq_state == SIGNAL && acq_restart, "SIGNAL and restart after ACQ_START");
    @(negedge clk);
    psel = 0;
    penable = 0;
    check(!acq_restart, "restart longer than one clock");
    while (cyc < a + 5) @(negedge clk);
    check(seq_state == TIMING, "TIMING at A+5");
    while (cyc < a + 10) @(negedge clk);
    check(seq_state == EQ_CMA, "EQ_CMA at A+10");
    while (cyc < a + 15) @(negedge clk);
    check(seq_state == FO_COARSE, "FO_COARSE at A+15");
    while (cyc < a + 20) @(negedge clk);
    check(seq_state == FRAME, "FRAME at A+20");
    while (cyc < a + 25) @(negedge clk);
    check(seq_state == EQ_DD, "EQ_DD at A+25");
    while (cyc < a + 25 + 11) @(negedge clk);
    check(seq_state == EQ_DD, "EQ_DD until A+36");
    @(negedge clk);
    check(seq_state == LOCKED && !force_erase, "LOCKED at A+37");
  endtask

  task automatic test_fallbacks();
    bit [31:0] d;
    wr(A_INT_ENABLE, 32'h3FF);
    rd(A_INT_STATUS, d);
    check(d[1], "LOCK_GAINED not set");
    check(irq, "irq low with LOCK_GAINED enabled");
    wr(A_INT_STATUS, d);
    // frame loss in LOCKED
    @(negedge clk);
    frm_loss = 1;
    @(negedge clk);
    frm_loss = 0;
    @(negedge clk);
    check(seq_state == FRAME, "frame loss did not go to FRAME");
    rd(A_STATUS, d);
    check(d[14:12] == C_FRAME && d[20], "cause FRAME and ERR_FRM_LOSS");
    wait_state(LOCKED, 200);
    // gearbox overflow in LOCKED
    @(negedge clk);
    gb_overflow = 1;
    @(negedge clk);
    gb_overflow = 0;
    @(negedge clk);
    check(seq_state == TIMING, "overflow did not go to TIMING");
    rd(A_STATUS, d);
    check(d[14:12] == C_OVERFLOW && d[16], "cause OVERFLOW and ERR_GB_OVF");
    wait_state(EQ_CMA, 50);
    @(negedge clk);
    tim_loss = 1;
    @(negedge clk);
    tim_loss = 0;
    @(negedge clk);
    check(seq_state == TIMING, "timing loss did not go to TIMING");
    wait_state(FO_COARSE, 50);
    @(negedge clk);
    los = 1;
    @(negedge clk);
    @(negedge clk);
    check(seq_state == SIGNAL, "LOS did not go to SIGNAL");
    clocks(20);
    check(seq_state == SIGNAL, "left SIGNAL with LOS");
    rd(A_STATUS, d);
    check(d[14:12] == C_LOS && d[1], "cause LOS and STATUS.LOS");
    los = 0;
    wait_state(LOCKED, 200);
    wr(A_ACQ, 2);
    check(seq_state == IDLE, "ACQ_STOP did not go to IDLE");
    rd(A_STATUS, d);
    check(d[14:12] == C_STOP && d[0] == 0, "cause STOP");
    rd(A_INT_STATUS, d);
    check(d[2] && d[0] && d[3] && d[6] && d[8],
          "LOCK_LOST, LOS, GB_OVF, FRM_LOSS, TIM_LOSS events");
    wr(A_INT_STATUS, 32'h3FF);
    rd_expect(A_INT_STATUS, 0);
    check(!irq, "irq after clearing");
  endtask

  // a state that times out lasts TIMEOUT + 2 clocks
  task automatic test_timeouts();
    bit [31:0] d;
    int a;
    flags(0);
    wr(A_INT_ENABLE, 32'h20);
    wr(a_timeout(1), 20);
    wr(a_timeout(3), 7);
    rd(A_RETRY, d);
    wr(A_INT_STATUS, 32'h3FF);
    wr(A_ACQ, 32'h1);
    a = last_action;
    while (cyc < a + 21) @(negedge clk);
    check(seq_state == SIGNAL && !irq, "SIGNAL timed out early");
    @(negedge clk);
    check(seq_state == SIGNAL && irq, "SIGNAL timeout not at A+22");
    while (cyc < a + 44) @(negedge clk);
    rd(A_STATUS, d);
    check(d[14:12] == C_TIMEOUT && d[18] && d[11:8] == SIGNAL, "cause TIMEOUT and ERR_TIMEOUT");
    rd(A_RETRY, d);
    check(d == 2, $sformatf("RETRY_CNT %0d after two timeouts", d));
    // TIMING times out after 9 clocks and starts over from SIGNAL
    fe_settled = 1;
    wait_state(TIMING, 60);
    a = cyc;
    while (cyc < a + 8) @(negedge clk);
    check(seq_state == TIMING, "TIMING left early");
    @(negedge clk);
    check(seq_state == SIGNAL, "TIMING timeout not after 9 clocks");
    // a commit that lowers the timeout mid-state
    wr(a_timeout(1), 1000);
    wr(A_ACQ, 32'h4);
    fe_settled = 0;
    wr(A_ACQ, 32'h1);
    clocks(30);
    check(seq_state == SIGNAL, "SIGNAL left with a long timeout");
    wr(a_timeout(1), 3);
    wr(A_ACQ, 32'h4);
    @(negedge clk);
    @(negedge clk);
    check(seq_state == SIGNAL && irq, "lowered timeout did not act");
    wr(A_ACQ, 32'h2);
    wr(A_INT_STATUS, 32'h3FF);
    wr(a_timeout(1), 256 * SCALE);
    wr(a_timeout(3), 1024 * SCALE);
    wr(A_ACQ, 32'h4);
    rd(A_RETRY, d);
  endtask

  task automatic test_scan_and_rde();
    bit [31:0] d;
    int a;
    flags(0);
    fe_settled = 1;
    wr(A_MODE, 32'h1);
    wr(A_RDE_DWELL, 12);
    if (CDC_EN != 0) begin
      wr(A_CD_CTRL, 2);
      wr(A_ACQ, 32'h1);
      wait_state(CD_SCAN, 20);
      clocks(10);
      check(seq_state == CD_SCAN, "left CD_SCAN without done");
      cd_fail = 1;
      @(negedge clk);
      cd_fail = 0;
      @(negedge clk);
      @(negedge clk);
      check(seq_state == SIGNAL, "cd_fail did not go to SIGNAL");
      rd(A_STATUS, d);
      check(d[14:12] == C_CD_FAIL && d[17], "cause CD_FAIL and ERR_CD_FAIL");
      wait_state(CD_SCAN, 20);
      cd_done = 1;
      wait_state(TIMING, 20);
      // held and manual settings skip the scan
      wr(A_CD_CTRL, 1);
      wr(A_ACQ, 32'h1);
      wait_state(TIMING, 20);
      check(cyc - last_action == 5, "held setting did not skip CD_SCAN");
    end else begin
      wr(A_ACQ, 32'h1);
      wait_state(TIMING, 20);
      check(cyc - last_action == 5, "CD_SCAN not skipped without the compensator");
    end
    flags(1);
    wait_state(FO_COARSE, 40);
    @(negedge clk);
    wait_state(EQ_RDE, 20);
    a = cyc;
    wait_state(FRAME, 40);
    check(cyc - a == 14, $sformatf("EQ_RDE lasted %0d clocks, expected 14", cyc - a));
    wait_state(LOCKED, 100);
    wr(A_ACQ, 32'h2);
  endtask

  task automatic test_collisions();
    bit [31:0] d;
    flags(0);
    wr(A_INT_STATUS, 32'h3FF);
    rd(A_SLIP, d);
    // INT_STATUS clear in the clock of a new slip event
    fork
      wr(A_INT_STATUS, 32'h80);
      begin
        @(negedge clk);
        frm_slip = 1;
        @(negedge clk);
        frm_slip = 0;
      end
    join
    rd_expect(A_INT_STATUS, 32'h80);
    wr(A_INT_STATUS, 32'h80);
    rd_expect(A_INT_STATUS, 32'h0);
    // SLIP_CNT read in the clock of an increment
    repeat (3) begin
      @(negedge clk);
      frm_slip = 1;
      @(negedge clk);
      frm_slip = 0;
    end
    fork
      rd_expect(A_SLIP, 4);
      begin
        @(negedge clk);
        frm_slip = 1;
        @(negedge clk);
        frm_slip = 0;
      end
    join
    rd_expect(A_SLIP, 1);
    rd_expect(A_SLIP, 0);
    // CLIP_CNT read in the clock of an FE increment
    for (int k = 0; k < 4; k++) begin
      rd(A_CLIP + 12'(4 * k), d);
      repeat (5 + k) begin
        @(negedge clk);
        clip_inc[k] = 1;
        @(negedge clk);
        clip_inc[k] = 0;
      end
      fork
        rd_expect(A_CLIP + 12'(4 * k), 5 + k);
        begin
          @(negedge clk);
          @(negedge clk);
          clip_inc[k] = 1;
          @(negedge clk);
          clip_inc[k] = 0;
        end
      join
      rd_expect(A_CLIP + 12'(4 * k), 1);
    end
    // a sticky error set at the action edge of ACQ_START stays set
    fork
      wr(A_ACQ, 32'h1);
      begin
        @(negedge clk);
        gb_overflow = 1;
        @(negedge clk);
        gb_overflow = 0;
      end
    join
    rd(A_STATUS, d);
    check(d[16], "sticky error cleared by ACQ_START in its own clock");
    wr(A_ACQ, 32'h1);
    rd(A_STATUS, d);
    check(!d[16], "ACQ_START did not clear the sticky error");
    wr(A_ACQ, 32'h2);
  endtask

  task automatic snr_report(input bit [31:0] sig, input bit [31:0] noise);
    sig_pow   = sig;
    noise_var = noise;
    @(negedge clk);
    mon_valid = 1;
    @(negedge clk);
    mon_valid = 0;
  endtask

  task automatic test_monitors();
    bit [31:0] d;
    // the 16QAM example of the control chapter in X, Y below its noise
    wr(A_MODE, 32'h1);
    wr(A_ACQ, 32'h1);
    fo_est = 20'hFFFF0;
    cd_est = 12'h800;
    snr_report({16'd100, 16'd29497}, {16'd20000, 16'd256});
    clocks(8);
    rd_expect(A_SNR, 0);
    rd(A_STATUS, d);
    rd_expect(A_SNR, {16'h8000, 16'd4612});
    rd_expect(A_FO, 32'hFFFF_FFF0);
    if (CDC_EN != 0) rd_expect(A_CD_EST, 32'hFFFF_F800);
    fo_est = 20'h00123;
    clocks(2);
    rd_expect(A_FO, 32'hFFFF_FFF0);
    wr(A_ACQ, 32'h8);
    rd_expect(A_FO, 32'h0000_0123);
    // signal power equal to the noise, and no noise at all
    snr_report({16'd500, 16'd29497}, {16'd500, 16'd0});
    clocks(8);
    wr(A_ACQ, 32'h8);
    rd(A_SNR, d);
    check(d[31:16] == 16'h8000, $sformatf("SNR Y %h with signal equal to noise", d[31:16]));
    check($signed(d[15:0]) == snr_word(16'd29497, 16'd0, 2'd1), $sformatf(
          "SNR X %0d with zero noise", $signed(d[15:0])));
    // QPSK, 18.06 dB, and 64QAM, 20.40 dB
    wr(A_MODE, 32'h0);
    wr(A_ACQ, 32'h1);
    snr_report({16'd4160, 16'd4160}, {16'd64, 16'd64});
    clocks(8);
    wr(A_ACQ, 32'h8);
    rd_expect(A_SNR, {16'd4624, 16'd4624});
    if (QAM64_EN != 0) begin
      wr(A_MODE, 32'h2);
      wr(A_ACQ, 32'h1);
      snr_report({16'd38566, 16'd38566}, {16'd150, 16'd150});
      clocks(8);
      wr(A_ACQ, 32'h8);
      rd_expect(A_SNR, {16'd5223, 16'd5223});
    end
    wr(A_MODE, 32'h1);
    wr(A_ACQ, 32'h2);
  endtask

  task automatic test_accounting();
    bit [31:0] d;
    for (int k = 0; k < 4; k++) rd(A_CLIP + 12'(4 * k), d);
    rd(A_SLIP, d);
    for (int k = 0; k < 4; k++) begin
      check(clip_read[k] == clip_made[k], $sformatf(
            "clips of %0d: %0d read, %0d made", k, clip_read[k], clip_made[k]));
    end
    check(slip_read == slip_made, $sformatf("slips: %0d read, %0d made", slip_read, slip_made));
  endtask

  // reset alone, in mid-transfer, and an access in the first clock after it
  task automatic test_reset_cases();
    bit [31:0] d;
    wr(A_INT_ENABLE, 32'h3FF);
    wr(A_TONE_THR, 32'h777);
    do_reset(3);
    rd_expect(A_BUILD, {4'd0, 1'b0, 1'b0, QAM64_EN != 0, CDC_EN != 0, 16'(NFFT), 8'(SPC)});
    rd_expect(A_TONE_THR, 32'(tone_reset()));
    rd_expect(A_INT_ENABLE, 0);
    // reset in the first access clock of a write: the write must not act
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = A_TONE_THR;
    pwdata = 32'h999;
    @(negedge clk);
    penable = 1;
    rst_n   = 0;
    clocks(4);
    check(!pready, "pready in reset");
    psel = 0;
    penable = 0;
    rst_n = 1;
    rd_expect(A_TONE_THR, 32'(tone_reset()));
    // an access phase held through reset completes after it
    @(negedge clk);
    rst_n = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = A_BUILD;
    @(negedge clk);
    penable = 1;
    clocks(3);
    check(!pready, "pready in reset");
    rst_n = 1;
    @(negedge clk);
    check(!pready, "pready in the clock after reset");
    @(negedge clk);
    check(pready && !pslverr, "held access did not complete");
    check(prdata == {4'd0, 1'b0, 1'b0, QAM64_EN != 0, CDC_EN != 0, 16'(NFFT), 8'(SPC)},
          "held access read data");
    @(negedge clk);
    psel = 0;
    penable = 0;
    // first access right in the clock after release
    @(negedge clk);
    rst_n = 0;
    clocks(2);
    rst_n = 1;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = A_STATUS;
    @(negedge clk);
    penable = 1;
    @(negedge clk);
    check(pready && !pslverr, "first access after reset did not complete with one wait state");
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  // random traffic against the model, with status noise and a reset in it

  task automatic status_noise();
    while (random_on) begin
      @(negedge clk);
      if (los) los = $urandom_range(4) != 0;
      else los = $urandom_range(299) == 0;
      if ($urandom_range(99) < 5) fe_settled = $urandom_range(99) < 85;
      if ($urandom_range(99) < 5) cd_done = $urandom_range(99) < 85;
      cd_fail = $urandom_range(499) == 0;
      if ($urandom_range(99) < 5) tim_lock = $urandom_range(99) < 85;
      tim_loss = $urandom_range(999) == 0;
      gb_overflow = $urandom_range(999) == 0;
      if ($urandom_range(99) < 5) eq_conv = $urandom_range(99) < 85;
      if ($urandom_range(99) < 5) fo_done = $urandom_range(99) < 85;
      if ($urandom_range(99) < 5) frm_sync = $urandom_range(99) < 85;
      frm_loss = $urandom_range(999) == 0;
      if ($urandom_range(99) < 5) frm_degen = $urandom_range(1);
      frm_slip  = $urandom_range(49) == 0;
      mon_valid = $urandom_range(99) == 0;
      sig_pow   = $urandom;
      noise_var = $urandom >> $urandom_range(16);
      if ($urandom_range(9) == 0) fo_est = 20'($urandom);
      if ($urandom_range(9) == 0) cd_est = 12'($urandom);
      clip_inc = 4'($urandom) & 4'($urandom);
    end
    flags(0);
    {los, cd_fail, tim_loss, gb_overflow, frm_loss, frm_degen, frm_slip, mon_valid} = 0;
    clip_inc = 0;
  endtask

  function automatic bit [11:0] random_addr();
    bit [11:0] table_addr[] = '{
        A_BUILD,
        A_STATUS,
        A_ACQ,
        A_INT_STATUS,
        A_INT_ENABLE,
        A_MODE,
        A_CD_CTRL,
        A_CD_SPAN,
        A_SKEW,
        A_LOS_LEVEL,
        A_TONE_THR,
        A_FOE_LEN,
        A_PA_LEN,
        A_RDE_DWELL,
        A_DD_DWELL,
        12'h084,
        12'h088,
        12'h08C,
        12'h090,
        12'h094,
        12'h098,
        12'h09C,
        12'h0A0,
        A_SNR,
        A_FO,
        A_CD_EST,
        A_SLIP,
        A_RETRY,
        12'h120,
        12'h124,
        12'h128,
        12'h12C,
        A_SNAP_DATA
    };
    case ($urandom_range(
        19
    ))
      0: return 12'($urandom);
      1: return table_addr[$urandom_range(table_addr.size()-1)] | 12'($urandom_range(3));
      default: return table_addr[$urandom_range(table_addr.size()-1)];
    endcase
  endfunction

  function automatic bit [31:0] random_data(bit [11:0] a);
    case (a)
      A_ACQ: begin
        case ($urandom_range(
            15
        ))
          0: return 32'h2;
          1: return 32'h3;
          2, 3, 4, 5, 6, 7: return 32'h1 | (32'($urandom_range(3)) << 2);
          default: return 32'($urandom_range(3)) << 2;
        endcase
      end
      A_MODE, A_CD_CTRL: return $urandom & 32'h13;
      A_SKEW: return $urandom & 32'h1F1F1F1F;
      A_INT_STATUS: return $urandom;
      default: begin
        if (a >= 12'h084 && a <= 12'h0A0) return 32'($urandom_range(300));
        if (a == A_RDE_DWELL || a == A_DD_DWELL) return 32'($urandom_range(60));
        return $urandom;
      end
    endcase
  endfunction

  task automatic test_random();
    bit [31:0] d;
    bit err;
    bit [11:0] a;
    random_on = 1;
    fork
      status_noise();
      begin
        for (int n = 0; n < RANDOM_XFERS; n++) begin
          a = random_addr();
          xfer($urandom_range(1), a, random_data(a), d, err);
          if ($urandom_range(3) == 0) clocks($urandom_range(20));
          if (n == RANDOM_XFERS / 2) do_reset(2);
        end
        random_on = 0;
      end
    join
    clocks(4);
  endtask

  // the customer's bring-up sequence, polling STATUS and then reading the
  // monitors without MON_LATCH
  task automatic test_firmware();
    bit [31:0] d;
    int polls;
    flags(1);
    fo_est = 20'h01234;
    cd_est = 12'h180;
    wr(A_MODE, 32'h2 | 32'h10, QAM64_EN == 0);
    wr(A_CD_CTRL, 32'h2, CDC_EN == 0);
    wr(A_ACQ, 32'h1);
    snr_report({16'd16450, 16'd38566}, {16'd1000, 16'd150});
    polls = 0;
    do begin
      rd(A_STATUS, d);
      polls++;
    end while (!d[0] && polls < 100);
    check(d[0], "firmware never saw LOCKED");
    check(cfg_mod == (QAM64_EN != 0 ? 2'd2 : 2'd1) && cfg_pilots == (QAM64_EN != 0),
          "firmware MODE not active");
    // 64QAM, or 16QAM where the MODE write was refused
    if (QAM64_EN != 0) rd_expect(A_SNR, {16'd2095, 16'd5223});
    else rd_expect(A_SNR, {16'd2384, 16'd5512});
    rd_expect(A_FO, 32'h0000_1234);
    if (CDC_EN != 0) rd_expect(A_CD_EST, 32'h180);
    else rd(A_CD_EST, d, 1);
    rd_expect(A_SLIP, 0);
    // ACQ_START and ACQ_STOP from LOCKED both count as losing lock
    wr(A_INT_STATUS, 32'h3FF);
    wr(A_ACQ, 32'h1);
    rd(A_INT_STATUS, d);
    check((d & 32'h6) == 32'h4, $sformatf("LOCK_LOST after ACQ_START from LOCKED, INT_STATUS %h", d
          ));
    wait_state(LOCKED, 200);
    wr(A_INT_STATUS, 32'h3FF);
    wr(A_ACQ, 32'h2);
    rd(A_INT_STATUS, d);
    check((d & 32'h6) == 32'h4, $sformatf("LOCK_LOST after ACQ_STOP from LOCKED, INT_STATUS %h", d
          ));
  endtask

  initial begin
    bit [31:0] d;
    process::self().srandom(SEED);
    model_reset();
    m_rstq = 0;
    do_reset(4);
    clocks(2);
    test_reset_values();
    test_errors();
    test_shadow();
    test_walk();
    test_fallbacks();
    test_timeouts();
    test_scan_and_rde();
    test_collisions();
    test_monitors();
    test_firmware();
    test_accounting();
    test_reset_cases();
    test_random();
    $display("cycles %0d checks %0d errors %0d", cyc, checks, errors);
    $write("random phase clocks per state:");
    for (int st = 0; st < 10; st++) $write(" %0d", random_state_clocks[st]);
    $write("\n");
    if (errors == 0)
      $display("PASS ctl_unit SPC=%0d CDC_EN=%0d QAM64_EN=%0d", SPC, CDC_EN, QAM64_EN);
    else $display("FAIL ctl_unit: %0d errors", errors);
    $finish;
  end

endmodule
