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

  reg signed [PROD_W-1:0] ic_reg;
  reg signed [PROD_W-1:0] qs_reg;
  reg signed [PROD_W-1:0] is_reg;
  reg signed [PROD_W-1:0] qc_reg;
  reg signed [SUM_W-1:0] re_reg;
  reg signed [SUM_W-1:0] im_reg;
  reg [2*SYM_W-1:0] out_reg;
  wire [SYM_W-1:0] re_rnd;
  wire [SYM_W-1:0] im_rnd;

  // products
  always @(posedge clk) begin
    ic_reg <= sym_i * ph_c;
    qs_reg <= sym_q * ph_s;
    is_reg <= sym_i * ph_s;
    qc_reg <= sym_q * ph_c;
  end

  // sums
  always @(posedge clk) begin
    re_reg <= {ic_reg[PROD_W-1], ic_reg} - {qs_reg[PROD_W-1], qs_reg};
    im_reg <= {is_reg[PROD_W-1], is_reg} + {qc_reg[PROD_W-1], qc_reg};
  end

  // round and saturate
  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(FRAC_W),
      .OUT_W(SYM_W)
  ) u_rnd_re (
      .din (re_reg),
      .dout(re_rnd)
  );

  dvk_rnd_sat #(
      .IN_W (SUM_W),
      .SHIFT(FRAC_W),
      .OUT_W(SYM_W)
  ) u_rnd_im (
      .din (im_reg),
      .dout(im_rnd)
  );

  always @(posedge clk) begin
    out_reg <= {im_rnd, re_rnd};
  end

  assign sym_out = out_reg;

endmodule
