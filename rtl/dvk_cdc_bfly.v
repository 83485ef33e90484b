// Radix-2 decimation-in-frequency butterfly, four pipeline registers
module dvk_cdc_bfly #(
    parameter integer DATA_W  = 15,
    parameter integer TW_W    = 16,
    parameter integer TW_FRAC = 14,
    parameter integer SCALE   = 0
) (
    input  wire                clk,
    input  wire [2*DATA_W-1:0] s_a,
    input  wire [2*DATA_W-1:0] s_b,
    input  wire [  2*TW_W-1:0] twiddle,
    output wire [2*DATA_W-1:0] m_a,
    output wire [2*DATA_W-1:0] m_b
);

  localparam integer SUM_W = DATA_W + 1;
  localparam integer MUL_W = SUM_W + TW_W;
  localparam integer ACC_W = MUL_W - 1;

  wire signed [DATA_W-1:0] a_re = s_a[DATA_W-1:0];
  wire signed [DATA_W-1:0] a_im = s_a[2*DATA_W-1:DATA_W];
  wire signed [DATA_W-1:0] b_re = s_b[DATA_W-1:0];
  wire signed [DATA_W-1:0] b_im = s_b[2*DATA_W-1:DATA_W];
  wire signed [ SUM_W-1:0] a_re_ext = {a_re[DATA_W-1], a_re};
  wire signed [ SUM_W-1:0] a_im_ext = {a_im[DATA_W-1], a_im};
  wire signed [ SUM_W-1:0] b_re_ext = {b_re[DATA_W-1], b_re};
  wire signed [ SUM_W-1:0] b_im_ext = {b_im[DATA_W-1], b_im};
  wire signed [  TW_W-1:0] tw_re = twiddle[TW_W-1:0];
  wire signed [  TW_W-1:0] tw_im = twiddle[2*TW_W-1:TW_W];

  // sum and difference
  reg signed  [ SUM_W-1:0] sum_re_reg;
  reg signed  [ SUM_W-1:0] sum_im_reg;
  reg signed  [ SUM_W-1:0] dif_re_reg;
  reg signed  [ SUM_W-1:0] dif_im_reg;

  always @(posedge clk) begin
    sum_re_reg <= a_re_ext + b_re_ext;
    sum_im_reg <= a_im_ext + b_im_ext;
    dif_re_reg <= a_re_ext - b_re_ext;
    dif_im_reg <= a_im_ext - b_im_ext;
  end

  // twiddle products
  // The top product bit only repeats the sign because |W| <= 2^TW_FRAC.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [MUL_W-1:0] prod_rr_reg;
  reg signed [MUL_W-1:0] prod_ii_reg;
  reg signed [MUL_W-1:0] prod_ri_reg;
  reg signed [MUL_W-1:0] prod_ir_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] up_re_reg;
  reg signed [SUM_W-1:0] up_im_reg;

  always @(posedge clk) begin
    prod_rr_reg <= dif_re_reg * tw_re;
    prod_ii_reg <= dif_im_reg * tw_im;
    prod_ri_reg <= dif_re_reg * tw_im;
    prod_ir_reg <= dif_im_reg * tw_re;
    up_re_reg   <= sum_re_reg;
    up_im_reg   <= sum_im_reg;
  end

  // product sums, |a - b| |W| stays below 2^(ACC_W-1)
  reg signed [ACC_W-1:0] low_re_reg;
  reg signed [ACC_W-1:0] low_im_reg;
  reg signed [SUM_W-1:0] up2_re_reg;
  reg signed [SUM_W-1:0] up2_im_reg;

  always @(posedge clk) begin
    low_re_reg <= prod_rr_reg[ACC_W-1:0] - prod_ii_reg[ACC_W-1:0];
    low_im_reg <= prod_ri_reg[ACC_W-1:0] + prod_ir_reg[ACC_W-1:0];
    up2_re_reg <= up_re_reg;
    up2_im_reg <= up_im_reg;
  end

  // round and saturate
  wire [DATA_W-1:0] out_a_re;
  wire [DATA_W-1:0] out_a_im;
  wire [DATA_W-1:0] out_b_re;
  wire [DATA_W-1:0] out_b_im;

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(SCALE),
      .OUT_W(DATA_W)
  ) u_rnd_a_re (
      .din (up2_re_reg),
      .dout(out_a_re)
  );

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(SCALE),
      .OUT_W(DATA_W)
  ) u_rnd_a_im (
      .din (up2_im_reg),
      .dout(out_a_im)
  );

  dvk_rnd_sat #(
      .IN_W (ACC_W),
      .SHIFT(TW_FRAC + SCALE),
      .OUT_W(DATA_W)
  ) u_rnd_b_re (
      .din (low_re_reg),
      .dout(out_b_re)
  );

  dvk_rnd_sat #(
      .IN_W (ACC_W),
      .SHIFT(TW_FRAC + SCALE),
      .OUT_W(DATA_W)
  ) u_rnd_b_im (
      .din (low_im_reg),
      .dout(out_b_im)
  );

  reg [2*DATA_W-1:0] out_a_reg;
  reg [2*DATA_W-1:0] out_b_reg;

  always @(posedge clk) begin
    out_a_reg <= {out_a_im, out_a_re};
    out_b_reg <= {out_b_im, out_b_re};
  end

  assign m_a = out_a_reg;
  assign m_b = out_b_reg;

endmodule
