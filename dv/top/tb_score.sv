// Scoreboard: the reference model run beside dvk_top and compared clock by clock
module tb_score #(
    parameter int SPC = 8,
    parameter int NFFT = 32,
    parameter int CDC_EN = 1,
    parameter int QAM64_EN = 1,
    parameter int SNAP_EN = 1,
    localparam int Grad = SPC < 16 ? SPC : 16
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [2*SPC*8-1:0] adc_xi,
    input logic [2*SPC*8-1:0] adc_xq,
    input logic [2*SPC*8-1:0] adc_yi,
    input logic [2*SPC*8-1:0] adc_yq,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic m_axis_tvalid,
    input logic [SPC*60-1:0] m_axis_tdata,
    input logic [2*SPC:0] m_axis_tuser,
    input logic irq,

    // unit boundaries of dvk_top
    input logic [3:0] seq_state,
    input logic force_erase,
    input logic acq_restart,
    input logic los,
    input logic fe_settled,
    input logic [127:0] clip_cnt,
    input logic [11:0] cd_est,
    input logic tim_lock,
    input logic tim_loss,
    input logic gb_overflow,
    input logic eq_conv,
    input logic [19:0] fo_est,
    input logic fo_done,
    input logic frm_sync,
    input logic mon_valid,
    input logic [31:0] sig_pow,
    input logic [31:0] noise_var,
    input logic fe_smp_valid,
    input logic [SPC*80-1:0] fe_smp_data,
    input logic fe_smp_suspect,
    input logic cdc_smp_valid,
    input logic [SPC*80-1:0] cdc_smp_data,
    input logic cdc_smp_suspect,
    input logic cdc_bin_valid,
    input logic [NFFT*48-1:0] cdc_bin_data,
    input logic cdc_bin_bank,
    input logic [15:0] cdc_bin_offset,
    input logic ted_tim_valid,
    input logic [15:0] ted_tim_mu,
    input logic [15:0] ted_tim_step,
    input logic ted_tone_valid,
    input logic [15:0] ted_tone_metric,
    input logic ted_tone_bank,
    input logic rsm_pair_valid,
    input logic [SPC*80-1:0] rsm_pair_data,
    input logic rsm_pair_suspect,
    input logic meq_sym_valid,
    input logic [SPC*40-1:0] meq_sym_data,
    input logic [12:0] meq_sym_beat,
    input logic meq_sym_suspect,
    input logic meq_win_valid,
    input logic [(2*Grad+14)*40-1:0] meq_win_data,
    input logic [12:0] meq_win_beat,
    input logic mup_tap_valid,
    input logic [1439:0] mup_tap_data,
    input logic [2:0] mup_tap_offset,
    input logic foe_sym_valid,
    input logic [SPC*40-1:0] foe_sym_data,
    input logic [12:0] foe_sym_beat,
    input logic foe_sym_suspect,
    input logic cpr_sym_valid,
    input logic [SPC*40-1:0] cpr_sym_data,
    input logic [12:0] cpr_sym_beat,
    input logic cpr_sym_suspect,
    input logic [2*SPC-1:0] cpr_sym_jump,
    input logic cpr_dec_valid,
    input logic [12:0] cpr_dec_beat,
    input logic [Grad*40-1:0] cpr_dec_data,
    input logic [Grad*48-1:0] cpr_dec_phasor,
    input logic [27:0] cpr_scale,
    input logic frm_frm_valid,
    input logic [SPC*40-1:0] frm_frm_data,
    input logic [2*SPC-1:0] frm_frm_erase,
    input logic [2*SPC-1:0] frm_frm_known,
    input logic [4*SPC-1:0] frm_frm_ref,
    input logic frm_frm_start
);

  localparam int BinBits = NFFT * 48;
  localparam int BusBits = ((BinBits > SPC * 80 ? BinBits : SPC * 80) + 1440 + 64 + 31) / 32 * 32;
  localparam int BusWords = BusBits / 32;
  localparam int AdcBits = 2 * SPC * 8;
  localparam int ReleaseEdges = 3;

  typedef bit [BusBits-1:0] bus_t;

  import "DPI-C" function int tb_model_load(input string path);
  import "DPI-C" function int tb_model_open(
    input int spc,
    input int nfft,
    input int cdc_en,
    input int qam64_en,
    input int snap_en
  );
  import "DPI-C" function void tb_model_follow(input int state);
  import "DPI-C" function void tb_model_step(
    input int valid,
    input bit [AdcBits-1:0] xi,
    input bit [AdcBits-1:0] xq,
    input bit [AdcBits-1:0] yi,
    input bit [AdcBits-1:0] yq,
    input int psel,
    input int penable,
    input int pwrite,
    input int paddr,
    input int pwdata
  );
  import "DPI-C" function int tb_model_pull(
    input string stream,
    output bit [BusBits-1:0] data,
    input int words
  );
  import "DPI-C" function int tb_model_status(input string name);
  import "DPI-C" function void tb_model_fail();
  import "DPI-C" function void tb_tap_start();
  import "DPI-C" function void tb_tap_beat(
    input bit [SPC*80-1:0] data,
    input int words_per_pol
  );

  bit enabled = 0;
  bit keep_going = 0;
  bit follow = 0;
  bit front_only = 0;
  bit opened = 0;
  int edges_high = 0;
  longint clock = 0;
  longint compared = 0;

  // per stream: valid beats compared and whether it has mismatched
  int beats[string];
  bit failed[string];

  // after a mismatch of the valid bit, the next valid clock on each side
  longint chase_model[string];
  longint chase_design[string];

  initial begin
    string path;
    if ($value$plusargs("model=%s", path)) begin
      if (tb_model_load(path) != 0) begin
        $display("FAIL scoreboard: model %s did not load", path);
        $fatal(1);
      end
      enabled = 1;
      keep_going = $test$plusargs("sb_all");
      follow = $test$plusargs("sb_follow");
      front_only = $test$plusargs("sb_front");
      $display("scoreboard: model %s%s%s", path,
               keep_going ? ", first mismatch of every stream" : "",
               follow ? ", model follows the design's sequencer state" : "");
    end
  end

  // every status name must exist in the model, checked once after open
  string status_names[] = '{
      "los",
      "fe_settled",
      "cd_est",
      "tim_lock",
      "tim_loss",
      "gb_overflow",
      "eq_conv",
      "fo_est",
      "fo_done",
      "frm_sync",
      "mon_valid",
      "sig_pow",
      "noise_var",
      "seq_state",
      "force_erase",
      "acq_restart",
      "pready",
      "prdata",
      "pslverr",
      "irq",
      "fe_suspect",
      "cdc_suspect",
      "rsm_suspect",
      "meq_suspect",
      "foe_suspect",
      "cpr_suspect",
      "meq_beat",
      "foe_beat",
      "cpr_beat",
      "dec_beat",
      "cpr_scale",
      "frm_start",
      "bin_bank",
      "bin_offset",
      "tone_bank",
      "tap_offset"
  };

  function automatic void open_model();
    if (tb_model_open(SPC, NFFT, CDC_EN, QAM64_EN, SNAP_EN) != 0) begin
      $display("FAIL scoreboard: model did not open");
      $fatal(1);
    end
    foreach (status_names[k]) begin
      if (tb_model_status(status_names[k]) == -1) begin
        $display("FAIL scoreboard: the model gives no %s", status_names[k]);
        $fatal(1);
      end
    end
    opened = 1;
  endfunction

  function automatic longint signed_field(bus_t bus, int at, int width);
    longint value = longint'(bus[at+:32]) & ((64'd1 << width) - 1);
    if (value[width-1]) value -= 64'd1 << width;
    return value;
  endfunction

  function automatic string word_text(bus_t bus, int lane, int width, bit complex_word);
    if (!complex_word) return $sformatf("%0d", bus[lane*width+:32] & ((64'd1 << width) - 1));
    return $sformatf(
        "(%0d, %0d)",
        signed_field(
            bus, 2 * lane * width, width
        ),
        signed_field(
            bus, 2 * lane * width + width, width
        )
    );
  endfunction

  function automatic void mismatch(string stream, string lane, string expected, string got);
    if (failed.exists(stream)) return;
    failed[stream] = 1;
    tb_model_fail();
    $display("MISMATCH stream %s clock %0d beat %0d lane %s expected %s got %s", stream, clock,
             beats.exists(stream) ? beats[stream] : 0, lane, expected, got);
    if (!keep_going) begin
      $display("FAIL scoreboard: stopped at the first mismatching stream");
      $fatal(1);
    end
  endfunction

  // Compares valid and, in a valid beat, every word of the bus. A word is a
  // complex {Q, I} pair of two width-bit parts, or a plain width-bit field.
  function automatic bit compare_bus(string stream, string pull_name, bit got_valid, bus_t got,
                                     int width, int words, bit complex_word);
    bus_t expected;
    int   expected_valid;
    int   bits = words * width * (complex_word ? 2 : 1);
    if (failed.exists(stream) && !chase_model.exists(stream)) return 0;
    expected_valid = tb_model_pull(pull_name, expected, BusWords);
    if (expected_valid < 0) begin
      $display("FAIL scoreboard: the model gives no %s stream", pull_name);
      $fatal(1);
    end
    if (failed.exists(stream)) begin
      chase(stream, expected_valid[0], got_valid);
      return 0;
    end
    if (got_valid != expected_valid[0]) begin
      chase_model[stream]  = -1;
      chase_design[stream] = -1;
      mismatch(stream, "valid", $sformatf("%0d", expected_valid), $sformatf("%0d", got_valid));
      return 0;
    end
    if (!got_valid) return 0;
    for (int lane = 0; lane < words; lane++) begin
      int at = lane * width * (complex_word ? 2 : 1);
      int span = width * (complex_word ? 2 : 1);
      if ((got[at+:64] ^ expected[at+:64]) & ((65'd1 << span) - 1)) begin
        mismatch(stream, $sformatf("%0d of %0d", lane, words), word_text(
                 expected, lane, width, complex_word), word_text(got, lane, width, complex_word));
        return 0;
      end
    end
    if (bits > 0) return 1;
    return 0;
  endfunction

  function automatic void chase(string stream, bit model_valid, bit design_valid);
    if (model_valid && chase_model[stream] < 0) chase_model[stream] = clock;
    if (design_valid && chase_design[stream] < 0) chase_design[stream] = clock;
    if (chase_model[stream] < 0 || chase_design[stream] < 0) return;
    $display(
        "         %s: first valid beat after the mismatch in the model at clock %0d, in the design at %0d",
        stream, chase_model[stream], chase_design[stream]);
    chase_model.delete(stream);
    chase_design.delete(stream);
  endfunction

  function automatic void compare_field(string stream, string field, int model_name_value,
                                        longint got, int width);
    longint mask = (64'd1 << width) - 1;
    if (failed.exists(stream)) return;
    if ((longint'(model_name_value) & mask) != (got & mask))
      mismatch(stream, field, $sformatf("%0d", longint'(model_name_value) & mask), $sformatf(
               "%0d", got & mask));
  endfunction

  function automatic void count(string stream, bit valid);
    if (!valid || failed.exists(stream)) return;
    if (beats.exists(stream)) beats[stream]++;
    else beats[stream] = 1;
  endfunction

  // pipeline order, so the first mismatch reported is the earliest stream
  function automatic void compare_clock();
    bus_t got;
    bit   both;

    // front end
    got = '0;
    got[SPC*80-1:0] = fe_smp_data;
    both = compare_bus("fe", "fe", fe_smp_valid, got, 10, 4 * SPC, 1);
    if (both) compare_field("fe", "suspect", tb_model_status("fe_suspect"), fe_smp_suspect, 1);
    count("fe", both);
    compare_field("los", "-", tb_model_status("los"), los, 1);
    compare_field("fe_settled", "-", tb_model_status("fe_settled"), fe_settled, 1);
    got = '0;
    got[127:0] = clip_cnt;
    void'(compare_bus("clip_cnt", "clip_cnt", 1'b1, got, 32, 4, 0));

    // dispersion compensator and its bins
    got = '0;
    got[SPC*80-1:0] = cdc_smp_data;
    both = compare_bus("cdc", "cdc", cdc_smp_valid, got, 10, 4 * SPC, 1);
    if (both) compare_field("cdc", "suspect", tb_model_status("cdc_suspect"), cdc_smp_suspect, 1);
    count("cdc", both);
    got = '0;
    got[BinBits-1:0] = cdc_bin_data;
    both = compare_bus("bin", "bin", cdc_bin_valid, got, 12, 2 * NFFT, 1);
    if (both) begin
      compare_field("bin", "bank", tb_model_status("bin_bank"), cdc_bin_bank, 1);
      compare_field("bin", "offset", tb_model_status("bin_offset"), cdc_bin_offset, 16);
    end
    count("bin", both);
    compare_field("cd_est", "-", tb_model_status("cd_est"), cd_est, 12);

    // timing detector
    got = '0;
    got[31:0] = {ted_tim_step, ted_tim_mu};
    count("tim", compare_bus("tim", "tim", ted_tim_valid, got, 32, 1, 0));
    got = '0;
    got[15:0] = ted_tone_metric;
    both = compare_bus("tone", "tone", ted_tone_valid, got, 16, 1, 0);
    if (both) compare_field("tone", "bank", tb_model_status("tone_bank"), ted_tone_bank, 1);
    count("tone", both);
    compare_field("tim_lock", "-", tb_model_status("tim_lock"), tim_lock, 1);
    compare_field("tim_loss", "-", tb_model_status("tim_loss"), tim_loss, 1);

    // resampler
    got = '0;
    got[SPC*80-1:0] = rsm_pair_data;
    both = compare_bus("rsm", "rsm", rsm_pair_valid, got, 10, 4 * SPC, 1);
    if (both) compare_field("rsm", "suspect", tb_model_status("rsm_suspect"), rsm_pair_suspect, 1);
    count("rsm", both);
    compare_field("gb_overflow", "-", tb_model_status("gb_overflow"), gb_overflow, 1);

    if (!front_only) compare_back();
    compare_control();
    compared++;
  endfunction

  function automatic void compare_back();
    bus_t got;
    bit   both;

    // equalizer, its windows and taps
    got = '0;
    got[SPC*40-1:0] = meq_sym_data;
    both = compare_bus("meq", "meq", meq_sym_valid, got, 10, 2 * SPC, 1);
    if (both) begin
      compare_field("meq", "beat number", tb_model_status("meq_beat"), meq_sym_beat, 13);
      compare_field("meq", "suspect", tb_model_status("meq_suspect"), meq_sym_suspect, 1);
    end
    count("meq", both);
    got = '0;
    got[(2*Grad+14)*40-1:0] = meq_win_data;
    both = compare_bus("win", "win", meq_win_valid, got, 10, 2 * (2 * Grad + 14), 1);
    if (both) compare_field("win", "beat number", tb_model_status("meq_beat"), meq_win_beat, 13);
    count("win", both);
    got = '0;
    got[1439:0] = mup_tap_data;
    both = compare_bus("taps", "taps", mup_tap_valid, got, 12, 60, 1);
    if (both) compare_field("taps", "offset", tb_model_status("tap_offset"), mup_tap_offset, 3);
    count("taps", both);
    compare_field("eq_conv", "-", tb_model_status("eq_conv"), eq_conv, 1);

    // frequency offset estimator
    got = '0;
    got[SPC*40-1:0] = foe_sym_data;
    both = compare_bus("foe", "foe", foe_sym_valid, got, 10, 2 * SPC, 1);
    if (both) begin
      compare_field("foe", "beat number", tb_model_status("foe_beat"), foe_sym_beat, 13);
      compare_field("foe", "suspect", tb_model_status("foe_suspect"), foe_sym_suspect, 1);
    end
    count("foe", both);
    compare_field("fo_est", "-", tb_model_status("fo_est"), fo_est, 20);
    compare_field("fo_done", "-", tb_model_status("fo_done"), fo_done, 1);

    // phase search and its decisions
    got = '0;
    got[SPC*40-1:0] = cpr_sym_data;
    both = compare_bus("cpr", "cpr", cpr_sym_valid, got, 10, 2 * SPC, 1);
    if (both) begin
      compare_field("cpr", "beat number", tb_model_status("cpr_beat"), cpr_sym_beat, 13);
      compare_field("cpr", "suspect", tb_model_status("cpr_suspect"), cpr_sym_suspect, 1);
    end
    count("cpr", both);
    got = '0;
    got[2*SPC-1:0] = cpr_sym_jump;
    count("cpr_jump", compare_bus("cpr_jump", "cpr_jump", cpr_sym_valid, got, 1, 2 * SPC, 0));
    got = '0;
    got[Grad*40-1:0] = cpr_dec_data;
    both = compare_bus("dec", "dec", cpr_dec_valid, got, 10, 2 * Grad, 1);
    if (both) compare_field("dec", "beat number", tb_model_status("dec_beat"), cpr_dec_beat, 13);
    count("dec", both);
    got = '0;
    got[Grad*48-1:0] = cpr_dec_phasor;
    count("dec_phasor", compare_bus("dec_phasor", "dec_phasor", cpr_dec_valid, got, 12, 2 * Grad, 1
          ));
    compare_field("cpr_scale", "-", tb_model_status("cpr_scale"), cpr_scale, 28);

    // frame unit
    got = '0;
    got[SPC*40-1:0] = frm_frm_data;
    both = compare_bus("frm", "frm", frm_frm_valid, got, 10, 2 * SPC, 1);
    if (both) compare_field("frm", "start", tb_model_status("frm_start"), frm_frm_start, 1);
    count("frm", both);
    got = '0;
    got[2*SPC-1:0] = frm_frm_erase;
    count("frm_erase", compare_bus("frm_erase", "frm_erase", frm_frm_valid, got, 1, 2 * SPC, 0));
    got = '0;
    got[2*SPC-1:0] = frm_frm_known;
    count("frm_known", compare_bus("frm_known", "frm_known", frm_frm_valid, got, 1, 2 * SPC, 0));
    got = '0;
    got[4*SPC-1:0] = frm_frm_ref;
    count("frm_ref", compare_bus("frm_ref", "frm_ref", frm_frm_valid, got, 2, 2 * SPC, 0));
    compare_field("frm_sync", "-", tb_model_status("frm_sync"), frm_sync, 1);

    // demapper output at the port
    got = '0;
    got[SPC*60-1:0] = m_axis_tdata;
    count("llr", compare_bus("llr", "llr", m_axis_tvalid, got, 5, 12 * SPC, 0));
    got = '0;
    got[2*SPC:0] = m_axis_tuser;
    count("tuser", compare_bus("tuser", "tuser", m_axis_tvalid, got, 1, 2 * SPC + 1, 0));
    compare_field("mon_valid", "-", tb_model_status("mon_valid"), mon_valid, 1);

    // the CPR's scale target reads both in every clock
    compare_field("sig_pow", "-", tb_model_status("sig_pow"), sig_pow, 32);
    compare_field("noise_var", "-", tb_model_status("noise_var"), noise_var, 32);
  endfunction

  function automatic void compare_control();
    // control unit and the APB port as firmware sees it
    compare_field("seq_state", "-", tb_model_status("seq_state"), seq_state, 4);
    compare_field("force_erase", "-", tb_model_status("force_erase"), force_erase, 1);
    compare_field("acq_restart", "-", tb_model_status("acq_restart"), acq_restart, 1);
    compare_field("pready", "-", tb_model_status("pready"), s_apb_pready, 1);
    if (s_apb_pready) begin
      compare_field("apb", $sformatf("prdata of %03x", s_apb_paddr), tb_model_status("prdata"),
                    s_apb_prdata, 32);
      compare_field("apb", $sformatf("pslverr of %03x", s_apb_paddr), tb_model_status("pslverr"),
                    s_apb_pslverr, 1);
    end
    compare_field("irq", "-", tb_model_status("irq"), irq, 1);
  endfunction

  // Inputs and outputs of a clock are stable at its falling edge. The units
  // apply reset up to R2, so the clock ending at R3 is their first clock after
  // reset and the model's first step. A fresh model stands in for the reset.
  always @(negedge clk) begin
    clock++;
    if (enabled) begin
      if (!rst_n) begin
        edges_high = 0;
        opened = 0;
      end else if (edges_high < ReleaseEdges) begin
        edges_high++;
      end else begin
        if (!opened) open_model();
        if (follow) tb_model_follow(int'(seq_state));
        tb_model_step(adc_valid, adc_xi, adc_xq, adc_yi, adc_yq, s_apb_psel, s_apb_penable,
                      s_apb_pwrite, int'(s_apb_paddr), s_apb_pwdata);
        compare_clock();
      end
    end
  end

  // Snapshot tap as the design presents it. The action edge of a START write
  // ends the first access clock, so the beat of the clock in which the write
  // completes is the first one taken, and recording starts there.
  int tap_src = -1;

  always @(negedge clk) begin
    if (!rst_n) begin
      tap_src = -1;
    end else begin
      if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_paddr == 12'h200 &&
          s_apb_pwdata[8] && !s_apb_pslverr) begin
        tap_src = int'(s_apb_pwdata[1:0]);
        tb_tap_start();
      end
      case (tap_src)
        0: if (fe_smp_valid) tb_tap_beat(fe_smp_data, 2 * SPC);
        1: if (meq_sym_valid) tb_tap_beat({{(SPC * 40) {1'b0}}, meq_sym_data}, SPC);
        2: if (cpr_sym_valid) tb_tap_beat({{(SPC * 40) {1'b0}}, cpr_sym_data}, SPC);
        default: ;
      endcase
    end
  end

  // The design's CPR output from FRAME on, for checks of which transmitted
  // polarization each output carries. It is written with or without the model.
  localparam logic [3:0] StateFrame = 4'd7;
  int cpr_fd = 0;

  initial begin
    string path;
    if ($value$plusargs("cpr_dump=%s", path)) begin
      cpr_fd = $fopen(path, "w");
      if (cpr_fd == 0) begin
        $display("FAIL scoreboard: CPR dump %s not opened", path);
        $fatal(1);
      end
      $fdisplay(cpr_fd, "# clock seq_state suspect words (pol*lanes+lane, {Q,I} 10-bit)");
    end
  end

  always @(negedge clk) begin
    if (cpr_fd != 0 && rst_n && cpr_sym_valid && seq_state >= StateFrame) begin
      $fdisplay(cpr_fd, "%0d %0d %0d %h", clock, seq_state, cpr_sym_suspect, cpr_sym_data);
    end
  end

  // The TED's timing words, for checks of the step in LOCKED
  int tim_fd = 0;

  initial begin
    string path;
    if ($value$plusargs("tim_dump=%s", path)) begin
      tim_fd = $fopen(path, "w");
      if (tim_fd == 0) begin
        $display("FAIL scoreboard: timing dump %s not opened", path);
        $fatal(1);
      end
      $fdisplay(tim_fd, "# clock seq_state step (signed, 2^-21 sample per sample) mu");
    end
  end

  always @(negedge clk) begin
    if (tim_fd != 0 && rst_n && ted_tim_valid) begin
      $fdisplay(tim_fd, "%0d %0d %0d %0d", clock, seq_state, $signed(ted_tim_step), ted_tim_mu);
    end
  end

  final begin
    string text = "";
    if (cpr_fd != 0) $fclose(cpr_fd);
    if (tim_fd != 0) $fclose(tim_fd);
    if (enabled) begin
      foreach (beats[stream]) text = {text, $sformatf(" %s %0d", stream, beats[stream])};
      $display("scoreboard: %0d clocks compared, valid beats matched:%s", compared, text);
      if (failed.size() != 0) begin
        text = "";
        foreach (failed[stream]) text = {text, " ", stream};
        $display("scoreboard: mismatching streams:%s", text);
      end
    end
  end

endmodule
