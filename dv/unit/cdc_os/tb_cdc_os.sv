// Whole CDC driven from a vector file, every clock logged for the checker
module tb_cdc_os;

  parameter integer SPC = 8;
  parameter integer NFFT = 128;
  parameter integer CLOCKS = 3200;

  `include "dvk_defs.vh"

  localparam integer SMP_BUS_W = 2 * 2 * SPC * 2 * DVK_SMP_W;
  localparam integer BIN_BUS_W = 2 * NFFT * 2 * DVK_BIN_W;
  localparam integer WATCHDOG = CLOCKS + 200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [SMP_BUS_W+1:0] in_mem[0:CLOCKS-1];
  reg s_smp_valid = 1'b0;
  reg s_smp_suspect = 1'b0;
  reg [SMP_BUS_W-1:0] s_smp_data = {SMP_BUS_W{1'b0}};
  reg [DVK_CD_W-1:0] cfg_cd_span = {DVK_CD_W{1'b0}};
  wire m_smp_valid;
  wire [SMP_BUS_W-1:0] m_smp_data;
  wire m_smp_suspect;
  wire m_bin_valid;
  wire [BIN_BUS_W-1:0] m_bin_data;
  wire m_bin_bank;
  wire [DVK_OFS_W-1:0] m_bin_offset;
  wire [DVK_CD_W-1:0] cd_est;
  wire cd_done;
  wire cd_fail;
  integer cycle = 0;
  integer span;
  integer out_file;
  reg [1023:0] in_name;
  reg [1023:0] out_name;

  dvk_cdc #(
      .SPC   (SPC),
      .NFFT  (NFFT),
      .CDC_EN(1)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (1'b0),
      .seq_state    (DVK_ST_SIGNAL),
      .s_smp_valid  (s_smp_valid),
      .s_smp_data   (s_smp_data),
      .s_smp_suspect(s_smp_suspect),
      .cfg_cd_mode  (DVK_CD_MANUAL),
      .cfg_cd_span  (cfg_cd_span),
      .s_tone_valid (1'b0),
      .s_tone_metric({DVK_TONE_W{1'b0}}),
      .s_tone_bank  (1'b0),
      .m_smp_valid  (m_smp_valid),
      .m_smp_data   (m_smp_data),
      .m_smp_suspect(m_smp_suspect),
      .m_bin_valid  (m_bin_valid),
      .m_bin_data   (m_bin_data),
      .m_bin_bank   (m_bin_bank),
      .m_bin_offset (m_bin_offset),
      .cd_est       (cd_est),
      .cd_done      (cd_done),
      .cd_fail      (cd_fail)
  );

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_cdc_os: +in missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_cdc_os: +out missing");
    if (!$value$plusargs("span=%d", span)) $fatal(1, "tb_cdc_os: +span missing");
    cfg_cd_span = span[DVK_CD_W-1:0];
    $readmemh(in_name, in_mem);
    out_file = $fopen(out_name, "w");
  end

  always #1 clk = ~clk;

  // clock c presents in_mem[c]; reset is held for the first four clocks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= (cycle >= 3);
    {s_smp_suspect, s_smp_valid, s_smp_data} <= in_mem[cycle];
    $fwrite(out_file, "%0d %b %b %h %b %b %h %h %b %b %h\n", cycle, m_smp_valid, m_smp_suspect,
            m_smp_data, m_bin_valid, m_bin_bank, m_bin_offset, cd_est, cd_done, cd_fail,
            m_bin_data);
    if (cycle == CLOCKS - 1) begin
      $fclose(out_file);
      $finish;
    end
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_cdc_os: watchdog");
    end
  end

endmodule
