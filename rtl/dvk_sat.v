// Signed saturation from IN_W to OUT_W bits
module dvk_sat #(
    parameter integer IN_W  = 16,
    parameter integer OUT_W = 10
) (
    input  wire [ IN_W-1:0] din,
    output wire [OUT_W-1:0] dout
);

  wire [IN_W-OUT_W:0] top_bits = din[IN_W-1:OUT_W-1];
  wire all_zero = ~|top_bits;
  wire all_one = &top_bits;
  wire sign = din[IN_W-1];

  assign dout = (all_zero | all_one) ? din[OUT_W-1:0] : {sign, {(OUT_W - 1) {~sign}}};

endmodule
