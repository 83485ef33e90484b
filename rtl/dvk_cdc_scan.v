// Blind dispersion scan. Each trial span gets K consecutive bank builds,
// tagged with the trial number, and is scored by the TED's tone readings of
// the first M bins beats that its banks multiplied. Bins beats and readings are numbered in the
// same order, so a trial's window of readings is known from the number of its
// first bins beat. A coarse grid is followed by a fine grid around the best
// coarse trial, and the best trial stays in the span request. A later entry
// to CD_SCAN can load a retry span instead of sweeping again.
module dvk_cdc_scan #(
    parameter integer SPC  = 8,
    parameter integer NFFT = 32
) (
    clk,
    rst_n,
    restart,
    seq_state,
    cfg_cd_mode,
    cfg_cd_span,
    cfg_cd_range,
    build_start,
    active_bank,
    s_bin_valid,
    s_bin_bank,
    s_tone_valid,
    s_tone_metric,
    s_tone_bank,
    scan_own,
    scan_span,
    scan_done,
    scan_fail
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [1:0] cfg_cd_mode;
  input wire [DVK_CD_W-1:0] cfg_cd_span;
  input wire [DVK_CD_RANGE_W-1:0] cfg_cd_range;
  input wire build_start;
  input wire active_bank;
  input wire s_bin_valid;
  input wire s_bin_bank;
  input wire s_tone_valid;
  input wire [DVK_TONE_W-1:0] s_tone_metric;
  input wire s_tone_bank;
  output wire scan_own;
  output wire [DVK_CD_W-1:0] scan_span;
  output wire scan_done;
  output wire scan_fail;

  localparam integer WIDE_W = DVK_CD_W + 1;
  localparam integer LIMIT_INT = 4 * (NFFT - 2 * SPC);
  localparam integer READS = 3072 / SPC;
  localparam integer READS_LAST_INT = READS - 1;
  localparam integer BUILD_LEN = NFFT / 4 + 15;
  localparam integer BUILDS = (3 * READS + 2 * BUILD_LEN - 1) / (2 * BUILD_LEN);
  localparam integer BUILDS_LAST_INT = BUILDS - 1;
  localparam integer SEQ_W = 12;
  localparam integer TAG_W = 6;
  localparam integer SCORE_W = DVK_TONE_W + $clog2(READS);
  localparam integer TAKE_W = $clog2(BUILDS + 1);
  localparam integer DEPTH = 4;
  localparam integer COUNT_W = 3;
  localparam integer FINE = 8;
  localparam integer COARSE_STEP_INT = 64;
  localparam integer ALIAS_INT = (24 * NFFT + 2) / 5;
  localparam signed [WIDE_W-1:0] LIMIT = LIMIT_INT[WIDE_W-1:0];
  localparam signed [WIDE_W-1:0] COARSE_STEP = COARSE_STEP_INT[WIDE_W-1:0];
  localparam signed [WIDE_W-1:0] ALIAS = ALIAS_INT[WIDE_W-1:0];
  localparam [SEQ_W-1:0] READS_W = READS[SEQ_W-1:0];
  localparam [SEQ_W-1:0] READS_LAST = READS_LAST_INT[SEQ_W-1:0];
  localparam [TAKE_W-1:0] BUILDS_LAST = BUILDS_LAST_INT[TAKE_W-1:0];

  // states
  localparam [3:0] SC_IDLE = 4'd0;
  localparam [3:0] SC_RANGE = 4'd1;
  localparam [3:0] SC_CLAMP = 4'd2;
  localparam [3:0] SC_COARSE = 4'd3;
  localparam [3:0] SC_WAIT_COARSE = 4'd4;
  localparam [3:0] SC_FINE_PREP = 4'd5;
  localparam [3:0] SC_FINE_LOAD = 4'd6;
  localparam [3:0] SC_FINE = 4'd7;
  localparam [3:0] SC_WAIT_FINE = 4'd8;
  localparam [3:0] SC_DECIDE = 4'd9;
  localparam [3:0] SC_DONE = 4'd10;
  localparam [3:0] SC_FAIL = 4'd11;
  localparam [3:0] SC_STOP = 4'd12;

  reg [3:0] state_reg;
  reg [DVK_ST_W-1:0] state_last_reg;
  wire scan_entry = (seq_state == DVK_ST_CD_SCAN) && (state_last_reg != DVK_ST_CD_SCAN) &&
      (cfg_cd_mode == DVK_CD_SCAN);
  wire active = (state_reg >= SC_RANGE) && (state_reg <= SC_DECIDE);
  wire running = (state_reg >= SC_COARSE) && (state_reg <= SC_WAIT_FINE);
  wire coarse_phase = (state_reg == SC_COARSE) || (state_reg == SC_WAIT_COARSE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_last_reg <= DVK_ST_IDLE;
    end else begin
      state_last_reg <= seq_state;
    end
  end

  // range
  reg signed [WIDE_W-1:0] lo_reg;
  reg signed [WIDE_W-1:0] hi_reg;
  wire [WIDE_W-1:0] range_wide = {{(WIDE_W - DVK_CD_RANGE_W - 3) {1'b0}}, cfg_cd_range, 3'b000};
  wire signed [WIDE_W-1:0] half = (cfg_cd_range == {DVK_CD_RANGE_W{1'b0}}) ? LIMIT : range_wide;
  wire signed [WIDE_W-1:0] centre = {cfg_cd_span[DVK_CD_W-1], cfg_cd_span};

  function automatic signed [WIDE_W-1:0] clamp;
    input signed [WIDE_W-1:0] value;
    input signed [WIDE_W-1:0] low;
    input signed [WIDE_W-1:0] high;
    begin
      if (value < low) begin
        clamp = low;
      end else if (value > high) begin
        clamp = high;
      end else begin
        clamp = value;
      end
    end
  endfunction

  // request and trial issue
  reg signed [WIDE_W-1:0] req_reg;
  reg issue_valid_reg;
  reg [TAG_W-1:0] issue_tag_reg;
  reg [TAG_W-1:0] coarse_count_reg;
  reg [2:0] fine_index_reg;
  reg signed [WIDE_W-1:0] fine_raw_reg;
  reg signed [WIDE_W-1:0] best_coarse_span_reg;
  reg signed [WIDE_W-1:0] best_span_reg;
  wire signed [WIDE_W-1:0] coarse_next = req_reg + COARSE_STEP;
  wire [2:0] fine_after = fine_index_reg + 3'd1;
  wire [2:0] fine_pick = (state_reg == SC_FINE_PREP) ? 3'd0 : fine_after;
  wire signed [WIDE_W-1:0] fine_offset = {{(WIDE_W - 7) {1'b0}}, fine_pick, 3'b000} - 32 +
      (fine_pick[2] ? 8 : 0);
  reg [TAKE_W-1:0] builds_reg;
  wire take = build_start && issue_valid_reg;
  wire trial_end = take && (builds_reg == BUILDS_LAST);

  // bank tags: the trial of the build in progress, of the build just
  // finished, and of the build in each bank
  reg pend_valid_reg;
  reg [TAG_W-1:0] pend_tag_reg;
  reg signed [WIDE_W-1:0] pend_span_reg;
  reg done_valid_reg;
  reg [TAG_W-1:0] done_tag_reg;
  reg signed [WIDE_W-1:0] done_span_reg;
  reg build_start_d_reg;
  reg [1:0] tag_valid_reg;
  reg [TAG_W-1:0] tag_reg[0:1];
  reg signed [WIDE_W-1:0] tag_span_reg[0:1];

  // sequence numbers of bins beats and readings
  reg [SEQ_W-1:0] bin_seq_reg;
  reg [SEQ_W-1:0] read_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_seq_reg  <= {SEQ_W{1'b0}};
      read_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (s_bin_valid) begin
        bin_seq_reg <= bin_seq_reg + 1'b1;
      end
      if (restart) begin
        read_seq_reg <= bin_seq_reg;
      end else if (s_tone_valid) begin
        read_seq_reg <= read_seq_reg + 1'b1;
      end
    end
  end

  // trial queue, head first
  reg [COUNT_W-1:0] queue_count_reg;
  reg [SEQ_W-1:0] queue_start_reg[0:DEPTH-1];
  reg queue_bank_reg[0:DEPTH-1];
  reg [TAG_W-1:0] queue_tag_reg[0:DEPTH-1];
  reg signed [WIDE_W-1:0] queue_span_reg[0:DEPTH-1];
  reg started_reg;
  reg [SEQ_W-1:0] beats_reg;
  reg [TAG_W-1:0] last_tag_reg;
  reg [TAG_W-1:0] expect_tag_reg;
  reg bad_reg;

  // first bins beat of a trial
  wire beat_tagged = s_bin_valid && tag_valid_reg[s_bin_bank];
  wire [TAG_W-1:0] beat_tag = tag_reg[s_bin_bank];
  wire push = running && beat_tagged && (!started_reg || (beat_tag != last_tag_reg));
  wire beat_other = running && started_reg && s_bin_valid && (!beat_tagged || (beat_tag != last_tag_reg));
  wire short_trial = beat_other && (beats_reg < READS_W);

  // reading registers and window test
  reg read_valid_reg;
  reg [DVK_TONE_W-1:0] read_metric_reg;
  reg read_bank_reg;
  reg [SEQ_W-1:0] read_number_reg;
  wire [SEQ_W-1:0] offset = read_number_reg - queue_start_reg[0];
  wire in_window = read_valid_reg && (queue_count_reg != {COUNT_W{1'b0}}) && (offset < READS_W);
  wire pop = in_window && (offset == READS_LAST);
  wire misnumbered = in_window && (offset == {SEQ_W{1'b0}}) && (read_bank_reg != queue_bank_reg[0]);
  wire [COUNT_W-1:0] write_index = queue_count_reg - {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_tone_valid;
    end
    read_metric_reg <= s_tone_metric;
    read_bank_reg   <= s_tone_bank;
    read_number_reg <= read_seq_reg;
  end

  // accumulate the window
  reg acc_valid_reg;
  reg acc_last_reg;
  reg [DVK_TONE_W-1:0] acc_metric_reg;
  reg [TAG_W-1:0] acc_tag_reg;
  reg signed [WIDE_W-1:0] acc_span_reg;
  reg [SCORE_W-1:0] acc_sum_reg;
  reg score_valid_reg;
  reg [SCORE_W-1:0] score_reg;
  reg [TAG_W-1:0] score_tag_reg;
  reg signed [WIDE_W-1:0] score_span_reg;
  wire [SCORE_W-1:0] acc_next = acc_sum_reg + {{(SCORE_W - DVK_TONE_W) {1'b0}}, acc_metric_reg};

  always @(posedge clk) begin
    if (!rst_n || restart || scan_entry) begin
      acc_valid_reg   <= 1'b0;
      acc_last_reg    <= 1'b0;
      acc_sum_reg     <= {SCORE_W{1'b0}};
      score_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg   <= in_window;
      acc_last_reg    <= pop;
      score_valid_reg <= acc_valid_reg && acc_last_reg;
      if (acc_valid_reg) begin
        acc_sum_reg <= acc_last_reg ? {SCORE_W{1'b0}} : acc_next;
      end
    end
    acc_metric_reg <= read_metric_reg;
    acc_tag_reg    <= queue_tag_reg[0];
    acc_span_reg   <= queue_span_reg[0];
    score_reg      <= acc_next;
    score_tag_reg  <= acc_tag_reg;
    score_span_reg <= acc_span_reg;
  end

  // scores
  reg [SCORE_W-1:0] best_coarse_reg;
  reg [SCORE_W-1:0] min_coarse_reg;
  reg [SCORE_W-1:0] best_reg;
  reg [SCORE_W-1:0] threshold_reg;
  wire score_first = score_tag_reg == {TAG_W{1'b0}};
  reg [TAG_W-1:0] scored_reg;
  wire coarse_scored = (state_reg == SC_WAIT_COARSE) && (scored_reg == coarse_count_reg);
  wire fine_scored = (state_reg == SC_WAIT_FINE) &&
      (scored_reg == coarse_count_reg + FINE[TAG_W-1:0]);

  // Trials are scored in order, so the count of scores tells when a grid is
  // complete. A trial can be scored before its last build has started.
  always @(posedge clk) begin
    if (!rst_n || restart || scan_entry) begin
      scored_reg <= {TAG_W{1'b0}};
    end else if (score_valid_reg) begin
      scored_reg <= scored_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (score_valid_reg && running) begin
      if (score_first || (coarse_phase && (score_reg > best_coarse_reg))) begin
        best_coarse_reg <= score_reg;
        best_coarse_span_reg <= score_span_reg;
      end
      if (score_first || (coarse_phase && (score_reg < min_coarse_reg))) begin
        min_coarse_reg <= score_reg;
      end
      if (score_first || (score_reg > best_reg)) begin
        best_reg <= score_reg;
        best_span_reg <= score_span_reg;
      end
    end
    threshold_reg <= min_coarse_reg + (min_coarse_reg >> 3);
  end

  // queue
  integer i1;
  always @(posedge clk) begin
    if (!rst_n || restart || scan_entry) begin
      queue_count_reg <= {COUNT_W{1'b0}};
      started_reg <= 1'b0;
      expect_tag_reg <= {TAG_W{1'b0}};
      bad_reg <= 1'b0;
    end else begin
      queue_count_reg <= queue_count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
          {{(COUNT_W - 1) {1'b0}}, pop};
      if (push) begin
        started_reg <= 1'b1;
        last_tag_reg <= beat_tag;
        expect_tag_reg <= beat_tag + 1'b1;
      end
      if (push) begin
        beats_reg <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      end else if (s_bin_valid && !beat_other && (beats_reg != READS_W)) begin
        beats_reg <= beats_reg + 1'b1;
      end
      if ((push && (beat_tag != expect_tag_reg)) || (push && (write_index == DEPTH[COUNT_W-1:0])) ||
          short_trial || misnumbered) begin
        bad_reg <= 1'b1;
      end
    end
    if (pop) begin
      for (i1 = 0; i1 < DEPTH - 1; i1 = i1 + 1) begin
        queue_start_reg[i1] <= queue_start_reg[i1+1];
        queue_bank_reg[i1]  <= queue_bank_reg[i1+1];
        queue_tag_reg[i1]   <= queue_tag_reg[i1+1];
        queue_span_reg[i1]  <= queue_span_reg[i1+1];
      end
    end
    if (push && (write_index < DEPTH[COUNT_W-1:0])) begin
      queue_start_reg[write_index[1:0]] <= bin_seq_reg;
      queue_bank_reg[write_index[1:0]]  <= s_bin_bank;
      queue_tag_reg[write_index[1:0]]   <= beat_tag;
      queue_span_reg[write_index[1:0]]  <= tag_span_reg[s_bin_bank];
    end
  end

  // tags
  always @(posedge clk) begin
    if (!rst_n || restart || scan_entry) begin
      pend_valid_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      tag_valid_reg  <= 2'b00;
    end else begin
      if (build_start) begin
        done_valid_reg <= pend_valid_reg;
        pend_valid_reg <= issue_valid_reg;
      end
      if (build_start_d_reg) begin
        tag_valid_reg[active_bank] <= done_valid_reg;
      end
    end
    build_start_d_reg <= build_start;
    if (build_start) begin
      done_tag_reg  <= pend_tag_reg;
      done_span_reg <= pend_span_reg;
      pend_tag_reg  <= issue_tag_reg;
      pend_span_reg <= req_reg;
    end
    if (build_start_d_reg) begin
      tag_reg[active_bank] <= done_tag_reg;
      tag_span_reg[active_bank] <= done_span_reg;
    end
  end

  // builds of the current trial
  always @(posedge clk) begin
    if (!rst_n || restart || scan_entry || !issue_valid_reg || trial_end) begin
      builds_reg <= {TAKE_W{1'b0}};
    end else if (take) begin
      builds_reg <= builds_reg + 1'b1;
    end
  end

  // Retry without a sweep. After a win the next scan loads the winner's
  // alias, one metric period away, if the sequencer reached EQ_CMA on the
  // winner and came back without getting past it, because the tone metric
  // cannot tell the two apart. Once the equalizer has converged on a span,
  // the next scan loads that span again, but a reloaded span is kept for a
  // further scan only if it reaches LOCKED, so that a span that keeps failing
  // later on is swept again.
  reg retry_armed_reg;
  reg retry_reuse_reg;
  reg retry_seen_reg;
  reg reused_reg;
  reg signed [WIDE_W-1:0] retry_span_reg;
  wire signed [WIDE_W-1:0] alias_low = best_span_reg - ALIAS;
  wire signed [WIDE_W-1:0] alias_high = best_span_reg + ALIAS;
  wire decide_win = (state_reg == SC_DECIDE) && !bad_reg && (best_coarse_reg > threshold_reg) &&
      (seq_state == DVK_ST_CD_SCAN);
  wire past_eq = (seq_state >= DVK_ST_FO_COARSE) && (seq_state <= DVK_ST_LOCKED);
  wire confirm = (state_reg == SC_DONE) && past_eq && (!reused_reg || (seq_state == DVK_ST_LOCKED));
  wire retry = scan_entry && retry_armed_reg && (retry_reuse_reg || retry_seen_reg);

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      reused_reg <= 1'b0;
    end else if (scan_entry) begin
      reused_reg <= retry && retry_reuse_reg;
    end
    if (!rst_n || restart || scan_entry) begin
      retry_armed_reg <= 1'b0;
      retry_reuse_reg <= 1'b0;
      retry_seen_reg  <= 1'b0;
    end else begin
      if (decide_win) begin
        retry_armed_reg <= (alias_low >= lo_reg) || (alias_high <= hi_reg);
        retry_reuse_reg <= 1'b0;
      end else if (confirm) begin
        retry_armed_reg <= 1'b1;
        retry_reuse_reg <= 1'b1;
      end
      if (retry_armed_reg && (seq_state == DVK_ST_EQ_CMA)) begin
        retry_seen_reg <= 1'b1;
      end
    end
    if (decide_win) begin
      retry_span_reg <= (alias_low >= lo_reg) ? alias_low : alias_high;
    end else if (confirm) begin
      retry_span_reg <= req_reg;
    end
  end

  // scan sequence
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      state_reg <= SC_IDLE;
      issue_valid_reg <= 1'b0;
    end else if (scan_entry) begin
      state_reg <= retry ? SC_DONE : SC_RANGE;
      issue_valid_reg <= 1'b0;
    end else begin
      case (state_reg)
        SC_RANGE: begin
          lo_reg <= centre - half;
          hi_reg <= centre + half;
          state_reg <= SC_CLAMP;
        end
        SC_CLAMP: begin
          lo_reg <= clamp(lo_reg, -LIMIT, LIMIT);
          hi_reg <= clamp(hi_reg, -LIMIT, LIMIT);
          req_reg <= clamp(lo_reg, -LIMIT, LIMIT);
          issue_valid_reg <= 1'b1;
          issue_tag_reg <= {TAG_W{1'b0}};
          state_reg <= SC_COARSE;
        end
        SC_COARSE: begin
          if (trial_end) begin
            issue_tag_reg <= issue_tag_reg + 1'b1;
            if (coarse_next > hi_reg) begin
              issue_valid_reg <= 1'b0;
              coarse_count_reg <= issue_tag_reg + 1'b1;
              state_reg <= SC_WAIT_COARSE;
            end else begin
              req_reg <= coarse_next;
            end
          end
        end
        SC_WAIT_COARSE: begin
          if (coarse_scored) begin
            fine_index_reg <= 3'd0;
            state_reg <= SC_FINE_PREP;
          end
        end
        SC_FINE_PREP: begin
          state_reg <= SC_FINE_LOAD;
        end
        SC_FINE_LOAD: begin
          req_reg <= clamp(fine_raw_reg, lo_reg, hi_reg);
          issue_valid_reg <= 1'b1;
          state_reg <= SC_FINE;
        end
        SC_FINE: begin
          if (trial_end) begin
            issue_tag_reg  <= issue_tag_reg + 1'b1;
            fine_index_reg <= fine_after;
            if (fine_index_reg == 3'd7) begin
              issue_valid_reg <= 1'b0;
              state_reg <= SC_WAIT_FINE;
            end else begin
              req_reg <= clamp(fine_raw_reg, lo_reg, hi_reg);
            end
          end
        end
        SC_WAIT_FINE: begin
          if (fine_scored) begin
            state_reg <= SC_DECIDE;
          end
        end
        SC_DECIDE: begin
          if (bad_reg || (best_coarse_reg <= threshold_reg)) begin
            state_reg <= SC_FAIL;
          end else begin
            req_reg   <= best_span_reg;
            state_reg <= SC_DONE;
          end
        end
        default: begin
        end
      endcase
      if (active && (seq_state != DVK_ST_CD_SCAN)) begin
        issue_valid_reg <= 1'b0;
        state_reg <= SC_STOP;
      end
    end
    fine_raw_reg <= best_coarse_span_reg + fine_offset;
    if (!rst_n) begin
      req_reg <= {WIDE_W{1'b0}};
    end else if (retry) begin
      req_reg <= retry_span_reg;
    end else if (scan_entry) begin
      req_reg <= {cfg_cd_span[DVK_CD_W-1], cfg_cd_span};
    end
  end

  assign scan_own  = (state_reg != SC_IDLE);
  assign scan_span = req_reg[DVK_CD_W-1:0];
  assign scan_done = (state_reg == SC_DONE);
  assign scan_fail = (state_reg == SC_FAIL);

endmodule
