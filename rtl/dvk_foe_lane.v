// Derotation of one symbol by its lane's phasor
module dvk_foe_lane #(
    parameter integer SYM_W  = 10,
    parameter integer PHS_W  = 12,
    parameter integer FRAC_W = 10
) (
    input  wire               clk,
    input  wire [2*SYM_W-1:0] sym_in,
    input  wire [2*PHS_W-1:0] phasor,
    output wire [2*SYM_W-1:0] sym_out
);

  localparam integer PROD_W = SYM_W + PHS_W;
  localparam integer SUM_W = PROD_W + 1;

  wire signed [SYM_W-1:0] sym_i = sym_in[SYM_W-1:0];
  wire signed [SYM_W-1:0] sym_q = sym_in[2*SYM_W-1:SYM_W];
  wire signed [PHS_W-1:0] ph_c = phasor[PHS_W-1:0];
  wire signed [PHS_W-1:0] ph_s = phasor[2*PHS_W-1:PHS_W];

  localparam signed [PROD_W-1:0] HALF = 1 <<< (FRAC_W - 1);

  reg signed [PROD_W-1:0] ic_reg;
  reg signed [PROD_W-1:0] qs_reg;
  reg signed [PROD_W-1:0] is_reg;
  reg signed [PROD_W-1:0] qc_reg;
  reg [2*SYM_W-1:0] out_reg;
  wire [SYM_W-1:0] re_sat;
  wire [SYM_W-1:0] im_sat;

  // products, with the rounding half in one of each pair
  always @(posedge clk) begin
    ic_reg <= sym_i * ph_c + HALF;
    qs_reg <= sym_q * ph_s;
    is_reg <= sym_i * ph_s + HALF;
    qc_reg <= sym_q * ph_c;
  end

  // sums, floor shift and saturation
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] re_sum = {ic_reg[PROD_W-1], ic_reg} - {qs_reg[PROD_W-1], qs_reg};
  wire signed [SUM_W-1:0] im_sum = {is_reg[PROD_W-1], is_reg} + {qc_reg[PROD_W-1], qc_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  dvk_sat #(
      .IN_W (SUM_W - FRAC_W),
      .OUT_W(SYM_W)
  ) u_sat_re (
      .din (re_sum[SUM_W-1:FRAC_W]),
      .dout(re_sat)
  );

  dvk_sat #(
      .IN_W (SUM_W - FRAC_W),
      .OUT_W(SYM_W)
  ) u_sat_im (
      .din (im_sum[SUM_W-1:FRAC_W]),
      .dout(im_sat)
  );

  always @(posedge clk) begin
    out_reg <= {im_sat, re_sat};
  end

  assign sym_out = out_reg;

endmodule
