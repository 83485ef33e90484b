// Saturation checker: the output is the input clamped to the output range
module dvk_sat_sva #(
    parameter integer IN_W  = 16,
    parameter integer OUT_W = 10
) (
    input wire [ IN_W-1:0] din,
    input wire [OUT_W-1:0] dout
);

  localparam longint OutMax = (64'sd1 <<< (OUT_W - 1)) - 1;
  localparam longint OutMin = -(64'sd1 <<< (OUT_W - 1));

  longint value;
  longint clamped;

  // The helper has no clock, so the check is an immediate assertion that runs
  // whenever the input changes.
  always_comb begin
    value   = longint'($signed(din));
    clamped = value > OutMax ? OutMax : value < OutMin ? OutMin : value;
    if (!$isunknown(din)) never_wraps : assert (longint'($signed(dout)) == clamped);
  end

endmodule

bind dvk_sat dvk_sat_sva #(
    .IN_W (IN_W),
    .OUT_W(OUT_W)
) u_sat_sva (
    .din (din),
    .dout(dout)
);
