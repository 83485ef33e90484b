// CDC and TED wired as in the top, driven from a stimulus file, every clock logged
module tb_cdc_scan;

  parameter integer SPC = 8;
  parameter integer NFFT = 32;
  parameter integer MAX_CLK = 20000;

  `include "dvk_defs.vh"

  localparam integer SMP_BUS_W = 2 * 2 * SPC * 2 * DVK_SMP_W;
  localparam integer BIN_BUS_W = 2 * NFFT * 2 * DVK_BIN_W;
  localparam integer STIM_W = SMP_BUS_W + 2 + DVK_TONE_W + DVK_CD_RANGE_W + DVK_CD_W + 2 + DVK_ST_W + 1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [DVK_ST_W-1:0] seq_state = DVK_ST_IDLE;
  reg [1:0] cfg_cd_mode = DVK_CD_MANUAL;
  reg [DVK_CD_W-1:0] cfg_cd_span = {DVK_CD_W{1'b0}};
  reg [DVK_CD_RANGE_W-1:0] cfg_cd_range = {DVK_CD_RANGE_W{1'b0}};
  reg [DVK_TONE_W-1:0] cfg_tone_thr = {DVK_TONE_W{1'b0}};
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
  wire tone_valid;
  wire [DVK_TONE_W-1:0] tone_metric;
  wire tone_bank;
  wire tim_valid;
  wire [DVK_MU_W-1:0] tim_mu;
  wire [DVK_STEP_W-1:0] tim_step;
  wire tim_lock;
  wire tim_loss;

  dvk_cdc #(
      .SPC   (SPC),
      .NFFT  (NFFT),
      .CDC_EN(1)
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
      .s_tone_valid (tone_valid),
      .s_tone_metric(tone_metric),
      .s_tone_bank  (tone_bank),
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

  dvk_ted #(
      .SPC (SPC),
      .NFFT(NFFT)
  ) u_ted (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_tone_thr (cfg_tone_thr),
      .gb_overflow  (1'b0),
      .s_bin_valid  (m_bin_valid),
      .s_bin_data   (m_bin_data),
      .s_bin_bank   (m_bin_bank),
      .s_bin_offset (m_bin_offset),
      .m_tim_valid  (tim_valid),
      .m_tim_mu     (tim_mu),
      .m_tim_step   (tim_step),
      .m_tone_valid (tone_valid),
      .m_tone_metric(tone_metric),
      .m_tone_bank  (tone_bank),
      .tim_lock     (tim_lock),
      .tim_loss     (tim_loss)
  );

  always #1 clk = ~clk;

  reg [STIM_W-1:0] stim[MAX_CLK];
  integer nclk = 0;
  integer out_file;
  string dir;

  // The clock in which rst_n rises, still in reset for the units, is the models' first step.
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_cdc_scan: +dir missing");
    if (!$value$plusargs("nclk=%d", nclk) || nclk <= 0 || nclk > MAX_CLK)
      $fatal(1, "tb_cdc_scan: bad +nclk");
    $readmemh({dir, "/stim.hex"}, stim);
    out_file = $fopen({dir, "/rtl.txt"}, "w");
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int index = 0; index < nclk; index++) begin
      {acq_restart, seq_state, cfg_cd_mode, cfg_cd_span, cfg_cd_range, cfg_tone_thr, s_smp_suspect,
       s_smp_valid, s_smp_data} = stim[index];
      #0.1;
      $fwrite(out_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", index,
              m_bin_valid, m_bin_valid ? m_bin_bank : 1'b0, m_bin_offset, tone_valid,
              tone_valid ? tone_metric : 16'd0, tone_valid ? tone_bank : 1'b0, cd_est, cd_done,
              cd_fail, tim_lock, u_cdc.g_comp.u_scan.scan_own, u_cdc.g_comp.u_scan.scan_span,
              u_cdc.g_comp.u_scan.state_reg, m_smp_valid);
      @(posedge clk);
      #0.5;
    end
    $fclose(out_file);
    $finish;
  end

endmodule
