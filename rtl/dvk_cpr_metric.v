// Distance metric of one symbol at every test phase: rotate, slice, and
// square the reduced error. The decision codes leave after the slicer and the
// distances one clock later.
module dvk_cpr_metric #(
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

  localparam integer PHS_W = 12;
  localparam integer ROT_W = 12;
  localparam integer PROD_W = SYM_W + PHS_W + 1;

  localparam [1:0] MOD_16QAM = 2'd1;
  localparam [1:0] MOD_64QAM = 2'd2;




  wire signed [SYM_W-1:0] sym_i = sym_in[SYM_W-1:0];
  wire signed [SYM_W-1:0] sym_q = sym_in[2*SYM_W-1:SYM_W];
  wire use_64 = (QAM64_EN != 0) && (mode == MOD_64QAM);
  wire use_16 = (mode == MOD_16QAM) || ((mode == MOD_64QAM) && (QAM64_EN == 0));

  genvar b;
  generate
    for (b = 0; b < TESTS; b = b + 1) begin : g_test
      wire signed [PHS_W-1:0] tc;
      wire signed [PHS_W-1:0] ts;
      wire signed [PROD_W-1:0] sum_i = sym_i * tc + sym_q * ts;
      wire signed [PROD_W-1:0] sum_q = sym_q * tc - sym_i * ts;
      reg signed [ROT_W-1:0] rot_i_reg;
      reg signed [ROT_W-1:0] rot_q_reg;
      wire [2:0] lvl_i;
      wire [2:0] lvl_q;
      wire signed [ROT_W-1:0] err_i;
      wire signed [ROT_W-1:0] err_q;
      reg signed [ROT_W-1:0] err_i_reg;
      reg signed [ROT_W-1:0] err_q_reg;
      reg [5:0] code_reg;
      reg [5:0] dist_reg;
      wire [5:0] dist_w;

      dvk_cpr_test_phase #(
          .TESTS(TESTS),
          .INDEX(b),
          .PHS_W(PHS_W)
      ) u_phase (
          .cos_val(tc),
          .sin_val(ts)
      );

      // rotate
      /* verilator lint_off UNUSEDSIGNAL */
      // The product-sum keeps its low ten bits only until the floor shift.
      wire signed [PROD_W-1:0] shr_i = sum_i >>> 10;
      wire signed [PROD_W-1:0] shr_q = sum_q >>> 10;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        rot_i_reg <= shr_i[ROT_W-1:0];
        rot_q_reg <= shr_q[ROT_W-1:0];
      end

      // slice
      dvk_cpr_slice #(
          .ROT_W(ROT_W)
      ) u_slice_i (
          .use_64(use_64),
          .use_16(use_16),
          .rot   (rot_i_reg),
          .level (lvl_i),
          .err   (err_i)
      );

      dvk_cpr_slice #(
          .ROT_W(ROT_W)
      ) u_slice_q (
          .use_64(use_64),
          .use_16(use_16),
          .rot   (rot_q_reg),
          .level (lvl_q),
          .err   (err_q)
      );

      always @(posedge clk) begin
        err_i_reg <= err_i;
        err_q_reg <= err_q;
        code_reg  <= {lvl_q, lvl_i};
      end

      // reduced squared distance
      dvk_cpr_dist #(
          .ROT_W(ROT_W)
      ) u_dist (
          .use_64(use_64),
          .use_16(use_16),
          .err_i(err_i_reg),
          .err_q(err_q_reg),
          .distance(dist_w)
      );

      always @(posedge clk) begin
        dist_reg <= dist_w;
      end

      assign code_out[b*6+:6] = code_reg;
      assign dist_out[b*6+:6] = dist_reg;
    end
  endgenerate

endmodule
