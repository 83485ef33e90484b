// SNR of one polarization as Es/N0 in dB with 8 fractional bits. The symbols
// may sit at a scaled grid, so the amplitude is fitted from the two monitor
// words: T = sig - noise + A^2 is twice the scaled corner power, the signal is
// T^2 / 4A^2 and the noise is sig less the signal. The log2 values of T^2 and
// 4A^2 sig - T^2 come from a leading-one detect and a table, and their
// difference is scaled to dB with the ratio of mean symbol power to corner
// power of the active modulation added in the rounding.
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

  localparam integer FIT_W = POW_W + 1;
  localparam integer WIDE_W = 2 * FIT_W;
  localparam integer CORNER_W = FIT_W + 2;
  localparam integer EXP_W = 6;
  localparam integer IDX_W = 6;
  localparam integer FRAC_W = 8;
  localparam integer LOG_W = EXP_W + FRAC_W;
  localparam integer DIFF_W = LOG_W + 1;
  localparam integer SCALE_W = 16;
  localparam integer PROD_W = DIFF_W + SCALE_W;
  localparam integer SCALE_SHIFT = 12;
  localparam integer OUT_W = PROD_W - SCALE_SHIFT;
  // 10*log10(2) * 2^12
  localparam signed [SCALE_W-1:0] DB_PER_OCTAVE = 16'sd12330;

  // corner power A^2 per dimension and four times it
  localparam integer CORNER_QPSK_INT = DVK_CORNER_QPSK * DVK_CORNER_QPSK;
  localparam integer CORNER_16QAM_INT = DVK_CORNER_16QAM * DVK_CORNER_16QAM;
  localparam integer CORNER_64QAM_INT = DVK_CORNER_64QAM * DVK_CORNER_64QAM;
  localparam [FIT_W-1:0] CORNER_QPSK = CORNER_QPSK_INT[FIT_W-1:0];
  localparam [FIT_W-1:0] CORNER_16QAM = CORNER_16QAM_INT[FIT_W-1:0];
  localparam [FIT_W-1:0] CORNER_64QAM = CORNER_64QAM_INT[FIT_W-1:0];

  // Rounding half plus the power ratio in 1/256 dB, shifted to the product
  // scale: 0 for QPSK, 10*log10(5/9) for 16QAM, 10*log10(3/7) for 64QAM.
  localparam signed [PROD_W-1:0] HALF = 2048;
  localparam signed [PROD_W-1:0] BIAS_QPSK = HALF;
  localparam signed [PROD_W-1:0] BIAS_16QAM = HALF - 653 * 4096;
  localparam signed [PROD_W-1:0] BIAS_64QAM = HALF - 942 * 4096;
  localparam [SNR_W-1:0] SNR_FLOOR = {1'b1, {(SNR_W - 1) {1'b0}}};

  localparam integer CARRY = 7;

  // fitted corner power
  reg [FIT_W-1:0] corner;

  always @* begin
    case (mod)
      DVK_MOD_16QAM: corner = CORNER_16QAM;
      DVK_MOD_64QAM: corner = CORNER_64QAM;
      default: corner = CORNER_QPSK;
    endcase
  end

  wire [POW_W:0] excess = {1'b0, sig_pow} - {1'b0, noise_var};
  reg [FIT_W-1:0] fit_reg;
  reg [POW_W-1:0] sig_reg;
  reg [CORNER_W-1:0] corner4_reg;
  reg stage0_valid_reg;
  reg [CARRY-1:0] floor_pipe;
  reg [CARRY*2-1:0] mod_pipe;

  always @(posedge clk) begin
    fit_reg <= excess + corner;
    sig_reg <= sig_pow;
    corner4_reg <= {corner, 2'b00};
    floor_pipe <= {floor_pipe[CARRY-2:0], excess[POW_W] | ~|excess[POW_W-1:0]};
    mod_pipe <= {mod_pipe[(CARRY-1)*2-1:0], mod};
  end

  // signal T^2 and 4A^2 sig
  reg stage1_valid_reg;
  reg [WIDE_W-1:0] signal_reg;
  reg [WIDE_W-1:0] total_reg;

  always @(posedge clk) begin
    signal_reg <= fit_reg * fit_reg;
    total_reg  <= sig_reg * corner4_reg;
  end

  // noise, at least one
  wire [WIDE_W:0] noise_wide = {1'b0, total_reg} - {1'b0, signal_reg};
  reg stage2_valid_reg;
  reg [WIDE_W-1:0] num_reg;
  reg [WIDE_W-1:0] den_reg;

  always @(posedge clk) begin
    num_reg <= signal_reg;
    if (noise_wide[WIDE_W] || ~|noise_wide[WIDE_W-1:0]) begin
      den_reg <= {{(WIDE_W - 1) {1'b0}}, 1'b1};
    end else begin
      den_reg <= noise_wide[WIDE_W-1:0];
    end
  end

  // leading-one detect and the six bits below it
  reg [EXP_W-1:0] num_exp;
  reg [EXP_W-1:0] den_exp;
  // Only the six bits after the leading one feed the table.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIDE_W-1:0] num_norm;
  reg [WIDE_W-1:0] den_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  always @* begin
    num_exp = {EXP_W{1'b0}};
    den_exp = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < WIDE_W; bit_index = bit_index + 1) begin
      if (num_reg[bit_index]) begin
        num_exp = bit_index[EXP_W-1:0];
      end
      if (den_reg[bit_index]) begin
        den_exp = bit_index[EXP_W-1:0];
      end
    end
    num_norm = num_reg << (WIDE_W[EXP_W-1:0] - 6'd1 - num_exp);
    den_norm = den_reg << (WIDE_W[EXP_W-1:0] - 6'd1 - den_exp);
  end

  reg             stage3_valid_reg;
  reg [EXP_W-1:0] num_exp_reg;
  reg [EXP_W-1:0] den_exp_reg;
  reg [IDX_W-1:0] num_idx_reg;
  reg [IDX_W-1:0] den_idx_reg;
  reg             num_zero_reg;

  always @(posedge clk) begin
    num_exp_reg  <= num_exp;
    den_exp_reg  <= den_exp;
    num_idx_reg  <= num_norm[WIDE_W-2-:IDX_W];
    den_idx_reg  <= den_norm[WIDE_W-2-:IDX_W];
    num_zero_reg <= ~|num_reg;
  end

  // table
  wire [FRAC_W-1:0] num_frac;
  wire [FRAC_W-1:0] den_frac;

  dvk_ctl_log2 u_num_log2 (
      .index(num_idx_reg),
      .frac (num_frac)
  );

  dvk_ctl_log2 u_den_log2 (
      .index(den_idx_reg),
      .frac (den_frac)
  );

  reg             stage4_valid_reg;
  reg [LOG_W-1:0] num_log_reg;
  reg [LOG_W-1:0] den_log_reg;

  always @(posedge clk) begin
    num_log_reg <= num_zero_reg ? {LOG_W{1'b0}} : {num_exp_reg, num_frac};
    den_log_reg <= {den_exp_reg, den_frac};
  end

  // difference
  reg                     stage5_valid_reg;
  reg signed [DIFF_W-1:0] diff_reg;

  always @(posedge clk) begin
    diff_reg <= $signed({1'b0, num_log_reg}) - $signed({1'b0, den_log_reg});
  end

  // scale to dB
  reg                     stage6_valid_reg;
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
      stage5_valid_reg <= 1'b0;
      stage6_valid_reg <= 1'b0;
      snr_reg <= {SNR_W{1'b0}};
    end else begin
      stage0_valid_reg <= in_valid;
      stage1_valid_reg <= stage0_valid_reg;
      stage2_valid_reg <= stage1_valid_reg;
      stage3_valid_reg <= stage2_valid_reg;
      stage4_valid_reg <= stage3_valid_reg;
      stage5_valid_reg <= stage4_valid_reg;
      stage6_valid_reg <= stage5_valid_reg;
      if (stage6_valid_reg) begin
        snr_reg <= floor_pipe[CARRY-1] ? SNR_FLOOR : snr_sat;
      end
    end
  end

  assign snr = snr_reg;

endmodule
