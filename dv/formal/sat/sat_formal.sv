// Saturating arithmetic never wraps: each instance against a wide reference
module sat_formal (
    input wire [15:0] din_sat,
    input wire [23:0] din_rnd,
    input wire [ 9:0] din_rnd_zero
);

  // saturation alone, 16 to 10 bits
  wire [9:0] sat_out;

  dvk_sat #(
      .IN_W (16),
      .OUT_W(10)
  ) u_sat (
      .din (din_sat),
      .dout(sat_out)
  );

  // round by 8 bits, then saturate to 10 bits
  wire [9:0] rnd_out;

  dvk_rnd_sat #(
      .IN_W (24),
      .SHIFT(8),
      .OUT_W(10)
  ) u_rnd (
      .din (din_rnd),
      .dout(rnd_out)
  );

  // no shift, same width in and out
  wire [9:0] rnd_zero_out;

  dvk_rnd_sat #(
      .IN_W (10),
      .SHIFT(0),
      .OUT_W(10)
  ) u_rnd_zero (
      .din (din_rnd_zero),
      .dout(rnd_zero_out)
  );

  // reference values at 32 bits
  wire signed [31:0] sat_ref_in = $signed({{16{din_sat[15]}}, din_sat});
  wire signed [31:0] rnd_ref_in = ($signed({{8{din_rnd[23]}}, din_rnd}) + 32'sd128) >>> 8;
  wire signed [31:0] out_max = 32'sd511;
  wire signed [31:0] out_min = -32'sd512;

  wire signed [31:0] sat_ref = sat_ref_in > out_max ? out_max : sat_ref_in < out_min ? out_min : sat_ref_in;
  wire signed [31:0] rnd_ref = rnd_ref_in > out_max ? out_max : rnd_ref_in < out_min ? out_min : rnd_ref_in;

  always @* begin
    assert (sat_out == sat_ref[9:0]);
    assert (rnd_out == rnd_ref[9:0]);
    assert (rnd_zero_out == din_rnd_zero);
  end

endmodule
