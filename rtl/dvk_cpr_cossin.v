// Cosine and sine of 2*pi*address/1024 from the quarter-wave table
module dvk_cpr_cossin #(
    parameter integer PHS_W = 12
) (
    input  wire [      9:0] address,
    output reg  [PHS_W-1:0] cos_val,
    output reg  [PHS_W-1:0] sin_val
);

  localparam integer TBL_W = 11;

  wire [TBL_W-1:0] tbl_cos;
  wire [TBL_W-1:0] tbl_sin;
  wire [PHS_W-1:0] pos_cos = {{(PHS_W - TBL_W) {1'b0}}, tbl_cos};
  wire [PHS_W-1:0] pos_sin = {{(PHS_W - TBL_W) {1'b0}}, tbl_sin};

  dvk_foe_sincos u_table (
      .index  (address[7:0]),
      .cos_val(tbl_cos),
      .sin_val(tbl_sin)
  );

  always @(*) begin
    case (address[9:8])
      2'd0: begin
        cos_val = pos_cos;
        sin_val = pos_sin;
      end
      2'd1: begin
        cos_val = -pos_sin;
        sin_val = pos_cos;
      end
      2'd2: begin
        cos_val = -pos_cos;
        sin_val = -pos_sin;
      end
      default: begin
        cos_val = pos_sin;
        sin_val = -pos_cos;
      end
    endcase
  end

endmodule
