// One lane of the bank generator: bin index to coefficient in eleven registers
module dvk_cdc_coef_lane #(
    parameter integer NFFT  = 32,
    parameter integer DELAY = 8
) (
    input  wire                    clk,
    input  wire [$clog2(NFFT)-1:0] bin,
    input  wire [            15:0] offset,
    input  wire [            15:0] scale,
    output wire [            31:0] m_coef
);

  localparam integer LOG_N = $clog2(NFFT);
  localparam integer FREQ_SHIFT = 16 - LOG_N;
  localparam [16:0] BAND_EDGE = 17'd19661;
  localparam integer DELAY_STEP = NFFT - DELAY;
  localparam [LOG_N-1:0] DELAY_BINS = DELAY_STEP[LOG_N-1:0];

  // bin frequency relative to the offset, delay phase
  // Only the phase modulo one turn and the table resolution matter, so the
  // upper and lower bits of several products below are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*LOG_N-1:0] delay_full = bin * DELAY_BINS;
  reg [15:0] freq_reg;
  reg [LOG_N-1:0] delay_reg;

  always @(posedge clk) begin
    freq_reg  <= {bin, {FREQ_SHIFT{1'b0}}} - offset;
    delay_reg <= delay_full[LOG_N-1:0];
  end

  // magnitude
  reg [16:0] mag_reg;
  reg [LOG_N-1:0] delay2_reg;

  always @(posedge clk) begin
    mag_reg <= freq_reg[15] ? (17'd0 - {1'b1, freq_reg}) : {1'b0, freq_reg};
    delay2_reg <= delay_reg;
  end

  // square inside the band, tangent outside it
  wire in_band = (mag_reg <= BAND_EDGE);
  wire [17:0] tangent = {mag_reg, 1'b0} - {1'b0, BAND_EDGE};
  reg [15:0] factor1_reg;
  reg [15:0] factor2_reg;
  reg [LOG_N-1:0] delay3_reg;

  always @(posedge clk) begin
    factor1_reg <= in_band ? mag_reg[15:0] : BAND_EDGE[15:0];
    factor2_reg <= in_band ? mag_reg[15:0] : tangent[15:0];
    delay3_reg  <= delay2_reg;
  end

  reg [31:0] square_reg;
  reg [LOG_N-1:0] delay4_reg;

  always @(posedge clk) begin
    square_reg <= factor1_reg * factor2_reg;
    delay4_reg <= delay3_reg;
  end

  // drop 15 bits with rounding
  wire [31:0] square_rnd = square_reg + 32'd16384;
  reg [14:0] square_top_reg;
  reg [LOG_N-1:0] delay5_reg;

  always @(posedge clk) begin
    square_top_reg <= square_rnd[29:15];
    delay5_reg <= delay4_reg;
  end

  // quadratic phase
  wire signed [15:0] scale_s = scale;
  wire signed [15:0] square_s = {1'b0, square_top_reg};
  reg signed [31:0] quad_reg;
  reg [LOG_N-1:0] delay6_reg;

  always @(posedge clk) begin
    quad_reg   <= scale_s * square_s;
    delay6_reg <= delay5_reg;
  end

  // total phase, turns times 2^24
  reg [23:0] phase_reg;

  always @(posedge clk) begin
    phase_reg <= {delay6_reg, {(24 - LOG_N) {1'b0}}} - quad_reg[23:0];
  end

  // table index with rounding
  wire [12:0] index_rnd = phase_reg[23:11] + 13'd1;
  reg  [11:0] index_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    index_reg <= index_rnd[12:1];
  end

  reg [ 1:0] quadrant_reg;
  reg [10:0] sin_index_reg;
  reg [10:0] cos_index_reg;

  always @(posedge clk) begin
    quadrant_reg  <= index_reg[11:10];
    cos_index_reg <= {1'b0, index_reg[9:0]};
    sin_index_reg <= 11'd1024 - {1'b0, index_reg[9:0]};
  end

  // quarter-wave lookups
  wire [14:0] cos_value;
  wire [14:0] sin_value;

  dvk_cdc_qcos_rom u_cos (
      .index(cos_index_reg),
      .value(cos_value)
  );

  dvk_cdc_qcos_rom u_sin (
      .index(sin_index_reg),
      .value(sin_value)
  );

  reg [ 1:0] quadrant2_reg;
  reg [15:0] cos_reg;
  reg [15:0] sin_reg;

  always @(posedge clk) begin
    quadrant2_reg <= quadrant_reg;
    cos_reg <= {1'b0, cos_value};
    sin_reg <= {1'b0, sin_value};
  end

  // quadrant signs
  wire [15:0] cos_neg = 16'd0 - cos_reg;
  wire [15:0] sin_neg = 16'd0 - sin_reg;
  reg  [31:0] coef_reg;

  always @(posedge clk) begin
    case (quadrant2_reg)
      2'd0: coef_reg <= {sin_reg, cos_reg};
      2'd1: coef_reg <= {cos_reg, sin_neg};
      2'd2: coef_reg <= {sin_neg, cos_neg};
      default: coef_reg <= {cos_neg, sin_reg};
    endcase
  end

  assign m_coef = coef_reg;

endmodule
