// Bound checker for dvk_meq: stream valid rules, beat numbers, history-valid
module dvk_meq_sva #(
    parameter integer SPC = 8
) (
    input wire clk,
    input wire rst_n,
    input wire acq_restart,
    input wire s_pair_valid,
    input wire s_pair_suspect,
    input wire m_sym_valid,
    input wire [12:0] m_sym_beat,
    input wire m_sym_suspect,
    input wire m_win_valid,
    input wire [2:0] m_win_offset,
    input wire [12:0] m_win_beat,
    input wire s_tap_valid,
    input wire [4*15*2*12-1:0] s_tap_data,
    input wire [2:0] s_tap_offset,
    input wire [2:0] offset_reg,
    input wire [4*15*2*12-1:0] tap_reg
);

  // From power-up the unit's state is random until it has applied reset, at
  // the edge after the first edge with rst_n low, so the checks start after it.
  reg reset_seen = 1'b0;
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (reset_seen) reset_applied <= 1'b1;
  end

  localparam integer HIST_BEATS = (23 + 2 * SPC - 1) / (2 * SPC);
  localparam integer BEAT_MOD = 8192 / SPC;
  localparam integer LATENCY = 7;

  reg rst_n_q = 1'b0;
  always @(posedge clk) rst_n_q <= rst_n;
  wire clear = !rst_n_q || acq_restart;

  // expected output valid and suspect, from the input side
  integer fill;
  reg [HIST_BEATS-1:0] sus_window;
  reg [LATENCY-1:0] valid_line;
  reg [LATENCY-1:0] sus_line;
  wire accept = s_pair_valid && !clear && (fill >= HIST_BEATS);
  wire sus_now = s_pair_suspect || (|sus_window);

  always @(posedge clk) begin
    if (clear) begin
      fill <= 0;
      sus_window <= '0;
      valid_line <= '0;
    end else begin
      if (s_pair_valid && fill < HIST_BEATS) fill <= fill + 1;
      if (s_pair_valid) sus_window <= {sus_window, s_pair_suspect};
      valid_line <= {valid_line, accept};
    end
    sus_line <= {sus_line, sus_now};
  end

  // beat numbering
  reg seen;
  reg [12:0] last_beat;
  always @(posedge clk) begin
    if (clear) begin
      seen <= 1'b0;
    end else if (m_sym_valid) begin
      seen <= 1'b1;
      last_beat <= m_sym_beat;
    end
  end

  p_win_valid :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) m_win_valid == m_sym_valid);

  p_win_beat :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) m_sym_valid |-> m_win_beat == m_sym_beat);

  p_valid_rule :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) m_sym_valid == valid_line[LATENCY-1]);

  p_suspect_window :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q)
    m_sym_valid |-> m_sym_suspect == sus_line[LATENCY-1]);

  p_first_beat :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) m_sym_valid && !seen |-> m_sym_beat == 0);

  p_next_beat :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q)
    m_sym_valid && seen |-> m_sym_beat == (last_beat + 1) % BEAT_MOD);

  p_restart_quiet :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) acq_restart |=> !m_sym_valid [* 8]);

  p_win_offset_range :
  assert property (@(posedge clk) disable iff (!reset_applied) m_win_valid |-> $signed(
      m_win_offset
  ) >= -3'sd2 && $signed(
      m_win_offset
  ) <= 3'sd2);

  // The tap set and the window offset load in one clock, so they change between the same two beats:
  // both registers always hold what came with the latest strobe, the offset clamped.
  reg [4*15*2*12-1:0] strobe_taps;
  reg signed [2:0] strobe_offset;
  wire signed [2:0] offset_in = $signed(s_tap_offset);
  always @(posedge clk) begin
    if (!rst_n_q) begin
      strobe_taps   <= '0;
      strobe_offset <= 3'sd0;
    end else if (s_tap_valid) begin
      strobe_taps   <= s_tap_data;
      strobe_offset <= (offset_in < -3'sd2) ? -3'sd2 : ((offset_in > 3'sd2) ? 3'sd2 : offset_in);
    end
  end

  p_offset_from_strobe :
  assert property (@(posedge clk) disable iff (!reset_applied) $signed(
      offset_reg
  ) == strobe_offset);

  p_taps_from_strobe :
  assert property (@(posedge clk) disable iff (!reset_applied) tap_reg == strobe_taps);

  p_offset_reg_range :
  assert property (@(posedge clk) disable iff (!reset_applied) $signed(
      offset_reg
  ) >= -3'sd2 && $signed(
      offset_reg
  ) <= 3'sd2);

endmodule

bind dvk_meq dvk_meq_sva #(
    .SPC(SPC)
) u_meq_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .acq_restart   (acq_restart),
    .s_pair_valid  (s_pair_valid),
    .s_pair_suspect(s_pair_suspect),
    .m_sym_valid   (m_sym_valid),
    .m_sym_beat    (m_sym_beat),
    .m_sym_suspect (m_sym_suspect),
    .m_win_valid   (m_win_valid),
    .m_win_offset  (m_win_offset),
    .m_win_beat    (m_win_beat),
    .s_tap_valid   (s_tap_valid),
    .s_tap_data    (s_tap_data),
    .s_tap_offset  (s_tap_offset),
    .offset_reg    (offset_reg),
    .tap_reg       (tap_reg)
);
