// Random builds, aborts and resets into the bank pair. Every coefficient of a
// build carries the build's tag, so a mixed bank shows as unequal words.
module tb_cdc_bank;

  parameter integer NFFT = 16;
  parameter integer SEED = 1;
  parameter integer CLOCKS = 20000;

  localparam integer LANES = 4;
  localparam integer COEF_W = 32;
  localparam integer SPAN_W = 12;
  localparam integer GROUPS = NFFT / LANES;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg wr_valid = 1'b0;
  reg wr_first = 1'b0;
  reg [LANES*COEF_W-1:0] wr_data = {LANES * COEF_W{1'b0}};
  reg [SPAN_W-1:0] wr_span = {SPAN_W{1'b0}};
  wire [NFFT*COEF_W-1:0] m_coef;
  wire m_bank;
  wire bank_valid;
  wire [SPAN_W-1:0] active_span;

  dvk_cdc_bank #(
      .NFFT  (NFFT),
      .LANES (LANES),
      .COEF_W(COEF_W),
      .SPAN_W(SPAN_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_valid),
      .wr_first   (wr_first),
      .wr_data    (wr_data),
      .wr_span    (wr_span),
      .m_coef     (m_coef),
      .m_bank     (m_bank),
      .bank_valid (bank_valid),
      .active_span(active_span)
  );

  always #1 clk = ~clk;

  integer cycle = 0;
  integer seed_state;
  integer group = 0;
  integer tag = 0;
  integer done_tag = -1;
  integer shown_tag = -1;
  integer model_valid = 0;
  integer shown_valid = 0;
  integer checked = 0;
  integer swaps = 0;
  integer errors = 0;
  integer k;
  integer roll;
  reg [COEF_W-1:0] word0;

  initial begin
    seed_state = SEED;
    roll = $urandom(seed_state);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // compare what the design shows in the clock ending now
    if (rst_n && shown_valid != 0) begin
      word0 = m_coef[COEF_W-1:0];
      for (k = 1; k < NFFT; k = k + 1) begin
        if (m_coef[k*COEF_W+:COEF_W] != word0) begin
          errors = errors + 1;
          $display("tb_cdc_bank: clock %0d word %0d mixes builds", cycle, k);
        end
      end
      if (word0 != shown_tag || !bank_valid || active_span != done_tag[SPAN_W-1:0]) begin
        errors = errors + 1;
        $display("tb_cdc_bank: clock %0d shows %0d span %0d valid %0d, expected build %0d", cycle,
                 word0, active_span, bank_valid, shown_tag);
      end
      checked = checked + 1;
    end
    // the active bank's span leads its registered copy by one clock
    shown_tag   = done_tag;
    shown_valid = model_valid;

    // the write taken at this edge
    if (rst_n && wr_valid) begin
      if (wr_first) begin
        group = 0;
      end
      group = group + 1;
      if (group == GROUPS) begin
        done_tag = tag;
        model_valid = 1;
        swaps = swaps + 1;
        group = 0;
      end
    end

    // stimulus for the next clock: resets, aborted builds and gaps
    roll = $urandom % 1000;
    if (cycle < 3 || (roll < 2 && cycle > 50)) begin
      rst_n <= 1'b0;
      wr_valid <= 1'b0;
      group = 0;
      model_valid = 0;
      shown_valid = 0;
    end else begin
      rst_n <= 1'b1;
      if (roll < 12) begin
        group = 0;
      end
      wr_valid <= ($urandom % 4) != 0;
      if (group == 0) begin
        tag = tag + 1;
      end
      wr_first <= (group == 0);
      wr_data  <= {LANES{tag[COEF_W-1:0]}};
      wr_span  <= tag[SPAN_W-1:0];
    end

    if (cycle > CLOCKS + 10) begin
      $fatal(1, "tb_cdc_bank: watchdog");
    end
    if (cycle == CLOCKS) begin
      if (errors == 0 && checked > CLOCKS / 4 && swaps > 100) begin
        $display("PASS cdc_bank N=%0d: %0d clocks checked, %0d swaps", NFFT, checked, swaps);
      end else begin
        $display("FAIL cdc_bank N=%0d: %0d errors, %0d clocks checked, %0d swaps", NFFT, errors,
                 checked, swaps);
      end
      $finish;
    end
  end

endmodule
