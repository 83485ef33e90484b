// Stream and erasure rules of the DMP output
module dvk_dmp_sva #(
    parameter integer SPC = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              acq_restart,
    input wire              force_erase,
    input wire              mod_16,
    input wire              mod_64,
    input wire              s_frm_valid,
    input wire [ 2*SPC-1:0] s_frm_erase,
    input wire [ 2*SPC-1:0] s_frm_known,
    input wire              m_axis_tvalid,
    input wire [SPC*60-1:0] m_axis_tdata,
    input wire [   2*SPC:0] m_axis_tuser,
    input wire              mon_valid,
    input wire [      31:0] mon_sig_pow,
    input wire [      31:0] mon_noise_var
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
  localparam integer LLR_W = 5;
  localparam integer LLR_CAP = 7;

  // LLR slots in use, from the modulation the pack stage saw
  reg [2:0] used_slots = 3'd2;

  always @(posedge clk) begin
    used_slots <= mod_64 ? 3'd6 : (mod_16 ? 3'd4 : 3'd2);
  end

  function automatic bit any_zero(input logic [SYM_LLR_W-1:0] llrs, input logic [2:0] slots);
    any_zero = 1'b0;
    for (int slot = 0; slot < 6; slot++) begin
      if (slot < slots && llrs[slot*LLR_W+:LLR_W] == '0) any_zero = 1'b1;
    end
  endfunction

  // Every bit other than the sign is 0 on a corner, so a known symbol's LLR
  // there is either positive or held by the cap.
  function automatic bit corner_held(input logic [SYM_LLR_W-1:0] llrs, input logic [2:0] slots);
    int bits = slots / 2;
    corner_held = 1'b1;
    for (int slot = 0; slot < 6; slot++) begin
      if (slot < slots && slot % bits != 0 && $signed(llrs[slot*LLR_W+:LLR_W]) < -LLR_CAP)
        corner_held = 1'b0;
    end
  endfunction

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

  // the monitor words change three clocks ahead of their pulse, or after a restart
  reg [63:0] mon_words_reg = '0;
  reg restart_reg = 1'b0;

  always @(posedge clk) begin
    mon_words_reg <= {mon_sig_pow, mon_noise_var};
    restart_reg   <= acq_restart;
  end

  wire mon_words_moved = ({mon_sig_pow, mon_noise_var} != mon_words_reg) && !restart_reg;

  a_mon_words_ahead :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
      mon_words_moved |-> ##3 mon_valid);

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

      // 0 is left for an erasure
      wire llr_zero = any_zero(m_axis_tdata[k*SYM_LLR_W+:SYM_LLR_W], used_slots);

      a_unerased_nonzero :
      assert property (@(posedge clk) disable iff (!reset_applied)
          m_axis_tvalid && !m_axis_tuser[1+k] |-> !llr_zero);

      // Called outside the property, because with line coverage on Verilator
      // treats a function call inside it as a side effect.
      wire corner_ok = corner_held(m_axis_tdata[k*SYM_LLR_W+:SYM_LLR_W], used_slots);

      a_known_corner_held :
      assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
          s_frm_valid && s_frm_known[k] |-> ##LATENCY (m_axis_tuser[1+k] || corner_ok));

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
    .acq_restart  (acq_restart),
    .force_erase  (force_erase),
    .mod_16       (mod_16_reg),
    .mod_64       (mod_64_reg),
    .s_frm_valid  (s_frm_valid),
    .s_frm_erase  (s_frm_erase),
    .s_frm_known  (s_frm_known),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .mon_valid    (mon_valid),
    .mon_sig_pow  (mon_sig_pow),
    .mon_noise_var(mon_noise_var)
);
