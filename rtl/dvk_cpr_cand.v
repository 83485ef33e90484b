// Total phasor candidates of one gradient lane: the FOE phasor times the
// derotation of every test phase
module dvk_cpr_cand #(
    parameter integer TESTS = 32,
    parameter integer PHS_W = 12
) (
    input  wire                     clk,
    input  wire [      2*PHS_W-1:0] phasor_in,
    output wire [TESTS*2*PHS_W-1:0] cand_out
);

  localparam integer PROD_W = 2 * PHS_W + 1;

  wire signed [PHS_W-1:0] fc = phasor_in[PHS_W-1:0];
  wire signed [PHS_W-1:0] fs = phasor_in[2*PHS_W-1:PHS_W];

  genvar b;
  generate
    for (b = 0; b < TESTS; b = b + 1) begin : g_test
      wire signed [PHS_W-1:0] tc;
      wire signed [PHS_W-1:0] ts;
      reg signed [PROD_W-1:0] re_reg;
      reg signed [PROD_W-1:0] im_reg;
      reg [2*PHS_W-1:0] out_reg;
      wire [PHS_W-1:0] re_rnd;
      wire [PHS_W-1:0] im_rnd;

      dvk_cpr_test_phase #(
          .TESTS(TESTS),
          .INDEX(b),
          .PHS_W(PHS_W)
      ) u_phase (
          .cos_val(tc),
          .sin_val(ts)
      );

      always @(posedge clk) begin
        re_reg <= fc * tc + fs * ts;
        im_reg <= fs * tc - fc * ts;
      end

      dvk_rnd_sat #(
          .IN_W (PROD_W),
          .SHIFT(10),
          .OUT_W(PHS_W)
      ) u_rnd_re (
          .din (re_reg),
          .dout(re_rnd)
      );

      dvk_rnd_sat #(
          .IN_W (PROD_W),
          .SHIFT(10),
          .OUT_W(PHS_W)
      ) u_rnd_im (
          .din (im_reg),
          .dout(im_rnd)
      );

      always @(posedge clk) begin
        out_reg <= {im_rnd, re_rnd};
      end

      assign cand_out[b*2*PHS_W+:2*PHS_W] = out_reg;
    end
  endgenerate

endmodule
