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

  // twiddle product, |a - b| |W| stays below 2^(ACC_W-1)
  wire [2*ACC_W-1:0] low;

  dvk_cdc_cmul #(
      .A_W  (SUM_W),
      .B_W  (TW_W),
      .OUT_W(ACC_W)
  ) u_cmul (
      .clk   (clk),
      .s_a   ({dif_im_reg, dif_re_reg}),
      .s_b   (twiddle),
      .m_prod(low)
  );

  // sum alongside the product
  reg signed [SUM_W-1:0] up_re_reg;
  reg signed [SUM_W-1:0] up_im_reg;
  reg signed [SUM_W-1:0] up2_re_reg;
  reg signed [SUM_W-1:0] up2_im_reg;

  always @(posedge clk) begin
    up_re_reg  <= sum_re_reg;
    up_im_reg  <= sum_im_reg;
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
      .din (low[ACC_W-1:0]),
      .dout(out_b_re)
  );

  dvk_rnd_sat #(
      .IN_W (ACC_W),
      .SHIFT(TW_FRAC + SCALE),
      .OUT_W(DATA_W)
  ) u_rnd_b_im (
      .din (low[2*ACC_W-1:ACC_W]),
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
