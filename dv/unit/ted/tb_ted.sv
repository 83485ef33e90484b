// TED testbench: replays model bins and compares timing words, tone and lock every clock.
module tb_ted;

  parameter integer SPC = 8;
  parameter integer NFFT = 32;
  parameter integer MAX_CLK = 12000;

  localparam integer BIN_W = 2 * NFFT * 24;
  localparam integer STIM_W = BIN_W + 40;
  localparam integer EXP_W = 53;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [3:0] seq_state = 4'd0;
  reg [15:0] cfg_tone_thr = 16'd0;
  reg gb_overflow = 1'b0;
  reg s_bin_valid = 1'b0;
  reg [BIN_W-1:0] s_bin_data = '0;
  reg s_bin_bank = 1'b0;
  reg [15:0] s_bin_offset = '0;
  wire m_tim_valid;
  wire [15:0] m_tim_mu;
  wire [15:0] m_tim_step;
  wire m_tone_valid;
  wire [15:0] m_tone_metric;
  wire m_tone_bank;
  wire tim_lock;
  wire tim_loss;

  reg [STIM_W-1:0] stim[MAX_CLK];
  reg [EXP_W-1:0] expect_mem[MAX_CLK];

  dvk_ted #(
      .SPC (SPC),
      .NFFT(NFFT)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_tone_thr (cfg_tone_thr),
      .gb_overflow  (gb_overflow),
      .s_bin_valid  (s_bin_valid),
      .s_bin_data   (s_bin_data),
      .s_bin_bank   (s_bin_bank),
      .s_bin_offset (s_bin_offset),
      .m_tim_valid  (m_tim_valid),
      .m_tim_mu     (m_tim_mu),
      .m_tim_step   (m_tim_step),
      .m_tone_valid (m_tone_valid),
      .m_tone_metric(m_tone_metric),
      .m_tone_bank  (m_tone_bank),
      .tim_lock     (tim_lock),
      .tim_loss     (tim_loss)
  );

  always #1 clk = ~clk;

  integer errors = 0;
  integer words = 0;
  integer tones = 0;
  integer locked_clocks = 0;
  integer fallbacks = 0;
  integer relocks = 0;
  integer cut_short = 0;
  integer metrics_since = -1;
  reg [3:0] state_last = 4'd0;
  reg drop_due = 1'b0;
  integer overflows = 0;
  integer cleared_words = 0;
  integer clear_due = -1;
  integer clear_step = 0;

  // The words of the beats presented while the loop is held carry the start step of the next run,
  // the same in every word of a held stretch and within the ADC's range.
  integer attempt_ends = 0;
  reg running_last = 1'b0;
  reg held_word[0:MAX_CLK+3];
  reg in_stretch = 1'b0;
  integer start_step = 0;
  integer stretches = 0;
  integer held_words = 0;
  integer nclk = 0;
  integer cycle = 0;
  string dir;
  reg [EXP_W-1:0] expected;
  reg [EXP_W-1:0] actual;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = "build/ted";
    if (!$value$plusargs("nclk=%d", nclk)) nclk = 0;
    if (nclk <= 0 || nclk > MAX_CLK) begin
      $display("FAIL ted: bad clock count %0d", nclk);
      $finish;
    end
    for (int slot = 0; slot <= MAX_CLK + 3; slot++) held_word[slot] = 1'b0;
    $readmemh({dir, "/stim.hex"}, stim);
    $readmemh({dir, "/exp.hex"}, expect_mem);
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
    #0.5;
    for (int index = 0; index < nclk; index++) begin
      s_bin_data = stim[index][BIN_W-1:0];
      s_bin_offset = stim[index][BIN_W+:16];
      cfg_tone_thr = stim[index][BIN_W+16+:16];
      s_bin_valid = stim[index][BIN_W+32];
      s_bin_bank = stim[index][BIN_W+33];
      acq_restart = stim[index][BIN_W+34];
      seq_state = stim[index][BIN_W+35+:4];
      gb_overflow = stim[index][BIN_W+39];
      #0.1;

      if (!acq_restart && running_last && seq_state < 4'd3) attempt_ends++;
      running_last = seq_state >= 4'd3 && !acq_restart;
      if (s_bin_valid && (seq_state < 4'd3 || acq_restart)) held_word[index+2] = 1'b1;

      expected = expect_mem[index];
      actual = {
        tim_loss,
        tim_lock,
        m_tone_bank,
        m_tone_metric,
        m_tone_valid,
        m_tim_step,
        m_tim_mu,
        m_tim_valid
      };
      if (!m_tim_valid) actual[32:1] = '0;
      if (!m_tone_valid) actual[50:34] = '0;
      if (actual !== expected) begin
        if (errors < 10) $display("ERROR clock %0d: dut %h model %h", index, actual, expected);
        errors++;
      end
      // the word of a beat presented while the loop is held carries mu 0 and the start step
      if (m_tim_valid && held_word[index]) begin
        held_words++;
        if (!in_stretch) begin
          stretches++;
          start_step = $signed(m_tim_step);
        end
        in_stretch = 1'b1;
        if (m_tim_mu !== 16'd0 || $signed(
                m_tim_step
            ) != start_step || start_step < 0 || start_step > 2097) begin
          $display("ERROR clock %0d: held word mu %0d step %0d, start step %0d", index, m_tim_mu,
                   $signed(m_tim_step), start_step);
          errors++;
        end
      end else if (m_tim_valid) begin
        in_stretch = 1'b0;
      end

      // the word of the bins after an overflow carries the attempt's start step
      if (index == clear_due && m_tim_valid) begin
        cleared_words++;
        if (m_tim_step !== clear_step[15:0]) begin
          $display("ERROR clock %0d: step %0d in the first word after an overflow", index,
                   $signed(m_tim_step));
          errors++;
        end
      end
      if (gb_overflow && seq_state >= 4'd3 && !acq_restart) begin
        overflows++;
        clear_due  = index + 3;
        clear_step = start_step;
      end

      // fall-back into TIMING while locked
      if (drop_due && tim_lock) begin
        $display("ERROR clock %0d: tim_lock still high after entering TIMING", index);
        errors++;
      end
      drop_due = 1'b0;
      if (metrics_since >= 0 && tim_lock) begin
        if (metrics_since < 64) begin
          $display("ERROR clock %0d: lock again after only %0d metrics", index, metrics_since);
          errors++;
        end else begin
          relocks++;
        end
        metrics_since = -1;
      end
      if (metrics_since >= 0 && seq_state != 4'd3) begin
        cut_short++;
        metrics_since = -1;
      end
      if (metrics_since >= 0 && m_tone_valid) metrics_since++;
      if (seq_state == 4'd3 && state_last != 4'd3 && tim_lock) begin
        fallbacks++;
        drop_due = 1'b1;
        metrics_since = 0;
      end
      state_last = seq_state;

      if (m_tim_valid) words++;
      if (m_tone_valid) tones++;
      if (tim_lock) locked_clocks++;
      @(posedge clk);
      #0.5;
    end
    $display("ted N=%0d: %0d clocks, %0d timing words, %0d tone metrics, %0d clocks locked", NFFT,
             nclk, words, tones, locked_clocks);
    $display("ted N=%0d: %0d fall-backs to TIMING while locked, %0d locked again, %0d cut short",
             NFFT, fallbacks, relocks, cut_short);
    $display("ted N=%0d: %0d gearbox overflows in the loop, %0d first words after them", NFFT,
             overflows, cleared_words);
    $display("ted N=%0d: %0d attempts ended, %0d words of held beats in %0d stretches", NFFT,
             attempt_ends, held_words, stretches);
    if (errors == 0 && words > 0 && tones > 0 && locked_clocks > 0 && relocks > 0 &&
        relocks + cut_short == fallbacks && overflows > 0 && cleared_words > 0 && attempt_ends >= 2 &&
        held_words > 0)
      $display("PASS ted %s", dir);
    else $display("FAIL ted %s: %0d errors", dir, errors);
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLK + 100) begin
      $display("FAIL ted: watchdog");
      $finish;
    end
  end

endmodule
