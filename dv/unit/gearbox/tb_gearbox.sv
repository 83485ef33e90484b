// Gearbox testbench: replays the model's stimulus and checks every clock.
module tb_gearbox;

  parameter integer SPC = 8;
  parameter integer NCLK = 100;
  parameter string DIR = "build/gearbox";

  localparam integer OUT_N = 2 * SPC;
  localparam integer IN_N = 2 * SPC + 1;
  localparam integer ITEM_W = 41;
  localparam integer CNT_W = $clog2(IN_N + 1);
  localparam integer STIM_W = IN_N * ITEM_W + 9;
  localparam integer EXP_W = OUT_N * ITEM_W + 2;
  localparam integer WATCHDOG = NCLK + 100;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg flush = 1'b0;
  reg s_valid = 1'b0;
  reg [CNT_W-1:0] s_count = '0;
  reg [IN_N*ITEM_W-1:0] s_data = '0;
  reg s_parity = 1'b0;
  wire m_valid;
  wire [OUT_N*ITEM_W-1:0] m_data;
  wire overflow;

  reg [STIM_W-1:0] stim[NCLK];
  reg [EXP_W-1:0] expect_mem[NCLK];

  dvk_rsm_gearbox #(
      .SPC   (SPC),
      .ITEM_W(ITEM_W),
      .CNT_W (CNT_W)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .s_valid (s_valid),
      .s_count (s_count),
      .s_data  (s_data),
      .s_parity(s_parity),
      .m_valid (m_valid),
      .m_data  (m_data),
      .overflow(overflow)
  );

  always #1 clk = ~clk;

  integer errors = 0;
  integer cycle = 0;
  integer out_beats = 0;
  integer drops = 0;
  integer idle_clocks = 0;
  longint last_seq = -1;
  longint gap_total = 0;

  task automatic check_beat(input integer index);
    reg [EXP_W-1:0] expected;
    longint seq;
    expected = expect_mem[index];
    if (m_valid !== expected[OUT_N*ITEM_W] || overflow !== expected[OUT_N*ITEM_W+1]) begin
      if (errors < 10) begin
        $display("ERROR clock %0d: valid %b overflow %b, model %b %b", index, m_valid, overflow,
                 expected[OUT_N*ITEM_W], expected[OUT_N*ITEM_W+1]);
      end
      errors++;
    end
    if (m_valid) begin
      out_beats++;
      if (m_data !== expected[OUT_N*ITEM_W-1:0]) begin
        if (errors < 10) $display("ERROR clock %0d: output data differs from the model", index);
        errors++;
      end
      // sequence numbers rise, gaps are whole pairs
      for (int lane = 0; lane < OUT_N; lane++) begin
        seq = longint'(m_data[lane*ITEM_W+:40]);
        if (last_seq >= 0) begin
          if (seq <= last_seq || ((seq - last_seq - 1) % 2) != 0) begin
            if (errors < 10)
              $display("ERROR clock %0d lane %0d: seq %0d after %0d", index, lane, seq, last_seq);
            errors++;
          end
          gap_total += seq - last_seq - 1;
        end
        last_seq = seq;
      end
    end else begin
      idle_clocks++;
    end
    if (overflow) drops++;
  endtask

  initial begin
    $readmemh({DIR, "/stim.hex"}, stim);
    $readmemh({DIR, "/exp.hex"}, expect_mem);
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int index = 0; index < NCLK; index++) begin
      s_data = stim[index][IN_N*ITEM_W-1:0];
      s_parity = stim[index][IN_N*ITEM_W];
      s_count = stim[index][IN_N*ITEM_W+1+:CNT_W];
      s_valid = stim[index][IN_N*ITEM_W+6];
      flush = stim[index][IN_N*ITEM_W+7];
      rst_n = !stim[index][IN_N*ITEM_W+8];
      @(posedge clk);
      #0.5;
      check_beat(index);
      // a restart or a reset starts a new sequence
      if (stim[index][IN_N*ITEM_W+7] || stim[index][IN_N*ITEM_W+8]) last_seq = -1;
    end
    $display(
        "gearbox SPC=%0d: %0d clocks, %0d output beats, %0d idle clocks, %0d dropped pairs, %0d samples skipped at gaps",
        SPC, NCLK, out_beats, idle_clocks, drops, gap_total);
    if (gap_total > 2 * drops) begin
      $display("ERROR: %0d samples missing but only %0d pairs reported dropped", gap_total, drops);
      errors++;
    end
    if (errors == 0 && out_beats > 0) $display("PASS gearbox SPC=%0d", SPC);
    else $display("FAIL gearbox SPC=%0d: %0d errors", SPC, errors);
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL gearbox: watchdog");
      $finish;
    end
  end

endmodule
