// Phase-search metric as the CPR drives it, from its symbol input register
// and the registered modulation
module dvk_cpr_metric_context #(
    parameter integer TESTS = 32,
    parameter integer SYM_W = 10,
    parameter integer QAM64_EN = 1
) (
    input  wire               clk,
    input  wire [        1:0] mode,
    input  wire [2*SYM_W-1:0] sym_in,
    output wire [TESTS*6-1:0] code_out,
    output wire [TESTS*6-1:0] dist_out
);

  reg [1:0] mode_reg;
  reg [2*SYM_W-1:0] sym_reg;

  always @(posedge clk) begin
    mode_reg <= mode;
    sym_reg  <= sym_in;
  end

  dvk_cpr_metric #(
      .TESTS   (TESTS),
      .SYM_W   (SYM_W),
      .QAM64_EN(QAM64_EN)
  ) u_metric (
      .clk     (clk),
      .mode    (mode_reg),
      .sym_in  (sym_reg),
      .code_out(code_out),
      .dist_out(dist_out)
  );

endmodule
