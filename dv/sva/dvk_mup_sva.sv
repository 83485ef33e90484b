// Bound checker for dvk_mup: pairing by beat number, tap strobe, restart, tracking enable
module dvk_mup_sva #(
    parameter integer TAP_BUS_W = 1440
) (
    input wire clk,
    input wire rst_n,
    input wire acq_restart,
    input wire [3:0] seq_state,
    input wire [1:0] cfg_mod,
    input wire s_sym_valid,
    input wire [12:0] s_sym_beat,
    input wire s_sym_suspect,
    input wire s_win_valid,
    input wire [12:0] s_win_beat,
    input wire s_dec_valid,
    input wire [12:0] s_dec_beat,
    input wire m_tap_valid,
    input wire [TAP_BUS_W-1:0] m_tap_data,
    input wire [2:0] m_tap_offset,
    input wire read_valid,
    input wire read_dd,
    input wire [15:0] drop_count,
    input wire eq_conv,
    input wire cfg_recentre_en,
    input wire cfg_reseed_en,
    input wire cfg_track_en,
    input wire track,
    input wire tap_limit,
    input wire reseed_event,
    input wire shift_down,
    input wire shift_up,
    input wire reseed_load,
    input wire [2:0] offset_now
);

  // From power-up the unit's state is random until it has applied reset, at
  // the edge after the first edge with rst_n low, so the checks start after it.
  reg reset_seen = 1'b0;
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (reset_seen) reset_applied <= 1'b1;
  end

  localparam integer DEPTH = 32;
  localparam [3:0] ST_EQ_DD = 4'd8;
  localparam [3:0] ST_LOCKED = 4'd9;
  localparam [3:0] ST_SIGNAL = 4'd1;
  localparam [3:0] ST_EQ_RDE = 4'd6;
  localparam [3:0] ST_FRAME = 4'd7;

  reg rst_n_q = 1'b0;
  always @(posedge clk) rst_n_q <= rst_n;

  // the first clock of SIGNAL restarts the unit as acq_restart does
  reg [3:0] state_q = 4'd0;
  always @(posedge clk) state_q <= seq_state;
  wire restart = acq_restart || (seq_state == ST_SIGNAL && state_q != ST_SIGNAL);
  wire clear = !rst_n_q || restart;

  // shadow of the beat store
  reg [12:0] shadow_beat[0:DEPTH-1];
  reg [DEPTH-1:0] shadow_valid;
  reg [DEPTH-1:0] shadow_suspect;
  always @(posedge clk) begin
    if (clear) begin
      shadow_valid <= '0;
    end else if (s_sym_valid && s_win_valid) begin
      shadow_valid[s_sym_beat%DEPTH]   <= 1'b1;
      shadow_beat[s_sym_beat%DEPTH]    <= s_sym_beat;
      shadow_suspect[s_sym_beat%DEPTH] <= s_sym_suspect;
    end
  end

  wire dd_state = (seq_state == ST_EQ_DD) || (seq_state == ST_LOCKED);
  wire dd_accept = s_dec_valid && dd_state && !clear;
  wire stored = shadow_valid[s_dec_beat%DEPTH] && (shadow_beat[s_dec_beat%DEPTH] == s_dec_beat);
  wire stored_suspect = stored && shadow_suspect[s_dec_beat%DEPTH];

  p_window_with_symbols :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q)
    s_sym_valid |-> s_win_valid && s_win_beat == s_sym_beat);

  // V acts only in RDE and DD with TRACK_EN set, so never in hold or CMA
  wire rde_state = (seq_state == ST_EQ_RDE || seq_state == ST_FRAME) && (cfg_mod == 2'd1 || cfg_mod == 2'd2);

  p_track_rde_dd :
  assert property (@(posedge clk) disable iff (!reset_applied)
      track == ((rde_state || dd_state) && cfg_track_en));

  p_dd_used :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q)
    dd_accept && stored && !stored_suspect |=> read_valid && read_dd);

  // a suspect beat's decision makes no update
  p_dd_suspect_unused :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q)
    dd_accept && stored_suspect |=> !read_valid);

  p_dd_dropped :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) dd_accept && !stored |=> !read_valid);

  p_dd_only_matching :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) ##1 (read_valid && read_dd) |-> $past(
      dd_accept && stored && !stored_suspect
  ));

  p_drop_counted :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q)
    dd_accept && !stored && drop_count != 16'hffff |=> drop_count == $past(
      drop_count
  ) + 16'd1);

  p_taps_move_with_strobe :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) ##1 !m_tap_valid |-> $stable(
      m_tap_data
  ));

  p_init_strobe :
  assert property (@(posedge clk) disable iff (!reset_applied) clear |=> m_tap_valid);

  // the flag drops in the clock after a new state is seen
  p_conv_clear_on_state :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) ##1 (seq_state != $past(
      seq_state
  )) |=> !eq_conv);

  p_conv_low_after_clear :
  assert property (@(posedge clk) disable iff (!reset_applied) clear |=> !eq_conv);

  // recentering and re-seed
  reg recentre_seen = 1'b0;
  always @(posedge clk) begin
    if (clear) recentre_seen <= 1'b0;
    else if (cfg_recentre_en) recentre_seen <= 1'b1;
  end

  p_offset_range :
  assert property (@(posedge clk) disable iff (!reset_applied) $signed(
      m_tap_offset
  ) >= -3'sd2 && $signed(
      m_tap_offset
  ) <= 3'sd2);

  p_offset_with_strobe :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q) ##1 !m_tap_valid |->
      $stable(
      m_tap_offset
  ));

  p_offset_zero_without_recentre :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      !recentre_seen && !cfg_recentre_en |-> m_tap_offset == 3'd0);

  // A low RECENTRE_EN clears tap_limit at the end of the clock, so the flag may still be high in
  // the first clock after a COMMIT or ACQ_START that clears the bit.
  p_limit_needs_recentre :
  assert property (@(posedge clk) disable iff (!reset_applied) !cfg_recentre_en |=> !tap_limit);

  // A re-seed that starts in clock V runs to its load whatever RESEED_EN does later, and its event
  // is high in V + 6, so the enable is checked where the re-seed started.
  p_reseed_needs_enable :
  assert property (@(posedge clk) disable iff (!reset_applied) reseed_event |-> $past(
      cfg_reseed_en, 6
  ));

  p_reseed_pulse :
  assert property (@(posedge clk) disable iff (!reset_applied) reseed_event |=> !reseed_event);

  p_reseed_strobe :
  assert property (@(posedge clk) disable iff (!reset_applied || clear) reseed_event |=> m_tap_valid);

  // taps and offset move together
  // A shift at the end of clock X reaches the port in X + 2, and the rounded taps on the port in
  // X + 1 are those of the master taps it moved, so the new set is the previous bus moved by two.
  localparam integer NTAP = 15;
  localparam integer PART_W = TAP_BUS_W / (4 * NTAP * 2);
  localparam integer WORD_W = 2 * PART_W;

  reg clear_q = 1'b1;
  reg [TAP_BUS_W-1:0] tap_data_q;
  reg [2:0] tap_offset_q;
  reg [1:0] down_line = 2'd0;
  reg [1:0] up_line = 2'd0;
  reg [1:0] reseed_line = 2'd0;
  always @(posedge clk) begin
    clear_q <= clear;
    tap_data_q <= m_tap_data;
    tap_offset_q <= m_tap_offset;
    down_line <= clear ? 2'd0 : {down_line[0], shift_down};
    up_line <= clear ? 2'd0 : {up_line[0], shift_up};
    reseed_line <= clear ? 2'd0 : {reseed_line[0], reseed_load};
  end

  // The earliest fresh update after a restart in t is a decision of t+2 on the beat of t+1, in t+10, so
  // until then only the start taps of a later restart or reset may strobe, in the clock after it.
  p_restart_no_stale_update :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_n_q)
    restart |=> m_tap_valid ##1 (!m_tap_valid || clear_q) [* 8]);

  reg [TAP_BUS_W-1:0] moved_down;
  reg [TAP_BUS_W-1:0] moved_up;
  integer f;
  integer k;
  always @(*) begin
    for (f = 0; f < 4; f = f + 1) begin
      for (k = 0; k < NTAP; k = k + 1) begin
        moved_down[(f*NTAP+k)*WORD_W+:WORD_W] = (k + 2 < NTAP) ? tap_data_q[(f*NTAP+k+2)*WORD_W+:WORD_W] : '0;
        moved_up[(f*NTAP+k)*WORD_W+:WORD_W] = (k >= 2) ? tap_data_q[(f*NTAP+k-2)*WORD_W+:WORD_W] : '0;
      end
    end
  end

  wire signed [3:0] offset_step = $signed(
      {m_tap_offset[2], m_tap_offset}
  ) - $signed(
      {tap_offset_q[2], tap_offset_q}
  );

  p_offset_moves_taps :
  assert property (@(posedge clk) disable iff (!reset_applied)
      !clear_q && m_tap_offset != tap_offset_q |-> m_tap_valid &&
      ((offset_step == 4'sd1 && m_tap_data == moved_down) || (offset_step == -4'sd1 && m_tap_data == moved_up)));

  p_shift_down_moves_offset :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      down_line[1] |-> m_tap_valid && offset_step == 4'sd1);

  p_shift_up_moves_offset :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      up_line[1] |-> m_tap_valid && offset_step == -4'sd1);

  p_reseed_keeps_offset :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      reseed_line[1] |-> m_tap_valid && offset_step == 4'sd0);

  p_one_event :
  assert property (@(posedge clk) disable iff (!reset_applied)
      !(shift_down && shift_up) && !((shift_down || shift_up) && reseed_load));

  p_offset_state_range :
  assert property (@(posedge clk) disable iff (!reset_applied) $signed(
      offset_now
  ) >= -3'sd2 && $signed(
      offset_now
  ) <= 3'sd2);

  // the re-seed and recentering both ways
  c_reseed :
  cover property (@(posedge clk) disable iff (!reset_applied || !rst_n) reseed_event);
  c_recentre_up :
  cover property (@(posedge clk) disable iff (!reset_applied || !rst_n) shift_up);
  c_recentre_down :
  cover property (@(posedge clk) disable iff (!reset_applied || !rst_n) shift_down);

  // a DD decision for a suspect beat
  c_dd_suspect :
  cover property (@(posedge clk) disable iff (!reset_applied || !rst_n) dd_accept && stored_suspect);

endmodule

bind dvk_mup dvk_mup_sva #(
    .TAP_BUS_W(4 * 15 * 2 * 12)
) u_mup_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .acq_restart    (acq_restart),
    .seq_state      (seq_state),
    .cfg_mod        (cfg_mod),
    .s_sym_valid    (s_sym_valid),
    .s_sym_beat     (s_sym_beat),
    .s_sym_suspect  (s_sym_suspect),
    .s_win_valid    (s_win_valid),
    .s_win_beat     (s_win_beat),
    .s_dec_valid    (s_dec_valid),
    .s_dec_beat     (s_dec_beat),
    .m_tap_valid    (m_tap_valid),
    .m_tap_data     (m_tap_data),
    .m_tap_offset   (m_tap_offset),
    .read_valid     (read_valid_reg),
    .read_dd        (read_dd_reg),
    .drop_count     (dec_drop_reg),
    .eq_conv        (eq_conv),
    .cfg_recentre_en(cfg_recentre_en),
    .cfg_reseed_en  (cfg_reseed_en),
    .cfg_track_en   (cfg_track_en),
    .track          (track),
    .tap_limit      (tap_limit),
    .reseed_event   (reseed_event),
    .shift_down     (shift_down),
    .shift_up       (shift_up),
    .reseed_load    (reseed_load),
    .offset_now     (offset_now)
);
