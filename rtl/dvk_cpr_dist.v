// Reduced-precision squared distance of one rotated symbol
module dvk_cpr_dist #(
    parameter integer ROT_W = 12
) (
    input  wire             use_64,
    input  wire             use_16,
    input  wire [ROT_W-1:0] err_i,
    input  wire [ROT_W-1:0] err_q,
    output wire [      5:0] distance
);




  // one's complement magnitude, shifted and clamped
  wire [ROT_W-1:0] mag_i = err_i[ROT_W-1] ? ~err_i : err_i;
  wire [ROT_W-1:0] mag_q = err_q[ROT_W-1] ? ~err_q : err_q;
  wire [ROT_W-1:0] shr_i = use_64 ? (mag_i >> 3) : (use_16 ? (mag_i >> 4) : (mag_i >> 5));
  wire [ROT_W-1:0] shr_q = use_64 ? (mag_q >> 3) : (use_16 ? (mag_q >> 4) : (mag_q >> 5));
  wire [2:0] a_i = (|shr_i[ROT_W-1:3]) ? 3'd7 : shr_i[2:0];
  wire [2:0] a_q = (|shr_q[ROT_W-1:3]) ? 3'd7 : shr_q[2:0];
  wire [6:0] sq_i = a_i * a_i;
  wire [6:0] sq_q = a_q * a_q;
  wire [7:0] sum = {1'b0, sq_i} + {1'b0, sq_q};

  assign distance = (|sum[7:6]) ? 6'd63 : sum[5:0];

endmodule
