// Cosine and sine of test phase INDEX of the phase search, TESTS phases over
// a quarter turn with phase TESTS/2 at zero
module dvk_cpr_test_phase #(
    parameter integer TESTS = 32,
    parameter integer INDEX = 0,
    parameter integer PHS_W = 12
) (
    output wire [PHS_W-1:0] cos_val,
    output wire [PHS_W-1:0] sin_val
);

  localparam integer STEP = 256 / TESTS;
  localparam integer ADDR = (1024 + (INDEX - TESTS / 2) * STEP) % 1024;
  localparam [9:0] ADDR_V = ADDR[9:0];

  dvk_cpr_cossin #(
      .PHS_W(PHS_W)
  ) u_cossin (
      .address(ADDR_V),
      .cos_val(cos_val),
      .sin_val(sin_val)
  );

endmodule
