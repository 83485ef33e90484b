// Products of one gradient lane for the gain estimate and the decision
// quality. The gain products take u and e0 = u - y at the MEQ's scale. The
// quality error e_s compares u with y scaled by the CPR's gain of the lane's
// polarization, so the squares measure the error at the slicer's scale.
module dvk_mup_quality_lane #(
    parameter integer SYM_W = 10,
    parameter integer U_W = 13,
    parameter integer ERR_W = 12,
    parameter integer SCALE_W = 14
) (
    input  wire                     clk,
    input  wire [        2*U_W-1:0] rotated,
    input  wire [      2*ERR_W-1:0] plain,
    input  wire [      2*SYM_W-1:0] sym,
    input  wire [      SCALE_W-1:0] scale,
    output wire [2*(U_W+ERR_W)-1:0] gain_terms,
    output wire [2*(2*ERR_W-1)-1:0] power_terms
);

  localparam integer QP_W = U_W + ERR_W;
  localparam integer SQ_W = 2 * ERR_W - 1;
  localparam integer T_W = SYM_W + SCALE_W + 1;
  localparam integer TS_W = T_W - 12;
  localparam integer DIFF_W = ((U_W > TS_W) ? U_W : TS_W) + 1;
  localparam signed [T_W-1:0] HALF = 2048;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [  U_W-1:0] u = rotated[part*U_W+:U_W];
      wire signed [ERR_W-1:0] e0 = plain[part*ERR_W+:ERR_W];
      wire signed [SYM_W-1:0] y = sym[part*SYM_W+:SYM_W];

      // gain product at the MEQ's scale, q+3
      reg signed  [ QP_W-1:0] ue_reg;
      always @(posedge clk) begin
        ue_reg <= u * e0;
      end

      // y * a_p + 2048 in q+2, as the stored word arrives
      // the low twelve bits fall off the shift
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [T_W-1:0] scaled_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        scaled_reg <= y * $signed({1'b0, scale}) + HALF;
      end

      // e_s = sat12(u - (y * a_p + 2048) >>> 12) in q+3
      wire signed [TS_W-1:0] scaled_top = scaled_reg[T_W-1:12];
      wire signed [DIFF_W-1:0] diff = u - scaled_top;
      wire [ERR_W-1:0] es;

      dvk_sat #(
          .IN_W (DIFF_W),
          .OUT_W(ERR_W)
      ) u_sat (
          .din (diff),
          .dout(es)
      );

      reg signed [ERR_W-1:0] es_reg;
      always @(posedge clk) begin
        es_reg <= es;
      end

      // square in q+4
      /* verilator lint_off WIDTHTRUNC */
      // a square of a 12-bit part is at most 2^22
      reg [SQ_W-1:0] ee_reg;
      always @(posedge clk) begin
        ee_reg <= es_reg * es_reg;
      end
      /* verilator lint_on WIDTHTRUNC */

      assign gain_terms[part*QP_W+:QP_W]  = ue_reg;
      assign power_terms[part*SQ_W+:SQ_W] = ee_reg;
    end
  endgenerate

endmodule
