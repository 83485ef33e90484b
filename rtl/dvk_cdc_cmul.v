// Bin times bank coefficient, three pipeline registers
module dvk_cdc_cmul #(
    parameter integer DATA_W = 15,
    parameter integer COEF_W = 16,
    parameter integer BIN_W  = 12
) (
    input  wire                clk,
    input  wire [2*DATA_W-1:0] s_data,
    input  wire [2*COEF_W-1:0] coef,
    output wire [2*DATA_W-1:0] m_data,
    output wire [ 2*BIN_W-1:0] m_bin
);

  localparam integer MUL_W = DATA_W + COEF_W;
  localparam integer FRAC = COEF_W - 2;
  localparam integer BIN_SHIFT = FRAC + 3;

  wire signed [DATA_W-1:0] x_re = s_data[DATA_W-1:0];
  wire signed [DATA_W-1:0] x_im = s_data[2*DATA_W-1:DATA_W];
  wire signed [COEF_W-1:0] c_re = coef[COEF_W-1:0];
  wire signed [COEF_W-1:0] c_im = coef[2*COEF_W-1:COEF_W];

  // products
  reg signed  [ MUL_W-1:0] prod_rr_reg;
  reg signed  [ MUL_W-1:0] prod_ii_reg;
  reg signed  [ MUL_W-1:0] prod_ri_reg;
  reg signed  [ MUL_W-1:0] prod_ir_reg;

  always @(posedge clk) begin
    prod_rr_reg <= x_re * c_re;
    prod_ii_reg <= x_im * c_im;
    prod_ri_reg <= x_re * c_im;
    prod_ir_reg <= x_im * c_re;
  end

  // product sums, |X| |c| stays below 2^(MUL_W-1)
  reg signed [MUL_W-1:0] sum_re_reg;
  reg signed [MUL_W-1:0] sum_im_reg;

  always @(posedge clk) begin
    sum_re_reg <= prod_rr_reg - prod_ii_reg;
    sum_im_reg <= prod_ri_reg + prod_ir_reg;
  end

  // round to the IFFT word and to the bin word
  wire [DATA_W-1:0] data_re;
  wire [DATA_W-1:0] data_im;
  wire [ BIN_W-1:0] bin_re;
  wire [ BIN_W-1:0] bin_im;

  dvk_rnd_sat #(
      .IN_W (MUL_W),
      .SHIFT(FRAC),
      .OUT_W(DATA_W)
  ) u_rnd_data_re (
      .din (sum_re_reg),
      .dout(data_re)
  );

  dvk_rnd_sat #(
      .IN_W (MUL_W),
      .SHIFT(FRAC),
      .OUT_W(DATA_W)
  ) u_rnd_data_im (
      .din (sum_im_reg),
      .dout(data_im)
  );

  dvk_rnd_sat #(
      .IN_W (MUL_W),
      .SHIFT(BIN_SHIFT),
      .OUT_W(BIN_W)
  ) u_rnd_bin_re (
      .din (sum_re_reg),
      .dout(bin_re)
  );

  dvk_rnd_sat #(
      .IN_W (MUL_W),
      .SHIFT(BIN_SHIFT),
      .OUT_W(BIN_W)
  ) u_rnd_bin_im (
      .din (sum_im_reg),
      .dout(bin_im)
  );

  reg [2*DATA_W-1:0] data_reg;
  reg [ 2*BIN_W-1:0] bin_reg;

  always @(posedge clk) begin
    data_reg <= {data_im, data_re};
    bin_reg  <= {bin_im, bin_re};
  end

  assign m_data = data_reg;
  assign m_bin  = bin_reg;

endmodule
