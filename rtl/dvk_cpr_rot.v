// Rotation of one symbol by its unwrapped phase: quadrant, then test phase
module dvk_cpr_rot #(
    parameter integer SYM_W = 10,
    parameter integer IDX_W = 5
) (
    input  wire               clk,
    input  wire [2*SYM_W-1:0] sym_in,
    input  wire [  IDX_W-1:0] index,
    input  wire [        1:0] quad,
    output wire [2*SYM_W-1:0] sym_out
);

  localparam integer QS_W = SYM_W + 1;
  localparam integer ADDR_SHIFT = 8 - IDX_W;
  localparam [IDX_W-1:0] MID = 1 << (IDX_W - 1);

  wire signed [QS_W-1:0] sym_i = {sym_in[SYM_W-1], sym_in[SYM_W-1:0]};
  wire signed [QS_W-1:0] sym_q = {sym_in[2*SYM_W-1], sym_in[2*SYM_W-1:SYM_W]};
  wire [IDX_W-1:0] offset = index - MID;
  wire [9:0] address = {{(10 - IDX_W) {offset[IDX_W-1]}}, offset} << ADDR_SHIFT;
  reg signed [QS_W-1:0] qi;
  reg signed [QS_W-1:0] qq;

  // quadrant step
  always @(*) begin
    case (quad)
      2'd0: begin
        qi = sym_i;
        qq = sym_q;
      end
      2'd1: begin
        qi = sym_q;
        qq = -sym_i;
      end
      2'd2: begin
        qi = -sym_i;
        qq = -sym_q;
      end
      default: begin
        qi = -sym_q;
        qq = sym_i;
      end
    endcase
  end

  dvk_cpr_product #(
      .SYM_W(SYM_W)
  ) u_product (
      .clk    (clk),
      .sym_in ({qq, qi}),
      .address(address),
      .pass   (1'b0),
      .pass_in({(2 * SYM_W) {1'b0}}),
      .sym_out(sym_out)
  );

endmodule
