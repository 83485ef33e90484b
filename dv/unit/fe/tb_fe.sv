// FE testbench: replays the model's ADC beats and compares every output every clock.
module tb_fe;

  parameter integer SPC = 8;
  parameter integer MAX_CLK = 2000;

  localparam integer LANES = 2 * SPC;
  localparam integer ADC_W = 4 * LANES * 8;
  localparam integer DATA_W = 2 * LANES * 20;
  localparam integer STIM_W = ADC_W + 42;
  localparam integer EXP_W = DATA_W + 4 + 128;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg s_adc_valid = 1'b0;
  reg [ADC_W-1:0] codes = '0;
  reg [19:0] cfg_skew = '0;
  reg [15:0] cfg_los_level = '0;
  reg [3:0] clip_clear = '0;
  wire m_smp_valid;
  wire [DATA_W-1:0] m_smp_data;
  wire m_smp_suspect;
  wire los;
  wire fe_settled;
  wire [127:0] clip_cnt;

  reg [STIM_W-1:0] stim[MAX_CLK];
  reg [EXP_W-1:0] expect_mem[MAX_CLK];

  dvk_fe #(
      .SPC(SPC)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .s_adc_valid  (s_adc_valid),
      .s_adc_xi     (codes[0*LANES*8+:LANES*8]),
      .s_adc_xq     (codes[1*LANES*8+:LANES*8]),
      .s_adc_yi     (codes[2*LANES*8+:LANES*8]),
      .s_adc_yq     (codes[3*LANES*8+:LANES*8]),
      .cfg_skew     (cfg_skew),
      .cfg_los_level(cfg_los_level),
      .clip_clear   (clip_clear),
      .m_smp_valid  (m_smp_valid),
      .m_smp_data   (m_smp_data),
      .m_smp_suspect(m_smp_suspect),
      .los          (los),
      .fe_settled   (fe_settled),
      .clip_cnt     (clip_cnt)
  );

  always #1 clk = ~clk;

  integer errors = 0;
  integer beats = 0;
  integer suspects = 0;
  integer nclk = 0;
  integer steady = -1;
  integer late = 0;
  integer cycle = 0;
  string dir;
  reg [EXP_W-1:0] expected;
  reg [EXP_W-1:0] actual;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = "build/fe";
    if (!$value$plusargs("nclk=%d", nclk)) nclk = 0;
    // a steady signal: no suspect output beat from this output beat on
    if (!$value$plusargs("steady=%d", steady)) steady = -1;
    if (nclk <= 0 || nclk > MAX_CLK) begin
      $display("FAIL fe: bad clock count %0d", nclk);
      $finish;
    end
    $readmemh({dir, "/stim.hex"}, stim);
    $readmemh({dir, "/exp.hex"}, expect_mem);
    // ADC beats during reset are ignored
    s_adc_valid = 1'b1;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    s_adc_valid = 1'b0;
    @(posedge clk);
    #0.5;
    for (int index = 0; index < nclk; index++) begin
      codes = stim[index][ADC_W-1:0];
      cfg_skew = stim[index][ADC_W+:20];
      cfg_los_level = stim[index][ADC_W+20+:16];
      clip_clear = stim[index][ADC_W+36+:4];
      s_adc_valid = stim[index][ADC_W+40];
      acq_restart = stim[index][ADC_W+41];
      #0.1;
      expected = expect_mem[index];
      actual   = {clip_cnt, fe_settled, los, m_smp_suspect, m_smp_valid, m_smp_data};
      if (!m_smp_valid) actual[DATA_W+1:0] = {{(DATA_W + 1) {1'b0}}, m_smp_valid};
      if (!expected[DATA_W]) expected[DATA_W+1] = 1'b0;
      if (actual !== expected) begin
        if (errors < 10) begin
          $display(
              "ERROR clock %0d: valid %b/%b suspect %b/%b los %b/%b settled %b/%b clips %0s data %0s",
              index, actual[DATA_W], expected[DATA_W], actual[DATA_W+1], expected[DATA_W+1],
              actual[DATA_W+2], expected[DATA_W+2], actual[DATA_W+3], expected[DATA_W+3],
              (actual[EXP_W-1:DATA_W+4] === expected[EXP_W-1:DATA_W+4]) ? "same" : "DIFFER",
              (actual[DATA_W-1:0] === expected[DATA_W-1:0]) ? "same" : "DIFFER");
        end
        if (errors == 0) $display("DUT %h\nEXP %h", actual[DATA_W-1:0], expected[DATA_W-1:0]);
        errors++;
      end
      if (m_smp_valid && m_smp_suspect) begin
        suspects++;
        if (steady >= 0 && beats >= steady) begin
          if (late < 10)
            $display("ERROR clock %0d: output beat %0d suspect on a steady signal", index, beats);
          late++;
        end
      end
      if (m_smp_valid) beats++;
      @(posedge clk);
      #0.5;
    end
    $display("fe %s: %0d clocks, %0d output beats compared, %0d suspect", dir, nclk, beats,
             suspects);
    if (steady >= 0)
      $display("fe %s: %0d suspect output beats from beat %0d on", dir, late, steady);
    if (errors == 0 && late == 0 && beats > 0) $display("PASS fe %s", dir);
    else $display("FAIL fe %s: %0d errors, %0d late suspect beats", dir, errors, late);
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLK + 100) begin
      $display("FAIL fe: watchdog");
      $finish;
    end
  end

endmodule
