// MEQ and MUP testbench: file-driven samples, testbench slicer for decisions
`timescale 1ns / 1ps

module tb_eq #(
    parameter integer SPC = 8
);

  `include "dvk_defs.vh"

  localparam integer S = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;
  localparam integer NSMP = 2 * 2 * SPC;
  localparam integer PAIR_W = NSMP * 2 * DVK_SMP_W;
  localparam integer SYM_W = 2 * SPC * 2 * DVK_SYM_W;
  localparam integer WIN_W = 2 * (2 * S + DVK_NTAP - 1) * 2 * DVK_SMP_W;
  localparam integer TAP_BUS_W = 4 * DVK_NTAP * 2 * DVK_TAP_W;
  localparam integer DEC_W = 2 * S * 2 * DVK_SYM_W;
  localparam integer PHS_W = 2 * S * 2 * DVK_PHS_W;
  localparam integer QMAX = 256;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  always #1 clk = ~clk;

  // stimulus
  reg pair_valid = 1'b0;
  reg [PAIR_W-1:0] pair_data = '0;
  reg pair_suspect = 1'b0;
  reg [DVK_ST_W-1:0] seq_state = DVK_ST_TIMING;
  reg [1:0] cfg_mod = 2'd0;

  // taps: from the MUP, or fixed by the testbench
  wire mup_tap_valid;
  wire [TAP_BUS_W-1:0] mup_tap_data;
  wire [2:0] mup_tap_offset;
  reg fixed_mode = 1'b0;
  reg fixed_valid = 1'b0;
  reg [TAP_BUS_W-1:0] fixed_data = '0;
  reg [2:0] fixed_offset = 3'd0;

  wire tap_valid = fixed_mode ? fixed_valid : mup_tap_valid;
  wire [TAP_BUS_W-1:0] tap_data = fixed_mode ? fixed_data : mup_tap_data;
  wire [2:0] tap_offset = fixed_mode ? fixed_offset : mup_tap_offset;

  wire sym_valid;
  wire [SYM_W-1:0] sym_data;
  wire [DVK_BEAT_W-1:0] sym_beat;
  wire sym_suspect;
  wire win_valid;
  wire [WIN_W-1:0] win_data;
  wire [DVK_BEAT_W-1:0] win_beat;
  wire [2:0] win_offset;
  wire tap_limit;
  wire reseed_event;
  wire dq_valid;
  wire [DVK_DQ_W-1:0] dq_level;

  reg recentre_en = 1'b0;
  reg reseed_en = 1'b0;

  // RECENTRE_EN cleared while tap_limit is high, once alone as a COMMIT does and once with
  // acq_restart as ACQ_START does, each after limit_wait clocks of tap_limit and for limit_hold clocks
  integer limit_wait = -1;
  integer limit_hold = 100;
  integer limit_run = 0;
  integer limit_step = 0;
  integer limit_low = 0;
  integer started = 0;

  // RESEED_EN cleared at the end of the clock in which a re-seed starts
  integer reseed_stop = 0;
  wire limit_due = (limit_wait >= 0) && (started != 0) && (limit_step == 0 || limit_step == 2) && recentre_en &&
      tap_limit && (limit_run == limit_wait);

  // TRACK_EN and the CPR's gains per clock, from +ctl (line i in clock i)
  reg track_en = 1'b1;
  reg [2*DVK_SCALE_W-1:0] scale = {2{DVK_SCALE_ONE[DVK_SCALE_W-1:0]}};
  integer fctl = 0;

  reg dec_valid = 1'b0;
  reg [DVK_BEAT_W-1:0] dec_beat = '0;
  reg [DEC_W-1:0] dec_data = '0;
  reg [PHS_W-1:0] dec_phasor = '0;
  wire eq_conv;

  dvk_meq #(
      .SPC(SPC)
  ) u_meq (
      .clk           (clk),
      .rst_n         (rst_n),
      .acq_restart   (acq_restart),
      .s_pair_valid  (pair_valid),
      .s_pair_data   (pair_data),
      .s_pair_suspect(pair_suspect),
      .s_tap_valid   (tap_valid),
      .s_tap_data    (tap_data),
      .s_tap_offset  (tap_offset),
      .m_sym_valid   (sym_valid),
      .m_sym_data    (sym_data),
      .m_sym_beat    (sym_beat),
      .m_sym_suspect (sym_suspect),
      .m_win_valid   (win_valid),
      .m_win_data    (win_data),
      .m_win_beat    (win_beat),
      .m_win_offset  (win_offset)
  );

  dvk_mup #(
      .SPC(SPC)
  ) u_mup (
      .clk            (clk),
      .rst_n          (rst_n),
      .acq_restart    (acq_restart),
      .seq_state      (seq_state),
      .cfg_mod        (cfg_mod),
      .s_sym_valid    (sym_valid),
      .s_sym_data     (sym_data),
      .s_sym_beat     (sym_beat),
      .s_sym_suspect  (sym_suspect),
      .s_win_valid    (win_valid),
      .s_win_data     (win_data),
      .s_win_beat     (win_beat),
      .s_win_offset   (win_offset),
      .s_dec_valid    (dec_valid),
      .s_dec_beat     (dec_beat),
      .s_dec_data     (dec_data),
      .s_dec_phasor   (dec_phasor),
      .m_tap_valid    (mup_tap_valid),
      .m_tap_data     (mup_tap_data),
      .m_tap_offset   (mup_tap_offset),
      .eq_conv        (eq_conv),
      .cfg_recentre_en(recentre_en),
      .cfg_reseed_en  (reseed_en),
      .cfg_track_en   (track_en),
      .s_scale        (scale),
      .tap_limit      (tap_limit),
      .reseed_event   (reseed_event),
      .dq_valid       (dq_valid),
      .dq_level       (dq_level)
  );

  function automatic integer sext(input [DVK_SYM_W-1:0] v);
    sext = {{(32 - DVK_SYM_W) {v[DVK_SYM_W-1]}}, v};
  endfunction

  function automatic integer tap_part(input [DVK_TAP_W-1:0] v);
    tap_part = {{(32 - DVK_TAP_W) {v[DVK_TAP_W-1]}}, v};
  endfunction

  function automatic integer ofs_value(input [2:0] v);
    ofs_value = {{29{v[2]}}, v};
  endfunction

  // ideal slicer on the grid of the modulation
  function automatic integer slice(input integer v, input integer modulation);
    integer grid;
    integer levels;
    integer idx;
    begin
      grid = (modulation == 1) ? DVK_GRID_16QAM : ((modulation == 2) ? DVK_GRID_64QAM : DVK_GRID_QPSK);
      levels = (modulation == 1) ? 4 : ((modulation == 2) ? 8 : 2);
      idx = $rtoi($floor($itor(v) / (2.0 * grid) + levels / 2.0));
      if (idx < 0) idx = 0;
      if (idx > levels - 1) idx = levels - 1;
      slice = (2 * idx - (levels - 1)) * grid;
    end
  endfunction

  // decision queue, released after a fixed delay
  reg [DEC_W-1:0] q_data[0:QMAX-1];
  reg [DVK_BEAT_W-1:0] q_beat[0:QMAX-1];
  longint q_due[0:QMAX-1];
  integer q_head = 0;
  integer q_tail = 0;

  integer fin;
  integer fout;
  integer code;
  integer cycles = 0;
  integer line_clock = 0;
  integer out_beats = 0;
  integer n_cma;
  integer n_rde;
  integer dec_delay;
  integer max_cycles;
  integer modulation;
  integer done = 0;
  integer tail = 0;
  integer conv_first = -1;
  integer restart_line = -1;
  integer fallback = -1;
  integer signal_at = -1;
  integer signal_len = 0;
  integer ftrace = 0;
  string in_name;
  string out_name;
  string tap_name;
  string trace_name;
  string ctl_name;

  task automatic read_ctl;
    integer t;
    integer ax;
    integer ay;
    begin
      if ($fscanf(fctl, "%d %d %d", t, ax, ay) == 3) begin
        track_en <= (t != 0);
        scale <= {ay[DVK_SCALE_W-1:0], ax[DVK_SCALE_W-1:0]};
      end
    end
  endtask

  always @(posedge clk) begin
    if (fctl != 0) read_ctl();
  end

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "no +in");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if (!$value$plusargs("mod=%d", modulation)) modulation = 0;
    if (!$value$plusargs("cma=%d", n_cma)) n_cma = 1000000;
    if (!$value$plusargs("rde=%d", n_rde)) n_rde = 0;
    if (!$value$plusargs("dddelay=%d", dec_delay)) dec_delay = 14;
    if (!$value$plusargs("maxcycles=%d", max_cycles)) max_cycles = 100000;
    if (!$value$plusargs("restart=%d", restart_line)) restart_line = -1;
    if (!$value$plusargs("fallback=%d", fallback)) fallback = -1;
    if (!$value$plusargs("signal=%d", signal_at)) signal_at = -1;
    if (!$value$plusargs("signal_len=%d", signal_len)) signal_len = 0;
    if ($value$plusargs("recentre=%d", code)) recentre_en = (code != 0);
    if ($value$plusargs("reseed=%d", code)) reseed_en = (code != 0);
    if (!$value$plusargs("limit_wait=%d", limit_wait)) limit_wait = -1;
    if (!$value$plusargs("limit_hold=%d", limit_hold)) limit_hold = 100;
    if (!$value$plusargs("reseed_stop=%d", reseed_stop)) reseed_stop = 0;
    if ($value$plusargs("trace=%s", trace_name)) begin
      ftrace = $fopen(trace_name, "w");
      if (ftrace == 0) $fatal(1, "cannot open %s", trace_name);
    end
    cfg_mod = modulation[1:0];
    if ($value$plusargs("ctl=%s", ctl_name)) begin
      fctl = $fopen(ctl_name, "r");
      if (fctl == 0) $fatal(1, "cannot open %s", ctl_name);
      read_ctl();
    end
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "cannot open %s", out_name);
    if ($value$plusargs("taps=%s", tap_name)) begin
      integer ft;
      integer t;
      integer vi;
      integer vq;
      integer ofs;
      fixed_mode = 1'b1;
      ft = $fopen(tap_name, "r");
      if (ft == 0) $fatal(1, "cannot open %s", tap_name);
      code = $fscanf(ft, "%d", ofs);
      fixed_offset = ofs[2:0];
      for (t = 0; t < 4 * DVK_NTAP; t = t + 1) begin
        code = $fscanf(ft, "%d %d", vi, vq);
        if (code != 2) $fatal(1, "short tap file");
        fixed_data[t*2*DVK_TAP_W+:2*DVK_TAP_W] = {vq[DVK_TAP_W-1:0], vi[DVK_TAP_W-1:0]};
      end
      $fclose(ft);
    end
  end

  // sequencer schedule in MEQ output beats, SIGNAL for signal_len clocks from clock signal_at
  always @(posedge clk) begin
    if (started != 0) begin
      if (signal_at >= 0 && cycles >= signal_at && cycles < signal_at + signal_len)
        seq_state <= DVK_ST_SIGNAL;
      else if (fallback >= 0 && out_beats >= fallback && out_beats < fallback + 20)
        seq_state <= DVK_ST_FO_COARSE;
      else if (fallback >= 0 && out_beats >= fallback + 20 && out_beats < fallback + 60)
        seq_state <= DVK_ST_TIMING;
      else if (out_beats < n_cma) seq_state <= DVK_ST_EQ_CMA;
      else if (out_beats < n_cma + n_rde) seq_state <= DVK_ST_EQ_RDE;
      else seq_state <= DVK_ST_EQ_DD;
    end
  end

  always @(posedge clk) begin
    limit_run <= tap_limit ? limit_run + 1 : 0;
    if (limit_due) begin
      recentre_en <= 1'b0;
      limit_step  <= limit_step + 1;
      limit_low   <= 0;
    end else if (limit_step == 1 || limit_step == 3) begin
      limit_low <= limit_low + 1;
      if (limit_low == limit_hold) begin
        recentre_en <= 1'b1;
        limit_step  <= limit_step + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (reseed_stop != 0 && u_mup.u_centre.reseed_start) reseed_en <= 1'b0;
  end

  // per-clock trace of the MUP inputs and outputs, taps in clocks with a tap strobe
  always @(posedge clk) begin
    integer t;
    if (ftrace != 0) begin
      $fwrite(ftrace, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycles,
              u_mup.rst_n_reg, acq_restart, seq_state, sym_valid, dec_valid, dec_beat, eq_conv,
              mup_tap_valid, ofs_value(mup_tap_offset), tap_limit, reseed_event, recentre_en,
              reseed_en, ofs_value(win_offset));
      if (mup_tap_valid) begin
        for (t = 0; t < 4 * DVK_NTAP; t = t + 1) begin
          $fwrite(ftrace, " %0d %0d", tap_part(mup_tap_data[t*2*DVK_TAP_W+:DVK_TAP_W]), tap_part(
                  mup_tap_data[t*2*DVK_TAP_W+DVK_TAP_W+:DVK_TAP_W]));
        end
      end
      $fwrite(ftrace, " %0d %0d %0d %0d %0d\n", dq_valid, dq_level, track_en,
              scale[DVK_SCALE_W-1:0], scale[2*DVK_SCALE_W-1:DVK_SCALE_W]);
    end
  end

  // reset, tap load, input lines (one line per clock)
  always @(posedge clk) begin
    integer v;
    integer sus;
    integer j;
    integer vi;
    integer vq;
    cycles <= cycles + 1;
    if (cycles > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
    rst_n <= (cycles >= 4);
    acq_restart <= ((restart_line >= 0) && (cycles == 10 + restart_line)) || (limit_due && limit_step == 2);
    fixed_valid <= fixed_mode && (cycles == 8);
    pair_valid <= 1'b0;
    if (cycles >= 10 && done == 0) begin
      started <= 1;
      code = $fscanf(fin, "%d %d", v, sus);
      if (code != 2) begin
        done <= 1;
      end else begin
        for (j = 0; j < NSMP; j = j + 1) begin
          code = $fscanf(fin, "%d %d", vi, vq);
          if (code != 2) $fatal(1, "short input line");
          pair_data[j*2*DVK_SMP_W+:2*DVK_SMP_W] <= {vq[DVK_SMP_W-1:0], vi[DVK_SMP_W-1:0]};
        end
        pair_valid   <= (v != 0);
        pair_suspect <= (sus != 0);
        line_clock   <= cycles - 10;
      end
    end
    if (done != 0) begin
      tail <= tail + 1;
      if (tail == 200) begin
        $fclose(fout);
        if (ftrace != 0) $fclose(ftrace);
        $display(
            "tb_eq: %0d output beats, eq_conv first at beat %0d, eq_conv at end %0d, drops %0d",
            out_beats, conv_first, eq_conv, u_mup.dec_drop_reg);
        $finish;
      end
    end
  end

  // outputs, decisions
  always @(posedge clk) begin
    integer j;
    integer p;
    integer n;
    reg [DEC_W-1:0] d;
    dec_valid <= 1'b0;
    if (sym_valid) begin
      out_beats <= out_beats + 1;
      if (eq_conv && conv_first < 0) conv_first <= out_beats;
      $fwrite(fout, "%0d %0d %0d", cycles - 11, sym_beat, sym_suspect);
      for (j = 0; j < 2 * SPC; j = j + 1) begin
        $fwrite(fout, " %0d %0d", sext(sym_data[j*2*DVK_SYM_W+:DVK_SYM_W]), sext(
                sym_data[j*2*DVK_SYM_W+DVK_SYM_W+:DVK_SYM_W]));
      end
      $fwrite(fout, "\n");
      for (p = 0; p < 2; p = p + 1) begin
        for (n = 0; n < S; n = n + 1) begin
          j = p * SPC + n;
          d[(p*S+n)*2*DVK_SYM_W+:DVK_SYM_W] =
              slice(sext(sym_data[j*2*DVK_SYM_W+:DVK_SYM_W]), modulation);
          d[(p*S+n)*2*DVK_SYM_W+DVK_SYM_W+:DVK_SYM_W] =
              slice(sext(sym_data[j*2*DVK_SYM_W+DVK_SYM_W+:DVK_SYM_W]), modulation);
        end
      end
      q_data[q_tail%QMAX] = d;
      q_beat[q_tail%QMAX] = sym_beat;
      q_due[q_tail%QMAX] = cycles + dec_delay;
      q_tail = q_tail + 1;
    end
    if (q_head != q_tail && q_due[q_head%QMAX] == cycles + 1) begin
      dec_valid <= 1'b1;
      dec_data  <= q_data[q_head%QMAX];
      dec_beat  <= q_beat[q_head%QMAX];
      q_head = q_head + 1;
    end
  end

  // unit phasors
  initial begin
    integer j;
    for (j = 0; j < 2 * S; j = j + 1) begin
      dec_phasor[j*2*DVK_PHS_W+:2*DVK_PHS_W] = {12'sd0, 12'sd1024};
    end
  end

endmodule
