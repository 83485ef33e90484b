// SNR of one polarization in dB with 8 fractional bits, from the difference
// of the log2 values of signal power and noise variance. Each log2 value is
// the leading-one position plus a table entry for the next six bits, and the
// difference is scaled by 10*log10(2) in a five-stage pipeline.
module dvk_ctl_snr #(
    parameter integer POW_W = 16,
    parameter integer SNR_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [POW_W-1:0] sig_pow,
    input  wire [POW_W-1:0] noise_var,
    output wire [SNR_W-1:0] snr
);

  localparam integer EXP_W = 4;
  localparam integer IDX_W = 6;
  localparam integer FRAC_W = 8;
  localparam [EXP_W-1:0] LEAD_TOP = {EXP_W{1'b1}};
  localparam integer LOG_W = EXP_W + FRAC_W;
  localparam integer DIFF_W = LOG_W + 1;
  localparam integer SCALE_W = 16;
  localparam integer PROD_W = DIFF_W + SCALE_W;
  localparam integer SCALE_SHIFT = 12;
  // 10*log10(2) * 2^12
  localparam signed [SCALE_W-1:0] DB_PER_OCTAVE = 16'sd12330;

  // leading-one detect and normalize
  reg [EXP_W-1:0] sig_exp;
  reg [EXP_W-1:0] noise_exp;
  // Only the six bits after the leading one feed the table.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POW_W-1:0] sig_norm;
  reg [POW_W-1:0] noise_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  always @* begin
    sig_exp   = {EXP_W{1'b0}};
    noise_exp = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < POW_W; bit_index = bit_index + 1) begin
      if (sig_pow[bit_index]) begin
        sig_exp = bit_index[EXP_W-1:0];
      end
      if (noise_var[bit_index]) begin
        noise_exp = bit_index[EXP_W-1:0];
      end
    end
    sig_norm   = sig_pow << (LEAD_TOP - sig_exp);
    noise_norm = noise_var << (LEAD_TOP - noise_exp);
  end

  reg             stage1_valid_reg;
  reg [EXP_W-1:0] sig_exp_reg;
  reg [EXP_W-1:0] noise_exp_reg;
  reg [IDX_W-1:0] sig_idx_reg;
  reg [IDX_W-1:0] noise_idx_reg;
  reg             sig_zero_reg;
  reg             noise_zero_reg;

  always @(posedge clk) begin
    sig_exp_reg <= sig_exp;
    noise_exp_reg <= noise_exp;
    sig_idx_reg <= sig_norm[POW_W-2-:IDX_W];
    noise_idx_reg <= noise_norm[POW_W-2-:IDX_W];
    sig_zero_reg <= ~|sig_pow;
    noise_zero_reg <= ~|noise_var;
  end

  // table
  wire [FRAC_W-1:0] sig_frac;
  wire [FRAC_W-1:0] noise_frac;

  dvk_ctl_log2 u_sig_log2 (
      .index(sig_idx_reg),
      .frac (sig_frac)
  );

  dvk_ctl_log2 u_noise_log2 (
      .index(noise_idx_reg),
      .frac (noise_frac)
  );

  reg             stage2_valid_reg;
  reg [LOG_W-1:0] sig_log_reg;
  reg [LOG_W-1:0] noise_log_reg;

  always @(posedge clk) begin
    sig_log_reg   <= sig_zero_reg ? {LOG_W{1'b0}} : {sig_exp_reg, sig_frac};
    noise_log_reg <= noise_zero_reg ? {LOG_W{1'b0}} : {noise_exp_reg, noise_frac};
  end

  // difference
  reg                     stage3_valid_reg;
  reg signed [DIFF_W-1:0] diff_reg;

  always @(posedge clk) begin
    diff_reg <= $signed({1'b0, sig_log_reg}) - $signed({1'b0, noise_log_reg});
  end

  // scale to dB
  reg                     stage4_valid_reg;
  reg signed [PROD_W-1:0] prod_reg;

  always @(posedge clk) begin
    prod_reg <= diff_reg * DB_PER_OCTAVE;
  end

  // round and saturate
  wire [SNR_W-1:0] snr_round;
  reg  [SNR_W-1:0] snr_reg;

  dvk_rnd_sat #(
      .IN_W (PROD_W),
      .SHIFT(SCALE_SHIFT),
      .OUT_W(SNR_W)
  ) u_round (
      .din (prod_reg),
      .dout(snr_round)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      stage3_valid_reg <= 1'b0;
      stage4_valid_reg <= 1'b0;
      snr_reg <= {SNR_W{1'b0}};
    end else begin
      stage1_valid_reg <= in_valid;
      stage2_valid_reg <= stage1_valid_reg;
      stage3_valid_reg <= stage2_valid_reg;
      stage4_valid_reg <= stage3_valid_reg;
      if (stage4_valid_reg) begin
        snr_reg <= snr_round;
      end
    end
  end

  assign snr = snr_reg;

endmodule
