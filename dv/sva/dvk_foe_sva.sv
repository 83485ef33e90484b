// Stream rules of dvk_foe, bound into the unit
module dvk_foe_sva #(
    parameter integer SPC = 8
) (
    input wire clk,
    input wire rst_n,
    input wire acq_restart,
    input wire [3:0] seq_state,
    input wire s_sym_valid,
    input wire [12:0] s_sym_beat,
    input wire m_sym_valid,
    input wire [12:0] m_sym_beat,
    input wire fo_done
);

  // From power-up the unit's state is random until it has applied reset, at
  // the edge after the first edge with rst_n low, so the checks start after it.
  reg reset_seen = 1'b0;
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (reset_seen) reset_applied <= 1'b1;
  end

  localparam integer BEATS = 8192 / SPC;
  localparam [3:0] ST_FO_COARSE = 4'd5;

  reg rst_q;
  reg sym_seen;
  reg [12:0] sym_last;
  wire clear = !rst_q || acq_restart;

  function automatic [12:0] next_beat(input [12:0] beat);
    next_beat = (beat == BEATS - 1) ? 13'd0 : beat + 13'd1;
  endfunction

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (clear) begin
      sym_seen <= 1'b0;
    end else if (m_sym_valid) begin
      sym_seen <= 1'b1;
      sym_last <= m_sym_beat;
    end
  end

  // fixed latency of two clocks, in both directions
  a_latency :
  assert property (@(posedge clk) disable iff (!reset_applied || clear) s_sym_valid |-> ##2 m_sym_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!reset_applied || clear) !s_sym_valid |-> ##2 !m_sym_valid);
  a_beat_kept :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      s_sym_valid ##2 m_sym_valid |-> (m_sym_beat == $past(
      s_sym_beat, 2
  )));

  // nothing valid right after reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> ##2 !m_sym_valid);

  // output beat numbers are continuous
  a_sym_next :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      (m_sym_valid && sym_seen) |-> (m_sym_beat == next_beat(
      sym_last
  )));

  // fo_done only while the sequencer waits in FO_COARSE
  a_done_state :
  assert property (@(posedge clk) disable iff (!reset_applied || clear) fo_done |-> ($past(
      seq_state
  ) == ST_FO_COARSE));

endmodule
