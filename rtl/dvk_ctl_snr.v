// SNR of one polarization as Es/N0 in dB with 8 fractional bits. The corner
// power is the signal power less the noise variance, and the log2 values of
// corner power and noise come from a leading-one detect and a table. Their
// difference is scaled to dB, and the rounding add also applies the ratio of
// mean symbol power to corner power of the active modulation.
module dvk_ctl_snr #(
    parameter integer POW_W = 16,
    parameter integer SNR_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [      1:0] mod,
    input  wire [POW_W-1:0] sig_pow,
    input  wire [POW_W-1:0] noise_var,
    output wire [SNR_W-1:0] snr
);

  `include "dvk_defs.vh"

  localparam integer EXP_W = 4;
  localparam integer IDX_W = 6;
  localparam integer FRAC_W = 8;
  localparam [EXP_W-1:0] LEAD_TOP = {EXP_W{1'b1}};
  localparam integer LOG_W = EXP_W + FRAC_W;
  localparam integer DIFF_W = LOG_W + 1;
  localparam integer SCALE_W = 16;
  localparam integer PROD_W = DIFF_W + SCALE_W;
  localparam integer SCALE_SHIFT = 12;
  localparam integer OUT_W = PROD_W - SCALE_SHIFT;
  // 10*log10(2) * 2^12
  localparam signed [SCALE_W-1:0] DB_PER_OCTAVE = 16'sd12330;

  // Rounding half plus the power ratio in 1/256 dB, shifted to the product
  // scale: 0 for QPSK, 10*log10(5/9) for 16QAM, 10*log10(3/7) for 64QAM.
  localparam signed [PROD_W-1:0] HALF = 2048;
  localparam signed [PROD_W-1:0] BIAS_QPSK = HALF;
  localparam signed [PROD_W-1:0] BIAS_16QAM = HALF - 653 * 4096;
  localparam signed [PROD_W-1:0] BIAS_64QAM = HALF - 942 * 4096;
  localparam [SNR_W-1:0] SNR_FLOOR = {1'b1, {(SNR_W - 1) {1'b0}}};

  localparam integer CARRY = 5;

  // corner power
  wire [POW_W:0] excess = {1'b0, sig_pow} - {1'b0, noise_var};
  reg [POW_W-1:0] corner_reg;
  reg [POW_W-1:0] noise_reg;
  reg stage0_valid_reg;
  reg [CARRY-1:0] floor_pipe;
  reg [CARRY*2-1:0] mod_pipe;

  always @(posedge clk) begin
    corner_reg <= excess[POW_W-1:0];
    noise_reg  <= noise_var;
    floor_pipe <= {floor_pipe[CARRY-2:0], excess[POW_W] | ~|excess[POW_W-1:0]};
    mod_pipe   <= {mod_pipe[(CARRY-1)*2-1:0], mod};
  end

  // leading-one detect and normalize
  reg [EXP_W-1:0] corner_exp;
  reg [EXP_W-1:0] noise_exp;
  // Only the six bits after the leading one feed the table.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POW_W-1:0] corner_norm;
  reg [POW_W-1:0] noise_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  always @* begin
    corner_exp = {EXP_W{1'b0}};
    noise_exp  = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < POW_W; bit_index = bit_index + 1) begin
      if (corner_reg[bit_index]) begin
        corner_exp = bit_index[EXP_W-1:0];
      end
      if (noise_reg[bit_index]) begin
        noise_exp = bit_index[EXP_W-1:0];
      end
    end
    corner_norm = corner_reg << (LEAD_TOP - corner_exp);
    noise_norm  = noise_reg << (LEAD_TOP - noise_exp);
  end

  reg             stage1_valid_reg;
  reg [EXP_W-1:0] corner_exp_reg;
  reg [EXP_W-1:0] noise_exp_reg;
  reg [IDX_W-1:0] corner_idx_reg;
  reg [IDX_W-1:0] noise_idx_reg;
  reg             corner_zero_reg;
  reg             noise_zero_reg;

  always @(posedge clk) begin
    corner_exp_reg  <= corner_exp;
    noise_exp_reg   <= noise_exp;
    corner_idx_reg  <= corner_norm[POW_W-2-:IDX_W];
    noise_idx_reg   <= noise_norm[POW_W-2-:IDX_W];
    corner_zero_reg <= ~|corner_reg;
    noise_zero_reg  <= ~|noise_reg;
  end

  // table
  wire [FRAC_W-1:0] corner_frac;
  wire [FRAC_W-1:0] noise_frac;

  dvk_ctl_log2 u_corner_log2 (
      .index(corner_idx_reg),
      .frac (corner_frac)
  );

  dvk_ctl_log2 u_noise_log2 (
      .index(noise_idx_reg),
      .frac (noise_frac)
  );

  reg             stage2_valid_reg;
  reg [LOG_W-1:0] corner_log_reg;
  reg [LOG_W-1:0] noise_log_reg;

  always @(posedge clk) begin
    corner_log_reg <= corner_zero_reg ? {LOG_W{1'b0}} : {corner_exp_reg, corner_frac};
    noise_log_reg  <= noise_zero_reg ? {LOG_W{1'b0}} : {noise_exp_reg, noise_frac};
  end

  // difference
  reg                     stage3_valid_reg;
  reg signed [DIFF_W-1:0] diff_reg;

  always @(posedge clk) begin
    diff_reg <= $signed({1'b0, corner_log_reg}) - $signed({1'b0, noise_log_reg});
  end

  // scale to dB
  reg                     stage4_valid_reg;
  reg signed [PROD_W-1:0] prod_reg;

  always @(posedge clk) begin
    prod_reg <= diff_reg * DB_PER_OCTAVE;
  end

  // round with the modulation ratio, saturate
  reg signed [PROD_W-1:0] bias;

  always @* begin
    case (mod_pipe[(CARRY-1)*2+:2])
      DVK_MOD_16QAM: bias = BIAS_16QAM;
      DVK_MOD_64QAM: bias = BIAS_64QAM;
      default: bias = BIAS_QPSK;
    endcase
  end

  // the bits below the rounding point are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] biased = prod_reg + bias;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SNR_W-1:0] snr_sat;
  reg [SNR_W-1:0] snr_reg;

  dvk_sat #(
      .IN_W (OUT_W),
      .OUT_W(SNR_W)
  ) u_sat (
      .din (biased[PROD_W-1:SCALE_SHIFT]),
      .dout(snr_sat)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stage0_valid_reg <= 1'b0;
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      stage3_valid_reg <= 1'b0;
      stage4_valid_reg <= 1'b0;
      snr_reg <= {SNR_W{1'b0}};
    end else begin
      stage0_valid_reg <= in_valid;
      stage1_valid_reg <= stage0_valid_reg;
      stage2_valid_reg <= stage1_valid_reg;
      stage3_valid_reg <= stage2_valid_reg;
      stage4_valid_reg <= stage3_valid_reg;
      if (stage4_valid_reg) begin
        snr_reg <= floor_pipe[CARRY-1] ? SNR_FLOOR : snr_sat;
      end
    end
  end

  assign snr = snr_reg;

endmodule
