// Signed round-half-up by SHIFT bits, then saturate to OUT_W bits.
// The round adds 2^(SHIFT-1) and shifts arithmetically, so -0.5 rounds to 0.
module dvk_rnd_sat #(
    parameter integer IN_W  = 24,
    parameter integer SHIFT = 8,
    parameter integer OUT_W = 10
) (
    input  wire [ IN_W-1:0] din,
    output wire [OUT_W-1:0] dout
);

  localparam integer SUM_W = IN_W + 1;
  localparam integer RND_W = SUM_W - SHIFT;

  wire signed [SUM_W-1:0] din_ext = {din[IN_W-1], din};
  wire signed [SUM_W-1:0] half = (SHIFT > 0) ? ({{(SUM_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1)) : {SUM_W{1'b0}};
  // the bits below the rounding point are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sum = din_ext + half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RND_W-1:0] rounded = sum[SUM_W-1:SHIFT];

  dvk_sat #(
      .IN_W (RND_W),
      .OUT_W(OUT_W)
  ) u_sat (
      .din (rounded),
      .dout(dout)
  );

endmodule
