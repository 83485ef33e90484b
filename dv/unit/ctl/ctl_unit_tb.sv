// Stimulus and trace for dvk_ctl; replay.py checks the trace against the reference model
module ctl_unit_tb;

  parameter int SPC = 8;
  parameter int NFFT = 32;
  parameter int CDC_EN = 1;
  parameter int QAM64_EN = 1;
  parameter int SNAP_EN = 1;
  parameter int SEED = 1;
  parameter int RANDOM_XFERS = 3000;

  localparam int WATCHDOG = 600000;
  localparam int TAP_BITS = 4 * 15 * 2 * 12;
  localparam int FE_ENTRIES = 4 * SPC;
  localparam int SYM_ENTRIES = 2 * SPC;

  // states
  localparam bit [3:0] IDLE = 0, SIGNAL = 1, CD_SCAN = 2, TIMING = 3, EQ_CMA = 4;
  localparam bit [3:0] FO_COARSE = 5, EQ_RDE = 6, FRAME = 7, EQ_DD = 8, LOCKED = 9;

  // addresses
  localparam bit [11:0] A_BUILD = 12'h000, A_STATUS = 12'h004, A_ACQ = 12'h008;
  localparam bit [11:0] A_INT_STATUS = 12'h00C, A_INT_ENABLE = 12'h010;
  localparam bit [11:0] A_MODE = 12'h020, A_CD_CTRL = 12'h024, A_CD_SPAN = 12'h028;
  localparam bit [11:0] A_SKEW = 12'h02C, A_LOS_LEVEL = 12'h030, A_TONE_THR = 12'h034;
  localparam bit [11:0] A_FOE_LEN = 12'h038, A_PA_LEN = 12'h03C;
  localparam bit [11:0] A_RDE_DWELL = 12'h040, A_DD_DWELL = 12'h044, A_EQ_CTRL = 12'h048;
  localparam bit [11:0] A_DQ_THR = 12'h04C, A_DQ_WIN = 12'h050, A_CPR_CTRL = 12'h054;
  localparam bit [11:0] A_SNR = 12'h100, A_FO = 12'h104, A_CD_EST = 12'h108, A_DGD = 12'h10C;
  localparam bit [11:0] A_SLIP = 12'h110, A_RETRY = 12'h114, A_RESEED = 12'h118, A_DQ_CNT = 12'h11C;
  localparam bit [11:0] A_CLIP = 12'h120;
  localparam bit [11:0] A_SNAP_CTRL = 12'h200, A_SNAP_ADDR = 12'h204, A_SNAP_DATA = 12'h208;

  // ACQ_CTRL bits
  localparam bit [31:0] START = 32'h1, STOP = 32'h2, COMMIT = 32'h4, LATCH = 32'h8;

  function automatic bit [11:0] a_timeout(int state);
    return 12'h080 + 12'(4 * state);
  endfunction

  // clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   stalls = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL ctl_unit: watchdog at cycle %0d", cyc);
      $finish;
    end
  end

  // stimulus
  logic psel = 0, penable = 0, pwrite = 0;
  logic [11:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic los = 0, fe_settled = 0, cd_done = 0, cd_fail = 0, tim_lock = 0, tim_loss = 0;
  logic gb_overflow = 0, eq_conv = 0, fo_done = 0, frm_sync = 0, frm_loss = 0;
  logic frm_degen = 0, mon_valid = 0, tap_limit = 0, reseed_event = 0;
  logic [ 1:0] frm_slip = 0;
  logic [11:0] cd_est = 0;
  logic [19:0] fo_est = 0;
  logic [31:0] sig_pow = 0, noise_var = 0;
  logic [3:0] clip_inc = 0;
  logic dq_valid = 0;
  logic [15:0] dq_level = 0;
  logic [1:0] pa_mode = 0;
  logic [25:0] tb_offset = 0;
  logic [TAP_BITS-1:0] tap_data = '0;
  logic fe_valid = 0, meq_valid = 0, cpr_valid = 0;
  logic [FE_ENTRIES*20-1:0] fe_data = '0;
  logic [SYM_ENTRIES*20-1:0] meq_data = '0, cpr_data = '0;
  bit streams_on = 0;
  int stream_gap = 0;

  wire [31:0] prdata;
  wire pready, pslverr, irq, acq_restart, cfg_pilots, force_erase;
  wire cfg_recentre_en, cfg_reseed_en, cfg_track_en, cfg_wj_en;
  wire [4:0] cfg_wj_thr;
  wire [3:0] seq_state, clip_clear, cfg_foe_len, cfg_pa_len;
  wire [1:0] cfg_mod, cfg_cd_mode;
  wire [19:0] cfg_skew;
  wire [15:0] cfg_los_level, cfg_tone_thr;
  wire [11:0] cfg_cd_span;
  wire [7:0] cfg_cd_range;
  wire [127:0] clip_cnt;

  // FE clip counters, restarted by clip_clear with the increment of that clock
  logic [31:0] fe_clip[4];

  initial for (int i = 0; i < 4; i++) fe_clip[i] = 0;

  always @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      fe_clip[i] <= (clip_clear[i] ? 32'd0 : fe_clip[i]) + 32'(clip_inc[i]);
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
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .acq_restart    (acq_restart),
      .seq_state      (seq_state),
      .cfg_mod        (cfg_mod),
      .cfg_pilots     (cfg_pilots),
      .cfg_skew       (cfg_skew),
      .cfg_los_level  (cfg_los_level),
      .clip_clear     (clip_clear),
      .cfg_cd_mode    (cfg_cd_mode),
      .cfg_cd_span    (cfg_cd_span),
      .cfg_cd_range   (cfg_cd_range),
      .cfg_tone_thr   (cfg_tone_thr),
      .cfg_foe_len    (cfg_foe_len),
      .cfg_pa_len     (cfg_pa_len),
      .cfg_recentre_en(cfg_recentre_en),
      .cfg_reseed_en  (cfg_reseed_en),
      .cfg_track_en   (cfg_track_en),
      .cfg_wj_en      (cfg_wj_en),
      .cfg_wj_thr     (cfg_wj_thr),
      .force_erase    (force_erase),
      .los            (los),
      .fe_settled     (fe_settled),
      .clip_cnt       (clip_cnt),
      .cd_est         (cd_est),
      .cd_done        (cd_done),
      .cd_fail        (cd_fail),
      .tim_lock       (tim_lock),
      .tim_loss       (tim_loss),
      .gb_overflow    (gb_overflow),
      .eq_conv        (eq_conv),
      .tap_limit      (tap_limit),
      .reseed_event   (reseed_event),
      .dq_valid       (dq_valid),
      .dq_level       (dq_level),
      .pa_mode        (pa_mode),
      .fo_est         (fo_est),
      .fo_done        (fo_done),
      .frm_sync       (frm_sync),
      .frm_loss       (frm_loss),
      .frm_degen      (frm_degen),
      .frm_slip       (frm_slip),
      .frm_tb_offset  (tb_offset),
      .mon_valid      (mon_valid),
      .sig_pow        (sig_pow),
      .noise_var      (noise_var),
      .s_tap_data     (tap_data),
      .s_fe_valid     (fe_valid),
      .s_fe_data      (fe_data),
      .s_meq_valid    (meq_valid),
      .s_meq_data     (meq_data),
      .s_cpr_valid    (cpr_valid),
      .s_cpr_data     (cpr_data)
  );

  // capture start and busy, for the replay's coverage count only
  logic cov_snap_start, cov_snap_busy;

  generate
    if (SNAP_EN != 0) begin : gen_cov
      assign cov_snap_start = dut.gen_snap.u_snap.start;
      assign cov_snap_busy  = dut.gen_snap.u_snap.busy_reg;
    end else begin : gen_no_cov
      assign cov_snap_start = 1'b0;
      assign cov_snap_busy  = 1'b0;
    end
  endgenerate

  // trace
  // One line per clock, written at the edge that ends it: the inputs, the tap
  // bus when it changed, the three snapshot streams when valid, the outputs and
  // the coverage bits, separated by '|'.
  int trace_fd = 0;
  string trace_name;
  logic [TAP_BITS-1:0] traced_taps;
  bit taps_traced = 0;

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) trace_name = "trace.txt";
    trace_fd = $fopen(trace_name, "w");
    if (trace_fd == 0) begin
      $display("FAIL ctl_unit: cannot open %s", trace_name);
      $finish;
    end
  end

  function automatic int part(logic [9:0] v);
    return int'($signed(v));
  endfunction

  function automatic int tap_part(logic [11:0] v);
    return int'($signed(v));
  endfunction

  always @(posedge clk) begin
    $fwrite(trace_fd,
            "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d |",
            rst_n, psel, penable, pwrite, paddr, pwdata, {
            reseed_event, tap_limit, frm_slip[1], gb_overflow, frm_slip[0], frm_degen, frm_loss,
            frm_sync, fo_done, eq_conv, tim_loss, tim_lock, cd_fail, cd_done, fe_settled, los},
            $signed(fo_est), $signed(cd_est), mon_valid, sig_pow, noise_var, fe_clip[0], fe_clip[1],
            fe_clip[2], fe_clip[3], dq_valid, dq_level, pa_mode, tb_offset[12:0], tb_offset[25:13]);
    if (!taps_traced || tap_data != traced_taps) begin
      for (int k = 0; k < 60; k++)
      $fwrite(trace_fd, " %0d %0d", tap_part(tap_data[k*24+:12]), tap_part(tap_data[k*24+12+:12]));
      traced_taps = tap_data;
      taps_traced = 1;
    end else $fwrite(trace_fd, " -");
    $fwrite(trace_fd, " |");
    if (fe_valid)
      for (int k = 0; k < FE_ENTRIES; k++)
      $fwrite(trace_fd, " %0d %0d", part(fe_data[k*20+:10]), part(fe_data[k*20+10+:10]));
    else $fwrite(trace_fd, " -");
    $fwrite(trace_fd, " |");
    if (meq_valid)
      for (int k = 0; k < SYM_ENTRIES; k++)
      $fwrite(trace_fd, " %0d %0d", part(meq_data[k*20+:10]), part(meq_data[k*20+10+:10]));
    else $fwrite(trace_fd, " -");
    $fwrite(trace_fd, " |");
    if (cpr_valid)
      for (int k = 0; k < SYM_ENTRIES; k++)
      $fwrite(trace_fd, " %0d %0d", part(cpr_data[k*20+:10]), part(cpr_data[k*20+10+:10]));
    else $fwrite(trace_fd, " -");
    $fwrite(
        trace_fd,
        " | %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d | %0d %0d\n",
        prdata, pready, pslverr, irq, seq_state, force_erase, acq_restart, clip_clear, cfg_mod,
        cfg_pilots, cfg_cd_mode, cfg_cd_span, cfg_cd_range, cfg_skew, cfg_los_level, cfg_tone_thr,
        cfg_foe_len, cfg_pa_len, cfg_recentre_en, cfg_reseed_en, cfg_track_en, cfg_wj_en,
        cfg_wj_thr, cov_snap_start, cov_snap_busy);
  end

  final begin
    if (trace_fd != 0) $fclose(trace_fd);
  end

  // snapshot streams: random entries, valid with a random gap
  always @(negedge clk) begin
    if (streams_on) begin
      fe_valid  <= stream_gap == 0 || $urandom_range(stream_gap) == 0;
      meq_valid <= stream_gap == 0 || $urandom_range(stream_gap) == 0;
      cpr_valid <= stream_gap == 0 || $urandom_range(stream_gap) == 0;
      for (int k = 0; k < FE_ENTRIES; k++) fe_data[k*20+:20] <= 20'($urandom);
      for (int k = 0; k < SYM_ENTRIES; k++) begin
        meq_data[k*20+:20] <= 20'($urandom);
        cpr_data[k*20+:20] <= 20'($urandom);
      end
    end else begin
      fe_valid  <= 0;
      meq_valid <= 0;
      cpr_valid <= 0;
    end
  end

  // APB master. A transfer starts at a falling edge and returns at the falling
  // edge after its completion, so two calls in a row are back to back.
  task automatic xfer(input bit wr, input bit [11:0] a, input bit [31:0] wd, output bit [31:0] rd,
                      output bit err);
    int wait_clocks;
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = wd;
    @(negedge clk);
    penable = 1;
    wait_clocks = 0;
    do begin
      @(negedge clk);
      wait_clocks++;
    end while (!pready && wait_clocks < 8);
    if (!pready) stalls++;
    rd  = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(bit [11:0] a, bit [31:0] d);
    bit [31:0] rd;
    bit err;
    xfer(1, a, d, rd, err);
  endtask

  task automatic rd(bit [11:0] a);
    bit [31:0] d;
    bit err;
    xfer(0, a, 0, d, err);
  endtask

  task automatic rd_value(bit [11:0] a, output bit [31:0] d);
    bit err;
    xfer(0, a, 0, d, err);
  endtask

  task automatic clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_state(bit [3:0] st, int bound);
    int start;
    start = cyc;
    while (seq_state != st && cyc - start < bound) @(negedge clk);
  endtask

  task automatic pulse(ref logic sig);
    sig = 1;
    @(negedge clk);
    sig = 0;
  endtask

  task automatic do_reset(int n);
    rst_n = 0;
    clocks(n);
    rst_n = 1;
  endtask

  // every word of the map and a little beyond, with a few unaligned ones
  task automatic read_map();
    for (int a = 0; a < 12'h300; a += 4) rd(12'(a));
    rd(12'hFFC);
    rd(12'h801);
    for (int o = 1; o < 4; o++) begin
      rd(A_STATUS + 12'(o));
      rd(A_SLIP + 12'(o));
    end
  endtask

  task automatic write_map(bit [31:0] d);
    for (int a = 0; a < 12'h300; a += 4) begin
      if (a != A_ACQ || (d & 3) == 3) wr(12'(a), d);
    end
    wr(12'hFFC, d);
  endtask

  task automatic restore_defaults();
    wr(A_ACQ, STOP);
    wr(A_MODE, 0);
    if (CDC_EN != 0) wr(A_CD_CTRL, 0);
    wr(A_SKEW, 0);
    wr(A_RDE_DWELL, 8);
    wr(A_DD_DWELL, 10);
    for (int s = 1; s <= 8; s++) wr(a_timeout(s), 60);
    wr(A_DQ_THR, {16'd1843, 16'd1229});
    wr(A_DQ_WIN, 32);
    wr(A_ACQ, COMMIT);
    wr(A_INT_ENABLE, 32'hFFF);
    wr(A_INT_STATUS, 32'hFFFF_FFFF);
  endtask

  // reset values, every register written with all ones, zeros and two patterns
  task automatic test_registers();
    read_map();
    write_map(32'hFFFF_FFFF);
    read_map();
    write_map(32'h5555_5555);
    read_map();
    write_map(32'hAAAA_AAAA);
    read_map();
    write_map(32'h0000_0000);
    read_map();
    do_reset(2);
    read_map();
  endtask

  // the value checks of MODE, CD_CTRL, SKEW, ACQ_CTRL and SNAP_CTRL
  task automatic test_values();
    for (int m = 0; m < 4; m++) begin
      wr(A_MODE, 32'(m) | 32'h10);
      rd(A_MODE);
    end
    for (int m = 0; m < 4; m++) begin
      wr(A_CD_CTRL, 32'(m) | 32'h2A00);
      rd(A_CD_CTRL);
    end
    for (int f = 0; f < 4; f++) begin
      wr(A_SKEW, 32'h08 << (8 * f));
      wr(A_SKEW, 32'h09 << (8 * f));
      wr(A_SKEW, 32'h18 << (8 * f));
      wr(A_SKEW, 32'h17 << (8 * f));
      wr(A_SKEW, 32'h1F << (8 * f));
      rd(A_SKEW);
    end
    wr(A_ACQ, START | STOP);
    wr(A_ACQ, START | STOP | COMMIT | LATCH);
    for (int s = 0; s < 4; s++) wr(A_SNAP_CTRL, 32'(s));
    rd(A_SNAP_CTRL);
    wr(A_SNAP_CTRL, 0);
    for (int e = 0; e < 8; e++) begin
      wr(A_EQ_CTRL, 32'hFFFF_FFF8 | 32'(e));
      rd(A_EQ_CTRL);
    end
    wr(A_EQ_CTRL, 7);
  endtask

  // shadow and active set, COMMIT next to writes
  task automatic test_shadow();
    wr(A_TONE_THR, 32'h1234);
    wr(A_MODE, 32'h11);
    wr(A_EQ_CTRL, 32'h3);
    if (CDC_EN != 0) wr(A_CD_CTRL, 32'h0501);
    clocks(3);
    wr(A_ACQ, COMMIT);
    wr(A_TONE_THR, 32'h0042);
    rd(A_TONE_THR);
    wr(A_SKEW, 32'h0102_0304);
    wr(A_ACQ, COMMIT | LATCH);
    wr(A_LOS_LEVEL, 32'h0123);
    wr(A_ACQ, COMMIT);
    wr(A_FOE_LEN, 5);
    wr(A_PA_LEN, 3);
    wr(A_ACQ, START);
    wr(A_EQ_CTRL, 0);
    wr(A_ACQ, STOP | COMMIT);
    wr(A_ACQ, COMMIT);
    wr(A_ACQ, START | COMMIT);
    wr(A_ACQ, STOP);
    clocks(2);

    // TRACK_EN alone through COMMIT and ACQ_START, both ways
    wr(A_EQ_CTRL, 32'h4);
    wr(A_ACQ, COMMIT);
    wr(A_EQ_CTRL, 32'h0);
    rd(A_EQ_CTRL);
    wr(A_ACQ, COMMIT);
    wr(A_EQ_CTRL, 32'h4);
    wr(A_ACQ, START);
    wr(A_EQ_CTRL, 32'h0);
    wr(A_ACQ, START);
    wr(A_EQ_CTRL, 32'h7);
    wr(A_ACQ, STOP | COMMIT);
    clocks(2);
  endtask

  // walk to the state given with every flag before it high and its own low
  task automatic flags_for(bit [3:0] target);
    fe_settled = target > SIGNAL;
    cd_done = target > CD_SCAN;
    tim_lock = target > TIMING;
    eq_conv = target > EQ_CMA;
    fo_done = target > FO_COARSE;
    frm_sync = target > FRAME;
    dq_valid = target > FRAME;
    dq_level = 0;
  endtask

  task automatic all_quiet();
    flags_for(IDLE);
    {los, cd_fail, tim_loss, gb_overflow, frm_loss, frm_degen, tap_limit, reseed_event} = 0;
    frm_slip = 0;
  endtask

  task automatic start_to(bit [3:0] target, bit [1:0] mod, bit [1:0] cd_mode);
    flags_for(target);
    wr(A_MODE, 32'(mod));
    if (CDC_EN != 0) wr(A_CD_CTRL, 32'(cd_mode));
    wr(A_ACQ, START);
    wait_state(target, 200);
  endtask

  // every advance and every fall-back, each followed by a STATUS read
  task automatic test_sequencer();
    bit [1:0] mod;
    restore_defaults();
    // the walk with every flag high, QPSK and 16QAM, with and without the scan
    for (int m = 0; m < 2; m++) begin
      for (int c = 0; c < 3; c++) begin
        start_to(LOCKED, 2'(m), 2'(c));
        rd(A_STATUS);
        rd(A_INT_STATUS);
        wr(A_INT_STATUS, 32'hFFF);
      end
    end
    // the loss fall-backs in every state in which they act, and a pulse in each other state
    for (int st = SIGNAL; st <= LOCKED; st++) begin
      for (int kind = 0; kind < 5; kind++) begin
        if (st == CD_SCAN && CDC_EN == 0) continue;
        mod = (st == EQ_RDE) ? 2'd1 : 2'd0;
        start_to(4'(st), mod, st == CD_SCAN ? 2'd2 : 2'd0);
        case (kind)
          0: pulse(los);
          1: pulse(gb_overflow);
          2: pulse(tim_loss);
          3: pulse(frm_loss);
          default: pulse(cd_fail);
        endcase
        clocks(2);
        rd(A_STATUS);
        los = 0;
      end
    end
    // LOS held in SIGNAL keeps the sequencer there
    start_to(TIMING, 0, 0);
    los = 1;
    clocks(20);
    rd(A_STATUS);
    los = 0;
    wait_state(EQ_CMA, 40);
    // cd_fail inside and after the hold
    if (CDC_EN != 0) begin
      for (int d = 0; d < 7; d++) begin
        flags_for(CD_SCAN);
        wr(A_CD_CTRL, 2);
        wr(A_ACQ, START);
        wait_state(CD_SCAN, 20);
        clocks(d);
        pulse(cd_fail);
        clocks(3);
        rd(A_STATUS);
      end
      // cd_done as a one-clock pulse
      flags_for(CD_SCAN);
      wr(A_ACQ, START);
      wait_state(CD_SCAN, 20);
      clocks(6);
      pulse(cd_done);
      wait_state(TIMING, 10);
    end
    // a stale flag in the hold: tim_lock high for the first clocks of TIMING only
    for (int d = 0; d < 6; d++) begin
      flags_for(TIMING);
      wr(A_ACQ, START);
      wait_state(TIMING, 20);
      tim_lock = 1;
      clocks(d);
      tim_lock = 0;
      clocks(6);
    end
    // timeouts in every state that has one
    for (int st = SIGNAL; st <= EQ_DD; st++) begin
      if (st == CD_SCAN && CDC_EN == 0) continue;
      mod = (st == EQ_RDE) ? 2'd1 : 2'd0;
      wr(A_RDE_DWELL, st == EQ_RDE ? 200 : 8);
      wr(A_DD_DWELL, st == EQ_DD ? 200 : 10);
      wr(a_timeout(st), 15 + st);
      wr(A_ACQ, COMMIT);
      start_to(4'(st), mod, st == CD_SCAN ? 2'd2 : 2'd0);
      wait_state(SIGNAL, 100);
      rd(A_STATUS);
      rd(A_RETRY);
      wr(a_timeout(st), 60);
      wr(A_RDE_DWELL, 8);
      wr(A_DD_DWELL, 10);
      wr(A_ACQ, COMMIT);
    end
    // a COMMIT that lowers the timeout in mid-state, and one that lowers a dwell
    flags_for(SIGNAL);
    wr(a_timeout(SIGNAL), 1000);
    wr(A_ACQ, START | COMMIT);
    clocks(20);
    wr(a_timeout(SIGNAL), 3);
    wr(A_ACQ, COMMIT);
    clocks(8);
    wr(a_timeout(SIGNAL), 60);
    wr(A_DD_DWELL, 500);
    wr(A_ACQ, COMMIT);
    start_to(EQ_DD, 0, 0);
    frm_sync = 1;
    clocks(12);
    wr(A_DD_DWELL, 2);
    wr(A_ACQ, COMMIT);
    wait_state(LOCKED, 40);
    wr(A_DD_DWELL, 10);
    wr(A_ACQ, COMMIT);
    // ACQ_STOP and ACQ_START from every state
    for (int st = SIGNAL; st <= LOCKED; st++) begin
      if (st == CD_SCAN && CDC_EN == 0) continue;
      for (int k = 0; k < 2; k++) begin
        start_to(4'(st), st == EQ_RDE ? 2'd1 : 2'd0, st == CD_SCAN ? 2'd2 : 2'd0);
        wr(A_ACQ, k == 0 ? STOP : START);
        rd(A_STATUS);
      end
    end
    // ACQ_START and ACQ_STOP at the edges around an advance or a timeout
    for (int d = 0; d < 8; d++) begin
      wr(A_ACQ, STOP);
      flags_for(LOCKED);
      wr(A_DD_DWELL, 2);
      wr(A_ACQ, START | COMMIT);
      wait_state(EQ_DD, 40);
      clocks(d);
      wr(A_ACQ, (d % 2) ? STOP : START);
      rd(A_STATUS);
      rd(A_INT_STATUS);
    end
    for (int d = 0; d < 6; d++) begin
      flags_for(SIGNAL);
      wr(a_timeout(SIGNAL), 10);
      wr(A_ACQ, START | COMMIT);
      clocks(6 + d);
      wr(A_ACQ, START);
      rd(A_RETRY);
      rd(A_INT_STATUS);
    end
    wr(a_timeout(SIGNAL), 60);
    wr(A_DD_DWELL, 10);
    wr(A_ACQ, STOP | COMMIT);
    all_quiet();
  endtask

  // every interrupt source, the W1C clear at the event's edge, and the counters
  task automatic test_interrupts();
    wr(A_INT_ENABLE, 32'hFFF);
    wr(A_INT_STATUS, 32'hFFFF_FFFF);
    pulse(los);
    pulse(gb_overflow);
    pulse(cd_fail);
    pulse(frm_loss);
    frm_slip = 2'b01;
    @(negedge clk);
    frm_slip = 2'b10;
    @(negedge clk);
    frm_slip = 2'b11;
    @(negedge clk);
    frm_slip = 2'b00;
    pulse(tim_loss);
    frm_degen = 1;
    clocks(3);
    frm_degen = 0;
    tap_limit = 1;
    clocks(3);
    rd(A_STATUS);
    tap_limit = 0;
    pulse(reseed_event);
    pulse(reseed_event);
    clocks(2);
    rd(A_INT_STATUS);
    rd(A_SLIP);
    rd(A_RESEED);
    // each bit alone through INT_ENABLE
    for (int b = 0; b < 12; b++) begin
      wr(A_INT_ENABLE, 32'h1 << b);
      clocks(2);
    end
    wr(A_INT_ENABLE, 32'hFFF);
    // a clear at the edge of the event, before and after it
    for (int d = 0; d < 5; d++) begin
      fork
        wr(A_INT_STATUS, 32'hFFF);
        begin
          clocks(d);
          frm_slip = 2'b01;
          @(negedge clk);
          frm_slip = 2'b00;
        end
      join
      rd(A_INT_STATUS);
      fork
        wr(A_INT_STATUS, 32'hFFF);
        begin
          clocks(d);
          pulse(los);
        end
      join
      rd(A_INT_STATUS);
    end
    // counter reads at the edge of an increment
    for (int d = 0; d < 5; d++) begin
      pulse(reseed_event);
      fork
        rd(A_SLIP);
        begin
          clocks(d);
          frm_slip = 2'b11;
          @(negedge clk);
          frm_slip = 2'b00;
        end
      join
      rd(A_SLIP);
      fork
        rd(A_RESEED);
        begin
          clocks(d);
          pulse(reseed_event);
        end
      join
      rd(A_RESEED);
      for (int k = 0; k < 4; k++) begin
        clip_inc[k] = 1;
        clocks(3);
        clip_inc[k] = 0;
        fork
          rd(A_CLIP + 12'(4 * k));
          begin
            clocks(d);
            clip_inc[k] = 1;
            @(negedge clk);
            clip_inc[k] = 0;
          end
        join
        rd(A_CLIP + 12'(4 * k));
      end
    end
    // a sticky error at the action edge of ACQ_START
    for (int d = 0; d < 4; d++) begin
      fork
        wr(A_ACQ, START);
        begin
          clocks(d);
          pulse(gb_overflow);
        end
      join
      rd(A_STATUS);
    end
    wr(A_ACQ, STOP);
    wr(A_INT_STATUS, 32'hFFF);
  endtask

  // decision-quality rules
  task automatic set_quality(int enter, int collapse, int window);
    wr(A_DQ_THR, {16'(collapse), 16'(enter)});
    wr(A_DQ_WIN, 32'(window));
    wr(A_ACQ, COMMIT);
  endtask

  task automatic set_times(int dd_dwell, int dd_timeout);
    wr(A_DD_DWELL, 32'(dd_dwell));
    wr(a_timeout(EQ_DD), 32'(dd_timeout));
    wr(A_ACQ, COMMIT);
  endtask

  // a bad measure from the next clock on, for the given number of clocks (0 for ever)
  task automatic bad_run(int level, int length);
    dq_valid = 1;
    dq_level = 16'(level);
    if (length > 0) begin
      clocks(length);
      dq_level = 0;
    end
  endtask

  task automatic test_quality();
    restore_defaults();
    set_quality(1000, 2000, 6);

    // FRAME held by an invalid or high measure, the boundary value passing
    for (int k = 0; k < 5; k++) begin
      start_to(FRAME, 2'(k % 2), 0);
      frm_sync = 1;
      dq_valid = k != 0;
      dq_level = (k == 1) ? 16'd1001 : (k == 2 ? 16'd1000 : (k == 3 ? 16'd0 : 16'hFFFF));
      clocks(12);
      rd(A_STATUS);
      wait_state(SIGNAL, 100);
      rd(A_STATUS);
    end

    // EQ_DD held after its dwell, then released or timed out
    for (int k = 0; k < 4; k++) begin
      start_to(EQ_DD, 0, 0);
      if (k < 2) dq_level = 16'd1001;
      else dq_valid = 0;
      clocks(20);
      rd(A_STATUS);
      if (k % 2 == 0) begin
        dq_valid = 1;
        dq_level = 16'd1000;
        wait_state(LOCKED, 20);
      end else begin
        wait_state(SIGNAL, 100);
      end
      rd(A_STATUS);
    end

    // the measure turning good in the clocks around the end of the dwell
    for (int d = 6; d < 14; d++) begin
      flags_for(EQ_DD);
      dq_level = 16'd1500;
      wr(A_ACQ, START);
      wait_state(EQ_DD, 60);
      clocks(d);
      dq_level = 0;
      wait_state(LOCKED, 60);
      rd(A_STATUS);
    end

    // collapse in EQ_DD and in LOCKED, with the boundary value, broken runs
    // and windows of 0 and 1
    set_times(300, 400);
    for (int k = 0; k < 10; k++) begin
      case (k)
        0, 1, 2, 3, 4, 5: set_quality(1000, 2000, 6);
        6: set_quality(1000, 2000, 0);
        7: set_quality(1000, 2000, 1);
        default: set_quality(1000, 2000, 3);
      endcase
      start_to(EQ_DD, 0, 0);
      clocks(5);
      case (k)
        0: bad_run(2001, 0);
        1: bad_run(2000, 20);
        2: begin
          bad_run(2500, 5);
          clocks(1);
          bad_run(2500, 5);
          clocks(1);
          bad_run(2500, 0);
        end
        3: begin
          bad_run(2500, 5);
          dq_valid = 0;
          clocks(1);
          bad_run(2500, 0);
        end
        4: bad_run(16'hFFFF, 0);
        5: bad_run(2001, 7);
        default: bad_run(2001, 0);
      endcase
      clocks(20);
      rd(A_STATUS);
      rd(A_INT_STATUS);
      rd(A_DQ_CNT);
      dq_level = 0;
      wait_state(EQ_DD, 100);
      rd(A_STATUS);
    end
    set_quality(1000, 2000, 6);
    set_times(10, 60);
    for (int k = 0; k < 3; k++) begin
      start_to(LOCKED, 2'(k % 2), 0);
      clocks(3);
      bad_run(2001 + 1000 * k, 0);
      wait_state(EQ_RDE, 40);
      rd(A_STATUS);
      rd(A_INT_STATUS);
      wr(A_INT_STATUS, 32'hFFF);
      rd(A_DQ_CNT);
      dq_level = 0;
      wait_state(LOCKED, 200);
    end

    // a run that carries from EQ_DD into LOCKED, DQ_ENTER above DQ_COLLAPSE,
    // with the fall-back in the clocks around the end of the dwell
    set_times(10, 60);
    for (int w = 6; w < 18; w++) begin
      set_quality(3000, 2000, w);
      flags_for(FRAME);
      wr(A_ACQ, START);
      wait_state(FRAME, 60);
      frm_sync = 1;
      dq_valid = 1;
      dq_level = 16'd2500;
      wait_state(EQ_RDE, 80);
      rd(A_STATUS);
      dq_level = 0;
    end

    // the fall-back at the clock of the EQ_DD timeout
    set_times(300, 14);
    for (int w = 8; w < 18; w++) begin
      set_quality(1000, 2000, w);
      start_to(EQ_DD, 0, 0);
      bad_run(2500, 0);
      wait_state(SIGNAL, 60);
      rd(A_STATUS);
      rd(A_RETRY);
      rd(A_DQ_CNT);
      dq_level = 0;
    end
    set_times(300, 400);

    // the fall-back in the same clock as a loss, an ACQ_START or ACQ_STOP,
    // an INT_STATUS clear and a DQ_CNT read
    set_quality(1000, 2000, 6);
    for (int kind = 0; kind < 8; kind++) begin
      for (int d = 3; d < 12; d++) begin
        start_to(EQ_DD, 0, 0);
        clocks(4);
        fork
          bad_run(2500, 0);
          begin
            clocks(d);
            case (kind)
              0: pulse(los);
              1: pulse(gb_overflow);
              2: pulse(tim_loss);
              3: pulse(frm_loss);
              4: wr(A_ACQ, START);
              5: wr(A_ACQ, STOP);
              6: wr(A_INT_STATUS, 32'hFFF);
              default: rd(A_DQ_CNT);
            endcase
          end
        join
        clocks(12);
        rd(A_STATUS);
        rd(A_INT_STATUS);
        rd(A_DQ_CNT);
        dq_level = 0;
        los = 0;
      end
    end
    all_quiet();

    // a COMMIT that moves the thresholds in mid-state
    start_to(LOCKED, 0, 0);
    dq_level = 16'd1500;
    clocks(30);
    set_quality(1000, 1400, 6);
    wait_state(EQ_RDE, 40);
    rd(A_STATUS);
    set_quality(1600, 2000, 6);
    wait_state(LOCKED, 100);
    rd(A_STATUS);
    dq_level = 0;

    // PA_LEN reaches the units only through ACQ_START, CPR_CTRL through COMMIT
    wr(A_PA_LEN, 5);
    wr(A_CPR_CTRL, 32'h0000_1F01);
    wr(A_ACQ, COMMIT);
    clocks(3);
    wr(A_PA_LEN, 12);
    wr(A_CPR_CTRL, 32'h0000_0300);
    wr(A_ACQ, START);
    rd(A_PA_LEN);
    rd(A_CPR_CTRL);

    // PA_X and PA_Y
    for (int k = 0; k < 4; k++) begin
      pa_mode = 2'(k);
      clocks(1);
      rd(A_STATUS);
      pa_mode = 2'(3 - k);
      rd(A_STATUS);
    end
    pa_mode = 0;
    set_quality(1229, 1843, 32);
    set_times(10, 60);
    wr(A_ACQ, STOP);
    all_quiet();
  endtask

  task automatic snr_report(bit [31:0] sig, bit [31:0] noise);
    sig_pow   = sig;
    noise_var = noise;
    pulse(mon_valid);
  endtask

  // SNR of each modulation, the floor, STATUS and MON_LATCH latches, and a
  // latch at the edge of a new value
  task automatic test_monitors();
    for (int m = 0; m < 3; m++) begin
      wr(A_MODE, 32'(m));
      wr(A_ACQ, START);
      snr_report({16'd100, 16'd29497}, {16'd20000, 16'd256});
      clocks(8);
      rd(A_SNR);
      rd(A_STATUS);
      rd(A_SNR);
      snr_report({16'd4160, 16'd38566}, {16'd64, 16'd150});
      clocks(8);
      wr(A_ACQ, LATCH);
      rd(A_SNR);
      snr_report({16'd500, 16'd29497}, {16'd500, 16'd0});
      clocks(8);
      wr(A_ACQ, LATCH);
      rd(A_SNR);
      snr_report({16'hFFFF, 16'd1}, {16'd1, 16'd0});
      clocks(8);
      wr(A_ACQ, LATCH);
      rd(A_SNR);
    end
    // offset and dispersion, held until the next latch
    fo_est = 20'hFFFF0;
    cd_est = 12'h800;
    rd(A_FO);
    rd(A_STATUS);
    fo_est = 20'h00123;
    cd_est = 12'h7FF;
    clocks(2);
    rd(A_FO);
    rd(A_CD_EST);
    wr(A_ACQ, LATCH);
    rd(A_FO);
    rd(A_CD_EST);
    fo_est = 20'h80000;
    wr(A_ACQ, COMMIT | LATCH);
    rd(A_FO);
    fo_est = 20'h7FFFF;
    rd(A_STATUS);
    rd(A_FO);
    // a report and a new offset in the clocks around the latch edge
    for (int d = 0; d < 12; d++) begin
      fork
        wr(A_ACQ, LATCH);
        begin
          sig_pow   = 32'(1000 + 37 * d) << 16 | 32'(2000 + 53 * d);
          noise_var = 32'd90 << 16 | 32'd40;
          clocks(d);
          mon_valid = 1;
          fo_est = 20'(d * 4099);
          cd_est = 12'(d * 77);
          @(negedge clk);
          mon_valid = 0;
        end
      join
      clocks(8);
      rd(A_SNR);
      rd(A_FO);
      rd(A_CD_EST);
    end
    // a latch just before and just after a new SNR reaches the live pair
    for (int d = 0; d < 8; d++) begin
      snr_report(32'(3000 + 111 * d) << 16 | 32'(5000 + 71 * d), 32'd300 << 16 | 32'd200);
      clocks(d);
      wr(A_ACQ, LATCH);
      rd(A_SNR);
    end
    wr(A_ACQ, STOP);
  endtask

  // a tap bus with the energy of XX at tap 7 - s and of YY at 7 + s
  task automatic taps_split(int s, int amp, int coupling);
    tap_data = '0;
    tap_data[(0*15+7-s)*24+:12] = 12'(amp);
    tap_data[(3*15+7+s)*24+:12] = 12'(amp);
    tap_data[(1*15+7)*24+12+:12] = 12'(coupling);
    tap_data[(2*15+7+s)*24+:12] = 12'(-coupling);
  endtask

  task automatic test_dgd();
    tap_data = '0;
    clocks(140);
    wr(A_ACQ, LATCH);
    rd(A_DGD);
    for (int s = 0; s < 5; s++) begin
      taps_split(s, 1000 - 150 * s, 40 * s);
      clocks(140);
      rd(A_STATUS);
      rd(A_DGD);
    end
    // the Y row moved by the frame offsets, in and out of sync, across the wrap
    for (int k = 0; k < 12; k++) begin
      taps_split(k % 4, 900, 30 * k);
      frm_sync = k % 3 != 2;
      tb_offset[12:0] = 13'(k < 6 ? 8185 + k : 3 * k);
      tb_offset[25:13] = 13'(int'(tb_offset[12:0]) + (k % 2 ? -8 : 8) + k / 2);
      clocks(140);
      wr(A_ACQ, LATCH);
      rd(A_DGD);
    end
    // the largest moves while sync and the offsets change in the middle of a sweep
    frm_sync = 1;
    for (int k = 0; k < 8; k++) begin
      tb_offset = {13'(k % 2 ? 8184 : 8), 13'd0};
      clocks(5 + 7 * k);
      frm_sync = k % 4 != 3;
      clocks(140);
      wr(A_ACQ, LATCH);
      rd(A_DGD);
    end
    frm_sync  = 0;
    tb_offset = '0;
    // random taps, and changes in the middle of a sweep
    for (int k = 0; k < 16; k++) begin
      for (int b = 0; b < TAP_BITS; b += 32) tap_data[b+:32] = $urandom;
      if (k % 4 == 3) tap_data[TAP_BITS-1-:12*30] = '0;
      clocks(13 + 29 * k);
      wr(A_ACQ, LATCH);
      rd(A_DGD);
    end
    // the largest taps, so that the common shift is needed, with the Y row moved
    for (int k = 0; k < 60; k++) begin
      tap_data[k*24+:12] = (k % 15 < 7) ? 12'h7FF : 12'h800;
      tap_data[k*24+12+:12] = (k % 2) ? 12'h800 : 12'h7FF;
    end
    clocks(140);
    wr(A_ACQ, LATCH);
    rd(A_DGD);
    frm_sync  = 1;
    tb_offset = {13'd16, 13'd0};
    clocks(140);
    wr(A_ACQ, LATCH);
    rd(A_DGD);
    frm_sync  = 0;
    tb_offset = '0;
    tap_data  = '0;
  endtask

  task automatic snap_wait_done(int bound);
    bit [31:0] d;
    int start;
    start = cyc;
    do begin
      rd_value(A_SNAP_CTRL, d);
    end while (d[17] && cyc - start < bound);
  endtask

  // a few entries from every part of the buffer
  task automatic snap_read_back();
    int starts[6] = '{0, 2 * SPC - 2, 4093, 4096, 6000, 8190};
    for (int i = 0; i < 6; i++) begin
      wr(A_SNAP_ADDR, 32'(starts[i]) | 32'hFFFF_E000);
      rd(A_SNAP_ADDR);
      repeat (5) rd(A_SNAP_DATA);
    end
    rd(A_SNAP_ADDR);
  endtask

  task automatic test_snapshot();
    streams_on = 1;
    // each tap point, with PSLVERR reads and writes while the capture runs
    for (int src = 0; src < 3; src++) begin
      stream_gap = src;
      wr(A_SNAP_ADDR, 12);
      wr(A_SNAP_CTRL, 32'h100 | 32'(src));
      rd(A_SNAP_CTRL);
      rd(A_SNAP_DATA);
      wr(A_SNAP_CTRL, 32'(src));
      wr(A_SNAP_CTRL, 32'h100 | 32'(src));
      rd(A_SNAP_ADDR);
      wr(A_SNAP_ADDR, 0);
      snap_wait_done(20000);
      rd(A_SNAP_CTRL);
      snap_read_back();
    end
    // TRIG_LOCK on leaving LOCKED, TRIG_LOS on LOS, disarm
    restore_defaults();
    stream_gap = 0;
    wr(A_SNAP_CTRL, 32'h12);
    rd(A_SNAP_CTRL);
    start_to(LOCKED, 0, 0);
    pulse(frm_loss);
    clocks(2);
    rd(A_SNAP_CTRL);
    snap_wait_done(20000);
    snap_read_back();
    wr(A_SNAP_CTRL, 32'h21);
    clocks(5);
    pulse(los);
    clocks(2);
    rd(A_SNAP_CTRL);
    snap_wait_done(20000);
    wr(A_SNAP_CTRL, 32'h30);
    wr(A_SNAP_CTRL, 32'h00);
    pulse(los);
    rd(A_SNAP_CTRL);
    // START at the edge of an armed event, an arming write at the event's edge,
    // and a SNAP_DATA read at the edge at which an event starts a capture
    for (int d = 0; d < 5; d++) begin
      wr(A_SNAP_CTRL, 32'h20);
      fork
        wr(A_SNAP_CTRL, 32'h120);
        begin
          clocks(d);
          pulse(los);
        end
      join
      rd(A_SNAP_CTRL);
      snap_wait_done(20000);
      fork
        wr(A_SNAP_CTRL, 32'h20);
        begin
          clocks(d);
          pulse(los);
        end
      join
      rd(A_SNAP_CTRL);
      snap_wait_done(20000);
      wr(A_SNAP_CTRL, 32'h20);
      wr(A_SNAP_ADDR, 100);
      fork
        rd(A_SNAP_DATA);
        begin
          clocks(d);
          pulse(los);
        end
      join
      rd(A_SNAP_ADDR);
      rd(A_SNAP_CTRL);
      snap_wait_done(20000);
    end
    // a reset in the middle of a capture, then a full capture
    wr(A_SNAP_CTRL, 32'h101);
    clocks(50);
    do_reset(2);
    rd(A_SNAP_CTRL);
    wr(A_SNAP_CTRL, 32'h102);
    snap_wait_done(20000);
    snap_read_back();
    streams_on = 0;
  endtask

  // resets alone, in each clock of a transfer, and accesses around the release
  task automatic test_reset_cases();
    bit [31:0] d;
    bit err;
    fo_est = 20'h0ABCD;
    cd_est = 12'h123;
    for (int n = 1; n <= 4; n++) begin
      wr(A_INT_ENABLE, 32'hFFF);
      wr(A_TONE_THR, 32'h777);
      wr(A_ACQ, START | COMMIT);
      do_reset(n);
      rd(A_STATUS);
      rd(A_FO);
      rd(A_CD_EST);
      rd(A_TONE_THR);
    end
    // reset in the setup, first and second access clock of a write
    for (int ph = 0; ph < 3; ph++) begin
      psel = 1;
      penable = 0;
      pwrite = 1;
      paddr = A_TONE_THR;
      pwdata = 32'h999;
      if (ph > 0) begin
        @(negedge clk);
        penable = 1;
      end
      if (ph > 1) @(negedge clk);
      rst_n = 0;
      clocks(2);
      psel = 0;
      penable = 0;
      clocks(1);
      rst_n = 1;
      rd(A_TONE_THR);
    end
    // a transfer whose setup clock ends before, at and after the release
    for (int ph = -3; ph < 4; ph++) begin
      for (int k = 0; k < 3; k++) begin
        fo_est = 20'(12345 * (ph + 4) + k);
        clip_inc = 4'b0101;
        rst_n = 0;
        clocks(3);
        if (ph >= 0) begin
          rst_n = 1;
          clocks(ph);
        end
        fork
          xfer(k == 1, k == 0 ? A_STATUS : (k == 1 ? A_ACQ : A_CLIP), k == 1 ? LATCH : 0, d, err);
          begin
            if (ph < 0) begin
              clocks(-ph);
              rst_n = 1;
            end
          end
        join
        clip_inc = 0;
        rd(A_FO);
        rd(A_CLIP);
      end
    end
    // an access phase held through a reset
    rst_n = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = A_BUILD;
    @(negedge clk);
    penable = 1;
    clocks(3);
    rst_n = 1;
    for (int n = 0; n < 8 && !pready; n++) @(negedge clk);
    if (!pready) stalls++;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  // random status inputs and random transfers, with a reset in the middle
  bit random_on = 0;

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
      if ($urandom_range(99) < 3) tap_limit = $urandom_range(1);
      reseed_event = $urandom_range(199) == 0;
      frm_slip = $urandom_range(49) == 0 ? 2'($urandom_range(1, 3)) : 2'b00;
      mon_valid = $urandom_range(99) == 0;
      sig_pow = $urandom;
      noise_var = $urandom >> $urandom_range(16);
      if ($urandom_range(9) == 0) fo_est = 20'($urandom);
      if ($urandom_range(9) == 0) cd_est = 12'($urandom);
      if ($urandom_range(99) == 0) tb_offset = 26'($urandom);
      if ($urandom_range(199) == 0)
        for (int b = 0; b < TAP_BITS; b += 32) tap_data[b+:32] = $urandom >> $urandom_range(20);
      clip_inc = 4'($urandom) & 4'($urandom);
      if ($urandom_range(99) < 3) dq_valid = $urandom_range(99) < 80;
      if ($urandom_range(99) < 10) dq_level = 16'($urandom_range(2600));
      if ($urandom_range(99) < 2) pa_mode = 2'($urandom);
    end
    all_quiet();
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
        A_EQ_CTRL,
        A_DQ_THR,
        A_DQ_WIN,
        A_CPR_CTRL,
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
        A_DGD,
        A_SLIP,
        A_RETRY,
        A_RESEED,
        A_DQ_CNT,
        12'h120,
        12'h124,
        12'h128,
        12'h12C,
        A_SNAP_CTRL,
        A_SNAP_ADDR,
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
          0: return STOP;
          1: return START | STOP;
          2, 3, 4, 5, 6, 7: return START | (32'($urandom_range(3)) << 2);
          default: return 32'($urandom_range(3)) << 2;
        endcase
      end
      A_MODE, A_CD_CTRL: return $urandom & 32'h0000_FF13;
      A_SKEW: return $urandom & 32'h1F1F1F1F;
      A_INT_STATUS: return $urandom;
      A_SNAP_CTRL: return $urandom & 32'h0000_0133;
      default: begin
        if (a >= 12'h084 && a <= 12'h0A0) return 32'($urandom_range(300));
        if (a == A_RDE_DWELL || a == A_DD_DWELL) return 32'($urandom_range(60));
        if (a == A_DQ_WIN) return 32'($urandom_range(40));
        if (a == A_DQ_THR) return {16'($urandom_range(2600)), 16'($urandom_range(2600))};
        return $urandom;
      end
    endcase
  endfunction

  task automatic test_random();
    bit [31:0] d;
    bit err;
    bit [11:0] a;
    random_on  = 1;
    streams_on = SNAP_EN != 0;
    stream_gap = 3;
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
    streams_on = 0;
    clocks(4);
  endtask

  // the customer's bring-up sequence, polling STATUS and then reading the monitors
  task automatic test_firmware();
    bit [31:0] d;
    int polls;
    flags_for(LOCKED);
    fo_est = 20'h01234;
    cd_est = 12'h180;
    wr(A_MODE, 32'h2 | 32'h10);
    wr(A_CD_CTRL, 32'h2);
    wr(A_ACQ, START);
    snr_report({16'd16450, 16'd38566}, {16'd1000, 16'd150});
    polls = 0;
    do begin
      rd_value(A_STATUS, d);
      polls++;
    end while (!d[0] && polls < 100);
    rd(A_SNR);
    rd(A_FO);
    rd(A_CD_EST);
    rd(A_SLIP);
    wr(A_INT_STATUS, 32'hFFF);
    wr(A_ACQ, START);
    rd(A_INT_STATUS);
    wait_state(LOCKED, 200);
    wr(A_ACQ, STOP);
    rd(A_INT_STATUS);
  endtask

  initial begin
    process::self().srandom(SEED);
    do_reset(4);
    clocks(2);
    test_registers();
    test_values();
    test_shadow();
    test_sequencer();
    test_interrupts();
    test_quality();
    test_monitors();
    test_dgd();
    if (SNAP_EN != 0) test_snapshot();
    test_reset_cases();
    restore_defaults();
    test_random();
    restore_defaults();
    test_firmware();
    clocks(4);
    $display(
        "ctl_unit SPC=%0d CDC_EN=%0d QAM64_EN=%0d SNAP_EN=%0d: %0d clocks, %0d transfers without PREADY",
        SPC, CDC_EN, QAM64_EN, SNAP_EN, cyc, stalls);
    $display("DONE ctl_unit SPC=%0d", SPC);
    $finish;
  end

endmodule
