// Resampler testbench: replays the model's stimulus and compares every clock.
module tb_rsm;

  parameter integer SPC = 8;
  parameter integer MAX_CLK = 4000;

  localparam integer DATA_W = 2 * 2 * SPC * 20;
  localparam integer STIM_W = DATA_W + 36;
  localparam integer EXP_W = DATA_W + 3;
  localparam integer WATCHDOG = MAX_CLK + 200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg s_smp_valid = 1'b0;
  reg [DATA_W-1:0] s_smp_data = '0;
  reg s_smp_suspect = 1'b0;
  reg s_tim_valid = 1'b0;
  reg [15:0] s_tim_mu = '0;
  reg [15:0] s_tim_step = '0;
  wire m_pair_valid;
  wire [DATA_W-1:0] m_pair_data;
  wire m_pair_suspect;
  wire gb_overflow;

  reg [STIM_W-1:0] stim[MAX_CLK];
  reg [EXP_W-1:0] expect_mem[MAX_CLK];
  integer nclk = 0;
  string dir;

  dvk_rsm #(
      .SPC(SPC)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .acq_restart   (acq_restart),
      .s_smp_valid   (s_smp_valid),
      .s_smp_data    (s_smp_data),
      .s_smp_suspect (s_smp_suspect),
      .s_tim_valid   (s_tim_valid),
      .s_tim_mu      (s_tim_mu),
      .s_tim_step    (s_tim_step),
      .m_pair_valid  (m_pair_valid),
      .m_pair_data   (m_pair_data),
      .m_pair_suspect(m_pair_suspect),
      .gb_overflow   (gb_overflow)
  );

  always #1 clk = ~clk;

  integer errors = 0;
  integer beats = 0;
  integer drops = 0;
  integer cycle = 0;
  reg first_seen = 1'b0;
  reg first_suspect = 1'b0;
  reg first_checked = 1'b0;
  integer reset_errors = 0;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = "build/farrow";
    if (!$value$plusargs("nclk=%d", nclk)) nclk = 0;
    if (nclk <= 0 || nclk > MAX_CLK) begin
      $display("FAIL farrow: bad clock count %0d", nclk);
      $finish;
    end
    $readmemh({dir, "/stim.hex"}, stim);
    $readmemh({dir, "/exp.hex"}, expect_mem);
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    // the unit's own reset register needs one clock
    @(posedge clk);
    #0.5;
    for (int index = 0; index < nclk; index++) begin
      s_smp_data = stim[index][DATA_W-1:0];
      s_tim_mu = stim[index][DATA_W+:16];
      s_tim_step = stim[index][DATA_W+16+:16];
      acq_restart = stim[index][DATA_W+32];
      s_smp_valid = stim[index][DATA_W+33];
      s_smp_suspect = stim[index][DATA_W+34];
      s_tim_valid = stim[index][DATA_W+35];
      #0.1;
      if (m_pair_valid !== expect_mem[index][DATA_W] || gb_overflow !== expect_mem[index][DATA_W+2] ||
          (m_pair_valid && (m_pair_suspect !== expect_mem[index][DATA_W+1] ||
                            m_pair_data !== expect_mem[index][DATA_W-1:0]))) begin
        if (errors < 10) begin
          $display("ERROR clock %0d: valid %b suspect %b overflow %b, model %b %b %b%s", index,
                   m_pair_valid, m_pair_suspect, gb_overflow, expect_mem[index][DATA_W],
                   expect_mem[index][DATA_W+1], expect_mem[index][DATA_W+2],
                   (m_pair_data !== expect_mem[index][DATA_W-1:0]) ? ", data differs" : "");
        end
        if (errors == 0) $display("DUT %h\nEXP %h", m_pair_data, expect_mem[index][DATA_W-1:0]);
        errors++;
      end
      if (m_pair_valid) beats++;
      if (gb_overflow) drops++;
      @(posedge clk);
      #0.5;
    end
    $display("farrow SPC=%0d: %0d clocks, %0d output beats compared, %0d dropped pairs", SPC, nclk,
             beats, drops);
    if (!first_checked) $display("ERROR first beat after reset never reached stage 4");
    if (errors == 0 && reset_errors == 0 && first_checked && beats > 0)
      $display("PASS farrow SPC=%0d", SPC);
    else $display("FAIL farrow SPC=%0d: %0d errors", SPC, errors + reset_errors);
    $finish;
  end

  // first beat after reset, suspect from its own samples only
  // That beat only fills the history and never reaches the output, so we
  // check the flag it carries at stage 4.
  always @(posedge clk) begin
    if (rst_n && s_smp_valid && !first_seen) begin
      first_seen <= 1'b1;
      first_suspect <= s_smp_suspect;
    end
    if (first_seen && u_dut.r4_valid_reg && !first_checked) begin
      first_checked <= 1'b1;
      if (u_dut.r4_suspect_reg !== first_suspect) begin
        reset_errors <= reset_errors + 1;
        $display("ERROR first beat after reset: suspect %b, its samples %b", u_dut.r4_suspect_reg,
                 first_suspect);
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL farrow: watchdog");
      $finish;
    end
  end

endmodule
