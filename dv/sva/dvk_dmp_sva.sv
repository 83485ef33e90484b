// Stream and erasure rules of the DMP output
module dvk_dmp_sva #(
    parameter integer SPC = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              force_erase,
    input wire              s_frm_valid,
    input wire [ 2*SPC-1:0] s_frm_erase,
    input wire              m_axis_tvalid,
    input wire [SPC*60-1:0] m_axis_tdata,
    input wire [   2*SPC:0] m_axis_tuser,
    input wire              mon_valid
);

  // From power-up the unit's state is random until it has applied reset, at
  // the edge after the first edge with rst_n low, so the checks start after it.
  reg reset_seen = 1'b0;
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (reset_seen) reset_applied <= 1'b1;
  end

  localparam integer LATENCY = 8;
  localparam integer SYM_LLR_W = 30;

  // reset seen by the unit's own register
  reg rst_n_seen = 1'b0;

  always @(posedge clk) begin
    rst_n_seen <= rst_n;
  end

  // valid rules
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> ##2 !m_axis_tvalid);

  a_valid_follows :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
      s_frm_valid |-> ##LATENCY m_axis_tvalid);

  a_idle_follows :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
      !s_frm_valid |-> ##LATENCY !m_axis_tvalid);

  a_mon_on_beat :
  assert property (@(posedge clk) disable iff (!reset_applied) mon_valid |-> m_axis_tvalid);

  a_mon_pulse :
  assert property (@(posedge clk) disable iff (!reset_applied) mon_valid |=> !mon_valid);

  // erasure rules
  a_force_erase :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
      s_frm_valid && force_erase |-> ##LATENCY (&m_axis_tuser[2*SPC:1]));

  genvar k;
  generate
    for (k = 0; k < 2 * SPC; k = k + 1) begin : g_sym
      a_erased_zero :
      assert property (@(posedge clk) disable iff (!reset_applied)
          m_axis_tvalid && m_axis_tuser[1+k] |-> m_axis_tdata[k*SYM_LLR_W+:SYM_LLR_W] == '0);

      a_erase_passes :
      assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
          s_frm_valid && s_frm_erase[k] |-> ##LATENCY m_axis_tuser[1+k]);
    end
  endgenerate

endmodule

bind dvk_dmp dvk_dmp_sva #(
    .SPC(SPC)
) u_dvk_dmp_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .force_erase  (force_erase),
    .s_frm_valid  (s_frm_valid),
    .s_frm_erase  (s_frm_erase),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .mon_valid    (mon_valid)
);
