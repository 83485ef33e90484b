// CDC built without the compensator, driven from a stimulus file, every clock logged
module tb_cdc_bypass;

  parameter integer SPC = 8;
  parameter integer NFFT = 32;
  parameter integer MAX_CLK = 8000;

  `include "dvk_defs.vh"

  localparam integer SMP_BUS_W = 2 * 2 * SPC * 2 * DVK_SMP_W;
  localparam integer BIN_BUS_W = 2 * NFFT * 2 * DVK_BIN_W;
  localparam integer STIM_W = SMP_BUS_W + 2 + DVK_CD_RANGE_W + DVK_CD_W + 2 + DVK_ST_W + 1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [DVK_ST_W-1:0] seq_state = DVK_ST_IDLE;
  reg [1:0] cfg_cd_mode = DVK_CD_MANUAL;
  reg [DVK_CD_W-1:0] cfg_cd_span = {DVK_CD_W{1'b0}};
  reg [DVK_CD_RANGE_W-1:0] cfg_cd_range = {DVK_CD_RANGE_W{1'b0}};
  reg s_smp_valid = 1'b0;
  reg s_smp_suspect = 1'b0;
  reg [SMP_BUS_W-1:0] s_smp_data = {SMP_BUS_W{1'b0}};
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

  dvk_cdc #(
      .SPC   (SPC),
      .NFFT  (NFFT),
      .CDC_EN(0)
  ) u_cdc (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .s_smp_valid  (s_smp_valid),
      .s_smp_data   (s_smp_data),
      .s_smp_suspect(s_smp_suspect),
      .cfg_cd_mode  (cfg_cd_mode),
      .cfg_cd_span  (cfg_cd_span),
      .cfg_cd_range (cfg_cd_range),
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

  always #1 clk = ~clk;

  reg [STIM_W-1:0] stim[MAX_CLK];
  integer nclk = 0;
  integer out_file;
  string dir;

  // The clock in which rst_n rises, still in reset for the unit, is the model's first step.
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_cdc_bypass: +dir missing");
    if (!$value$plusargs("nclk=%d", nclk) || nclk <= 0 || nclk > MAX_CLK)
      $fatal(1, "tb_cdc_bypass: bad +nclk");
    $readmemh({dir, "/stim.hex"}, stim);
    out_file = $fopen({dir, "/rtl.txt"}, "w");
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int index = 0; index < nclk; index++) begin
      {acq_restart, seq_state, cfg_cd_mode, cfg_cd_span, cfg_cd_range, s_smp_suspect, s_smp_valid, s_smp_data} =
          stim[index];
      #0.1;
      $fwrite(out_file, "%0d %0d %0d ", index, m_smp_valid, m_smp_valid && m_smp_suspect);
      if (m_smp_valid) $fwrite(out_file, "%h ", m_smp_data);
      else $fwrite(out_file, "- ");
      $fwrite(out_file, "%0d %0d ", m_bin_valid, m_bin_valid && m_bin_bank);
      if (m_bin_valid) $fwrite(out_file, "%h ", m_bin_data);
      else $fwrite(out_file, "- ");
      $fwrite(out_file, "%0d %0d %0d %0d\n", m_bin_offset, cd_est, cd_done, cd_fail);
      @(posedge clk);
      #0.5;
    end
    $fclose(out_file);
    $finish;
  end

endmodule
