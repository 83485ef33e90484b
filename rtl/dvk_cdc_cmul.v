// Complex product, two pipeline registers, low OUT_W bits of each part
module dvk_cdc_cmul #(
    parameter integer A_W   = 16,
    parameter integer B_W   = 16,
    parameter integer OUT_W = 31
) (
    input  wire               clk,
    input  wire [  2*A_W-1:0] s_a,
    input  wire [  2*B_W-1:0] s_b,
    output wire [2*OUT_W-1:0] m_prod
);

  localparam integer MUL_W = A_W + B_W;

  wire signed [A_W-1:0] a_re = s_a[A_W-1:0];
  wire signed [A_W-1:0] a_im = s_a[2*A_W-1:A_W];
  wire signed [B_W-1:0] b_re = s_b[B_W-1:0];
  wire signed [B_W-1:0] b_im = s_b[2*B_W-1:B_W];

  // The caller keeps OUT_W wide enough for the sums, so the top product
  // bits can be dropped before the adders.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MUL_W-1:0] prod_rr = a_re * b_re;
  wire signed [MUL_W-1:0] prod_ii = a_im * b_im;
  wire signed [MUL_W-1:0] prod_ri = a_re * b_im;
  wire signed [MUL_W-1:0] prod_ir = a_im * b_re;
  /* verilator lint_on UNUSEDSIGNAL */

  // products
  reg [OUT_W-1:0] prod_rr_reg;
  reg [OUT_W-1:0] prod_ii_reg;
  reg [OUT_W-1:0] prod_ri_reg;
  reg [OUT_W-1:0] prod_ir_reg;

  always @(posedge clk) begin
    prod_rr_reg <= prod_rr[OUT_W-1:0];
    prod_ii_reg <= prod_ii[OUT_W-1:0];
    prod_ri_reg <= prod_ri[OUT_W-1:0];
    prod_ir_reg <= prod_ir[OUT_W-1:0];
  end

  // product sums
  reg [OUT_W-1:0] sum_re_reg;
  reg [OUT_W-1:0] sum_im_reg;

  always @(posedge clk) begin
    sum_re_reg <= prod_rr_reg - prod_ii_reg;
    sum_im_reg <= prod_ri_reg + prod_ir_reg;
  end

  assign m_prod = {sum_im_reg, sum_re_reg};

endmodule
