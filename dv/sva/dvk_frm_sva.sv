// Stream and erasure rules of the frame unit
module dvk_frm_sva #(
    parameter integer SPC    = 8,
    parameter integer CHECKS = 0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_sym_valid,
    input wire             m_frm_valid,
    input wire [2*SPC-1:0] m_frm_erase,
    input wire [2*SPC-1:0] m_frm_known,
    input wire             m_frm_start,
    input wire             m_fcorr_valid,
    input wire             frm_sync,
    input wire             frm_loss,
    input wire [      1:0] frm_slip,
    input wire             align_valid,
    input wire [2*SPC-1:0] align_suspect,
    input wire [2*SPC-1:0] align_erase,
    input wire             cfg_sync,
    input wire             cfg_swap,
    input wire [      1:0] cfg_conj,
    input wire [      3:0] cfg_rot
);

  // From power-up the unit's state is random until it has applied reset, at
  // the edge after the first edge with rst_n low, so the checks start after it.
  reg reset_seen = 1'b0;
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (reset_seen) reset_applied <= 1'b1;
  end

  // the hold of the checks adds 10 clocks, and its first beats leave only
  // once it has filled
  localparam integer LATENCY = (CHECKS != 0) ? 21 : 11;
  localparam integer SYNC_TO_OUTPUT = (CHECKS != 0) ? 13 : 3;

  reg rst_n_seen = 1'b0;

  always @(posedge clk) begin
    rst_n_seen <= rst_n;
  end

  // valid rules
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> ##2 !m_frm_valid);

  generate
    if (CHECKS == 0) begin : g_direct
      a_valid_follows :
      assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
          s_sym_valid |-> ##LATENCY m_frm_valid);

      a_no_slip :
      assert property (@(posedge clk) disable iff (!reset_applied) frm_slip == 2'b00);

      a_unsynced_erased :
      assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
          !frm_sync ##SYNC_TO_OUTPUT m_frm_valid |-> (&m_frm_erase) && (m_frm_known == '0) && !m_frm_start);
    end else begin : g_held
      // a held beat keeps its known flags, but its release needs sync
      a_unsynced_erased :
      assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
          !frm_sync ##SYNC_TO_OUTPUT m_frm_valid |-> (&m_frm_erase));
    end
  endgenerate

  a_idle_follows :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n || !rst_n_seen)
      !s_sym_valid |-> ##LATENCY !m_frm_valid);

  a_start_on_beat :
  assert property (@(posedge clk) disable iff (!reset_applied) m_frm_start |-> m_frm_valid);

  a_fcorr_pulse :
  assert property (@(posedge clk) disable iff (!reset_applied) m_fcorr_valid |=> !m_fcorr_valid);

  a_loss_pulse :
  assert property (@(posedge clk) disable iff (!reset_applied) frm_loss |=> !frm_loss);

  // suspect symbols after the lane rotation leave erased
  genvar k;
  generate
    for (k = 0; k < 2 * SPC; k = k + 1) begin : g_sym
      a_suspect_erased :
      assert property (@(posedge clk) disable iff (!reset_applied) align_valid && align_suspect[k] |=> align_erase[k]);
    end
  endgenerate

  // cover points of the resolved frame: swap, conjugation, quadrant, slips
  c_sync_straight :
  cover property (@(posedge clk) disable iff (!reset_applied) cfg_sync && !cfg_swap);
  c_sync_swap :
  cover property (@(posedge clk) disable iff (!reset_applied) cfg_sync && cfg_swap);
  c_sync_conj_x :
  cover property (@(posedge clk) disable iff (!reset_applied) cfg_sync && cfg_conj[0]);
  c_sync_conj_y :
  cover property (@(posedge clk) disable iff (!reset_applied) cfg_sync && cfg_conj[1]);
  c_sync_quadrant_0 :
  cover property (@(posedge clk) disable iff (!reset_applied)
      cfg_sync && (cfg_rot[1:0] == 2'd0 || cfg_rot[3:2] == 2'd0));
  c_sync_quadrant_1 :
  cover property (@(posedge clk) disable iff (!reset_applied)
      cfg_sync && (cfg_rot[1:0] == 2'd1 || cfg_rot[3:2] == 2'd1));
  c_sync_quadrant_2 :
  cover property (@(posedge clk) disable iff (!reset_applied)
      cfg_sync && (cfg_rot[1:0] == 2'd2 || cfg_rot[3:2] == 2'd2));
  c_sync_quadrant_3 :
  cover property (@(posedge clk) disable iff (!reset_applied)
      cfg_sync && (cfg_rot[1:0] == 2'd3 || cfg_rot[3:2] == 2'd3));
  c_slip_x :
  cover property (@(posedge clk) disable iff (!reset_applied) frm_slip[0]);
  c_slip_y :
  cover property (@(posedge clk) disable iff (!reset_applied) frm_slip[1]);

endmodule

bind dvk_frm dvk_frm_sva #(
    .SPC   (SPC),
    .CHECKS(CHECKS)
) u_dvk_frm_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_sym_valid  (s_sym_valid),
    .m_frm_valid  (m_frm_valid),
    .m_frm_erase  (m_frm_erase),
    .m_frm_known  (m_frm_known),
    .m_frm_start  (m_frm_start),
    .m_fcorr_valid(m_fcorr_valid),
    .frm_sync     (frm_sync),
    .frm_loss     (frm_loss),
    .frm_slip     (frm_slip),
    .align_valid  (u_align.valid2_reg),
    .align_suspect(u_align.suspect2_reg),
    .align_erase  (u_align.m_erase),
    .cfg_sync     (cfg_sync_reg),
    .cfg_swap     (cfg_swap_reg),
    .cfg_conj     (cfg_conj_reg),
    .cfg_rot      (cfg_rot_reg)
);
