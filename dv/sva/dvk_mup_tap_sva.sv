// Bound checker for dvk_mup_tap_step: the velocity V of one tap
module dvk_mup_tap_sva #(
    parameter integer M_W = 24,
    parameter integer GRAD_W = 28,
    parameter integer SHIFT_V = 3,
    parameter integer LEAK_V = 14
) (
    input wire clk,
    input wire init,
    input wire track,
    input wire update,
    input wire update_dd,
    input wire second_order,
    input wire load,
    input wire [2*GRAD_W-1:0] grad,
    input wire [2*M_W-1:0] velocity
);

  // The registers are random until the first init, so the checks start after it.
  reg init_seen = 1'b0;
  always @(posedge clk) begin
    if (init) init_seen <= 1'b1;
  end

  localparam longint V_MAX = (64'sd1 <<< (M_W - 1)) - 1;
  localparam longint V_MIN = -(64'sd1 <<< (M_W - 1));

  // V after a second-order update, from the rule with wide integers and a clamp
  function automatic longint velocity_next(input longint v, input longint g, input integer shift);
    longint sum;
    begin
      sum = v + ((g + (64'sd1 <<< (shift - 1))) >>> shift) - (v >>> LEAK_V);
      velocity_next = (sum > V_MAX) ? V_MAX : ((sum < V_MIN) ? V_MIN : sum);
    end
  endfunction

  wire signed [M_W-1:0] v_i = velocity[M_W-1:0];
  wire signed [M_W-1:0] v_q = velocity[2*M_W-1:M_W];
  wire signed [GRAD_W-1:0] g_i = grad[GRAD_W-1:0];
  wire signed [GRAD_W-1:0] g_q = grad[2*GRAD_W-1:GRAD_W];
  wire stepped = track && !init && !load && update && second_order;
  // s_V of an RDE update is one more, as its sigma is
  wire [7:0] shift_v = update_dd ? 8'(SHIFT_V) : 8'(SHIFT_V + 1);

  longint expect_i;
  longint expect_q;
  always @(posedge clk) begin
    expect_i <= velocity_next(longint'(v_i), longint'(g_i), int'(shift_v));
    expect_q <= velocity_next(longint'(v_q), longint'(g_q), int'(shift_v));
  end

  p_velocity_restart :
  assert property (@(posedge clk) init |=> velocity == '0);

  // outside RDE and DD or with TRACK_EN low the loop is first order
  p_velocity_off :
  assert property (@(posedge clk) disable iff (!init_seen) !track |=> velocity == '0);

  p_velocity_held :
  assert property (@(posedge clk) disable iff (!init_seen)
      track && !init && !load && !(update && second_order) |=> $stable(
      velocity
  ));

  p_velocity_saturates :
  assert property (@(posedge clk) disable iff (!init_seen)
      stepped |=> longint'(v_i) == expect_i && longint'(v_q) == expect_q);

  c_velocity_active :
  cover property (@(posedge clk) disable iff (!init_seen) track && velocity != '0);

  c_velocity_moved :
  cover property (@(posedge clk) disable iff (!init_seen) track && load && velocity != '0);

endmodule

bind dvk_mup_tap_step dvk_mup_tap_sva #(
    .M_W    (M_W),
    .GRAD_W (GRAD_W),
    .SHIFT_V(SHIFT_V),
    .LEAK_V (LEAK_V)
) u_tap_sva (
    .clk         (clk),
    .init        (init),
    .track       (track),
    .update      (update),
    .update_dd   (update_dd),
    .second_order(second_order),
    .load        (load),
    .grad        (grad),
    .velocity    (velocity)
);
