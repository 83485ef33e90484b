// Master tap as the MUP drives it. The error is the 2:1 select of the DD and
// blind error registers, and the window, its negated Q parts and the DD flag
// come from registers. The load, its values, the update strobe, the
// tracking enable and the clear are combinational in the unit, so they stay
// ports with the input budget.
module dvk_mup_tap_context #(
    parameter integer LANES = 16,
    parameter integer ERR_W = 12,
    parameter integer SMP_W = 10,
    parameter integer M_W = 24,
    parameter integer TAP_W = 12,
    parameter integer GRAD_W = 28,
    parameter integer SHIFT_CMA = 4,
    parameter integer SHIFT_DD = 3,
    parameter integer LEAK = 16,
    parameter integer SHIFT_V = 3,
    parameter integer LEAK_V = 14,
    parameter integer INIT_I = 0
) (
    input  wire                       clk,
    input  wire                       init,
    input  wire [  LANES*2*ERR_W-1:0] dd_err,
    input  wire [  LANES*2*ERR_W-1:0] blind_err,
    input  wire                       err_dd,
    input  wire [  LANES*2*SMP_W-1:0] win,
    input  wire [LANES*(SMP_W+1)-1:0] win_nq,
    input  wire                       track,
    input  wire                       update,
    input  wire                       update_dd,
    input  wire                       second_order,
    input  wire                       load,
    input  wire [          2*M_W-1:0] load_value,
    input  wire [          2*M_W-1:0] load_velocity,
    output wire [          2*M_W-1:0] master,
    output wire [          2*M_W-1:0] velocity,
    output wire [        2*TAP_W-1:0] tap
);

  reg [LANES*2*ERR_W-1:0] dd_err_reg;
  reg [LANES*2*ERR_W-1:0] blind_err_reg;
  reg err_dd_reg;
  reg [LANES*2*SMP_W-1:0] win_reg;
  reg [LANES*(SMP_W+1)-1:0] win_nq_reg;
  reg update_dd_reg;

  always @(posedge clk) begin
    dd_err_reg <= dd_err;
    blind_err_reg <= blind_err;
    err_dd_reg <= err_dd;
    win_reg <= win;
    win_nq_reg <= win_nq;
    update_dd_reg <= update_dd;
  end

  dvk_mup_tap #(
      .LANES    (LANES),
      .ERR_W    (ERR_W),
      .SMP_W    (SMP_W),
      .M_W      (M_W),
      .TAP_W    (TAP_W),
      .GRAD_W   (GRAD_W),
      .SHIFT_CMA(SHIFT_CMA),
      .SHIFT_DD (SHIFT_DD),
      .LEAK     (LEAK),
      .SHIFT_V  (SHIFT_V),
      .LEAK_V   (LEAK_V),
      .INIT_I   (INIT_I)
  ) u_tap (
      .clk          (clk),
      .init         (init),
      .track        (track),
      .err          (err_dd_reg ? dd_err_reg : blind_err_reg),
      .win          (win_reg),
      .win_nq       (win_nq_reg),
      .update       (update),
      .update_dd    (update_dd_reg),
      .second_order (second_order),
      .load         (load),
      .load_value   (load_value),
      .load_velocity(load_velocity),
      .master       (master),
      .velocity     (velocity),
      .tap          (tap)
  );

endmodule
