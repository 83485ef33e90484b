// Master tap M and velocity V of one complex tap. An applied update adds the
// shifted gradient and takes off the leakage. A second-order update (an RDE or
// DD update in a clock of its own algorithm, with tracking on) also adds V,
// rounded to M's LSB, and moves V by its own gradient step and leak. V is held
// at zero whenever tracking is off, so CMA stays first order.
module dvk_mup_tap_step #(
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
    input  wire                clk,
    input  wire [2*GRAD_W-1:0] grad,
    input  wire                init,
    input  wire                track,
    input  wire                update,
    input  wire                update_dd,
    input  wire                second_order,
    input  wire                load,
    input  wire [   2*M_W-1:0] load_value,
    input  wire [   2*M_W-1:0] load_velocity,
    output wire [   2*M_W-1:0] master,
    output wire [   2*M_W-1:0] velocity
);

  localparam integer SUM_W = GRAD_W + 1;
  localparam integer V_FRAC = 8;
  localparam [TAP_W-1:0] INIT_T = INIT_I[TAP_W-1:0];
  localparam [M_W-1:0] INIT_M = {INIT_T, {(M_W - TAP_W) {1'b0}}};

  wire velocity_on = second_order && track;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [GRAD_W-1:0] g = grad[part*GRAD_W+:GRAD_W];
      reg signed [M_W-1:0] m_reg;
      reg signed [M_W-1:0] v_reg;

      // M + (G >>> sigma) + round(V / 256) - (M >>> 16)
      wire signed [GRAD_W-1:0] step = update_dd ? (g >>> SHIFT_DD) : (g >>> SHIFT_CMA);
      wire signed [SUM_W-1:0] m_ext = {{(SUM_W - M_W) {m_reg[M_W-1]}}, m_reg};
      wire signed [SUM_W-1:0] step_ext = {step[GRAD_W-1], step};
      wire signed [SUM_W-1:0] rise = velocity_on ? {{(SUM_W - M_W + V_FRAC) {v_reg[M_W-1]}}, v_reg[M_W-1:V_FRAC]} : {SUM_W{1'b0}};
      wire signed [SUM_W-1:0] rise_round = {{(SUM_W - 1) {1'b0}}, velocity_on & v_reg[V_FRAC-1]};
      wire signed [SUM_W-1:0] m_sum = m_ext + step_ext + rise + rise_round - (m_ext >>> LEAK);

      // V + round(G / 2^s_V) - (V >>> l_V), s_V one more for RDE as sigma is
      wire signed [SUM_W-1:0] v_ext = {{(SUM_W - M_W) {v_reg[M_W-1]}}, v_reg};
      wire signed [SUM_W-1:0] push = update_dd ? {{(SHIFT_V + 1) {g[GRAD_W-1]}}, g[GRAD_W-1:SHIFT_V]} :
          {{(SHIFT_V + 2) {g[GRAD_W-1]}}, g[GRAD_W-1:SHIFT_V+1]};
      wire push_bit = update_dd ? g[SHIFT_V-1] : g[SHIFT_V];
      wire signed [SUM_W-1:0] push_round = {{(SUM_W - 1) {1'b0}}, push_bit};
      wire signed [SUM_W-1:0] v_sum = v_ext + push + push_round - (v_ext >>> LEAK_V);

      wire [M_W-1:0] m_sat;
      wire [M_W-1:0] v_sat;

      dvk_sat #(
          .IN_W (SUM_W),
          .OUT_W(M_W)
      ) u_sat_m (
          .din (m_sum),
          .dout(m_sat)
      );

      dvk_sat #(
          .IN_W (SUM_W),
          .OUT_W(M_W)
      ) u_sat_v (
          .din (v_sum),
          .dout(v_sat)
      );

      always @(posedge clk) begin
        if (init) begin
          m_reg <= (part == 0) ? INIT_M : {M_W{1'b0}};
        end else if (load) begin
          m_reg <= load_value[part*M_W+:M_W];
        end else if (update) begin
          m_reg <= m_sat;
        end
      end

      // clearing wins over a shift or re-seed load outside RDE and DD
      always @(posedge clk) begin
        if (init || !track) begin
          v_reg <= {M_W{1'b0}};
        end else if (load) begin
          v_reg <= load_velocity[part*M_W+:M_W];
        end else if (update && second_order) begin
          v_reg <= v_sat;
        end
      end

      assign master[part*M_W+:M_W]   = m_reg;
      assign velocity[part*M_W+:M_W] = v_reg;
    end
  endgenerate

endmodule
