// Bank multiply as the CDC drives it, from the FFT output register and the
// bank coefficient register
module dvk_cdc_cmul_context #(
    parameter integer A_W   = 16,
    parameter integer B_W   = 16,
    parameter integer OUT_W = 31
) (
    input  wire               clk,
    input  wire [  2*A_W-1:0] s_a,
    input  wire [  2*B_W-1:0] s_b,
    output wire [2*OUT_W-1:0] m_prod
);

  reg [2*A_W-1:0] a_reg;
  reg [2*B_W-1:0] b_reg;

  always @(posedge clk) begin
    a_reg <= s_a;
    b_reg <= s_b;
  end

  dvk_cdc_cmul #(
      .A_W  (A_W),
      .B_W  (B_W),
      .OUT_W(OUT_W)
  ) u_cmul (
      .clk   (clk),
      .s_a   (a_reg),
      .s_b   (b_reg),
      .m_prod(m_prod)
  );

endmodule
