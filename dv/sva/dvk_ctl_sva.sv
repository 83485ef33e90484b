// Bound checker of dvk_ctl: APB3 protocol, error transfers and sequencer rules
module dvk_ctl_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rst_reg,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic         pready,
    input logic         pslverr,
    input logic [  3:0] state,
    input logic [  3:0] cause,
    input logic         force_erase,
    input logic         acq_restart,
    input logic         acq_start,
    input logic         acq_stop,
    input logic         timeout_pending,
    input logic [ 19:0] dwell,
    input logic         los,
    input logic         gb_overflow,
    input logic         tim_loss,
    input logic         frm_loss,
    input logic         dq_ok,
    input logic         collapse,
    input logic         quality_fire,
    input logic [ 76:0] shadow,
    input logic [ 76:0] active,
    input logic [257:0] shadow_time,
    input logic [257:0] active_time,
    input logic [  8:0] commit_mode,
    input logic [ 11:0] int_status,
    input logic [ 11:0] int_enable,
    input logic [ 63:0] latched,
    input logic         enter,
    input logic [  3:0] state_next,
    input logic [  3:0] cause_next,
    input logic         own_move,
    input logic         action,
    input logic         error,
    input logic         aligned,
    input logic         hit_writable,
    input logic         hit_readonly,
    input logic         built_out,
    input logic         mod_bad,
    input logic         cd_mode_bad,
    input logic         skew_bad,
    input logic         acq_both,
    input logic         snap_busy,
    input logic [  7:0] hit,
    input logic         write_ok,
    input logic         read_ok,
    input logic         do_start,
    input logic         do_commit,
    input logic         do_latch,
    input logic         shadow_write,
    input logic [ 11:0] int_events,
    input logic [ 11:0] int_clear,
    input logic [  1:0] count_event,
    input logic [  4:0] err_events,
    input logic [ 63:0] live_set
);

  // From power-up the unit's state is random until it has applied reset, at
  // the first edge with its registered reset copy low, so the checks start
  // after that edge.
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_reg) reset_applied <= 1'b1;
  end

  localparam logic [3:0] IDLE = 4'd0;
  localparam logic [3:0] SIGNAL = 4'd1;
  localparam logic [3:0] CD_SCAN = 4'd2;
  localparam logic [3:0] TIMING = 4'd3;
  localparam logic [3:0] EQ_CMA = 4'd4;
  localparam logic [3:0] EQ_RDE = 4'd6;
  localparam logic [3:0] FRAME = 4'd7;
  localparam logic [3:0] EQ_DD = 4'd8;
  localparam logic [3:0] LOCKED = 4'd9;

  wire live = rst_n & rst_reg;
  wire override = acq_start | acq_stop;

  // APB3 protocol
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!reset_applied) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!reset_applied) pslverr |-> pready);

  a_setup_one_clock :
  assert property (@(posedge clk) disable iff (!reset_applied || !live) psel && !penable |=> psel && penable);

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!reset_applied || !live) psel && penable && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )));

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!reset_applied || !live) psel && penable && !pready |=> pready);

  a_ready_one_clock :
  assert property (@(posedge clk) disable iff (!reset_applied) pready |=> !pready);

  // an error transfer changes nothing
  a_error_keeps_shadow :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) pready && pslverr |-> shadow == $past(
      shadow
  ) && active == $past(
      active
  ) && int_enable == $past(
      int_enable
  ) && shadow_time == $past(
      shadow_time
  ) && active_time == $past(
      active_time
  ));

  a_error_keeps_interrupts :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) pready && pslverr |-> ($past(
      int_status
  ) & ~int_status) == 12'd0 && latched == $past(
      latched
  ));

  a_error_no_restart :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) pready && pslverr |-> !acq_restart);

  // sequencer
  a_legal_state :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) state <= LOCKED);

  a_erase_unless_locked :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) (state == LOCKED) == !force_erase);

  a_start :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) acq_start |=>
      state == SIGNAL && acq_restart && cause == 4'd0);

  a_stop :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) acq_stop |=> state == IDLE && cause == 4'd7);

  a_restart_only_on_start :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) !acq_start |=> !acq_restart);

  a_los_to_signal :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      !override && los && state >= CD_SCAN && state <= LOCKED |=> state == SIGNAL && cause == 4'd2);

  a_overflow_to_timing :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      !override && !los && gb_overflow && state >= EQ_CMA && state <= LOCKED |=>
      state == TIMING && cause == 4'd4);

  a_timing_loss_to_timing :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      !override && !los && tim_loss && state >= EQ_CMA && state <= LOCKED |=> state == TIMING);

  a_frame_loss_to_frame :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      !override && !los && !gb_overflow && !tim_loss && frm_loss && state >= EQ_DD |=>
      state == FRAME && cause == 4'd5);

  // decision quality: the entries into EQ_DD and LOCKED need a good measure,
  // and a collapse run falls back to EQ_RDE unless a loss or a write comes first
  a_quality_to_rde :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      !override && !los && !gb_overflow && !tim_loss && !frm_loss && collapse && state >= EQ_DD |=>
      state == EQ_RDE && cause == 4'd8);

  a_quality_only_from_collapse :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      quality_fire |-> collapse && state >= EQ_DD);

  a_quality_interrupt :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) quality_fire |=> int_status[11]);

  a_eq_dd_needs_quality :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      !override && state == FRAME && !dq_ok |=> state != EQ_DD);

  a_locked_needs_quality :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      !override && state == EQ_DD && !dq_ok |=> state != LOCKED);

  a_timeout_acts :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      timeout_pending && state >= SIGNAL && state <= EQ_DD |=> dwell == 20'd0);

  // TIMING lasts at least five clocks, so no lock flag left over from before
  // it (a fall-back from EQ_CMA or later) can advance it
  a_timing_hold :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      state == TIMING ##1 state == EQ_CMA |-> $past(
      dwell
  ) >= 20'd4);

  a_idle_holds :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) state == IDLE && !acq_start |=> state == IDLE);

  a_locked_from_eq_dd :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg)
      state != LOCKED ##1 state == LOCKED |-> $past(
      state
  ) == EQ_DD);

  // MODE, CD_CTRL and PA_LEN reach the units only through ACQ_START
  a_mode_only_on_start :
  assert property (@(posedge clk) disable iff (!reset_applied || !rst_reg) !acq_start |=> $stable(
      commit_mode
  ));

  // Cover points, read from the merged coverage database by make coverage.
  // The arcs are the state graph's, fall-backs included.
  wire cover_on = reset_applied & rst_reg;
  localparam logic [3:0] FO_COARSE = 4'd5;

  function automatic logic arc(input logic [3:0] from, input logic [3:0] to);
    arc = enter && state == from && state_next == to;
  endfunction

  // states
  c_state_idle :
  cover property (@(posedge clk) disable iff (!cover_on) state == IDLE);
  c_state_signal :
  cover property (@(posedge clk) disable iff (!cover_on) state == SIGNAL);
  c_state_cd_scan :
  cover property (@(posedge clk) disable iff (!cover_on) state == CD_SCAN);
  c_state_timing :
  cover property (@(posedge clk) disable iff (!cover_on) state == TIMING);
  c_state_eq_cma :
  cover property (@(posedge clk) disable iff (!cover_on) state == EQ_CMA);
  c_state_fo_coarse :
  cover property (@(posedge clk) disable iff (!cover_on) state == FO_COARSE);
  c_state_eq_rde :
  cover property (@(posedge clk) disable iff (!cover_on) state == EQ_RDE);
  c_state_frame :
  cover property (@(posedge clk) disable iff (!cover_on) state == FRAME);
  c_state_eq_dd :
  cover property (@(posedge clk) disable iff (!cover_on) state == EQ_DD);
  c_state_locked :
  cover property (@(posedge clk) disable iff (!cover_on) state == LOCKED);

  // forward arcs
  c_arc_idle_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(IDLE, SIGNAL));
  c_arc_signal_cd_scan :
  cover property (@(posedge clk) disable iff (!cover_on) arc(SIGNAL, CD_SCAN));
  c_arc_signal_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(SIGNAL, TIMING));
  c_arc_cd_scan_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(CD_SCAN, TIMING));
  c_arc_timing_eq_cma :
  cover property (@(posedge clk) disable iff (!cover_on) arc(TIMING, EQ_CMA));
  c_arc_eq_cma_fo_coarse :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_CMA, FO_COARSE));
  c_arc_fo_coarse_eq_rde :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FO_COARSE, EQ_RDE));
  c_arc_fo_coarse_frame :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FO_COARSE, FRAME));
  c_arc_eq_rde_frame :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_RDE, FRAME));
  c_arc_frame_eq_dd :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FRAME, EQ_DD));
  c_arc_eq_dd_locked :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_DD, LOCKED));

  // fall-back arcs
  c_arc_cd_scan_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(CD_SCAN, SIGNAL));
  c_arc_timing_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(TIMING, SIGNAL));
  c_arc_eq_cma_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_CMA, SIGNAL));
  c_arc_fo_coarse_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FO_COARSE, SIGNAL));
  c_arc_eq_rde_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_RDE, SIGNAL));
  c_arc_frame_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FRAME, SIGNAL));
  c_arc_eq_dd_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_DD, SIGNAL));
  c_arc_locked_signal :
  cover property (@(posedge clk) disable iff (!cover_on) arc(LOCKED, SIGNAL));
  c_arc_eq_cma_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_CMA, TIMING));
  c_arc_fo_coarse_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FO_COARSE, TIMING));
  c_arc_eq_rde_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_RDE, TIMING));
  c_arc_frame_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FRAME, TIMING));
  c_arc_eq_dd_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_DD, TIMING));
  c_arc_locked_timing :
  cover property (@(posedge clk) disable iff (!cover_on) arc(LOCKED, TIMING));
  c_arc_eq_dd_frame :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_DD, FRAME));
  c_arc_locked_frame :
  cover property (@(posedge clk) disable iff (!cover_on) arc(LOCKED, FRAME));
  c_arc_eq_dd_eq_rde :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_DD, EQ_RDE));
  c_arc_locked_eq_rde :
  cover property (@(posedge clk) disable iff (!cover_on) arc(LOCKED, EQ_RDE));

  // stops
  c_arc_signal_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(SIGNAL, IDLE));
  c_arc_cd_scan_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(CD_SCAN, IDLE));
  c_arc_timing_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(TIMING, IDLE));
  c_arc_eq_cma_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_CMA, IDLE));
  c_arc_fo_coarse_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FO_COARSE, IDLE));
  c_arc_eq_rde_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_RDE, IDLE));
  c_arc_frame_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(FRAME, IDLE));
  c_arc_eq_dd_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(EQ_DD, IDLE));
  c_arc_locked_idle :
  cover property (@(posedge clk) disable iff (!cover_on) arc(LOCKED, IDLE));

  // causes
  c_cause_start :
  cover property (@(posedge clk) disable iff (!cover_on) acq_start);
  c_cause_timeout :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 3'd1);
  c_cause_los :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 3'd2);
  c_cause_timing :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 3'd3);
  c_cause_overflow :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 3'd4);
  c_cause_frame :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 3'd5);
  c_cause_cd_fail :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 3'd6);
  c_cause_stop :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 3'd7);
  c_cause_quality :
  cover property (@(posedge clk) disable iff (!cover_on) enter && cause_next == 4'd8);

  // PSLVERR cases; hit holds MODE, CD_CTRL, SKEW, ACQ_CTRL, SNAP_CTRL, SNAP_DATA,
  // INT_STATUS and STATUS in that order from bit 0
  wire bad_write = action && pwrite && error;
  wire bad_read = action && !pwrite && error;
  c_err_write_readonly :
  cover property (@(posedge clk) disable iff (!cover_on) bad_write && hit_readonly);
  c_err_unmapped :
  cover property (@(posedge clk) disable iff (!cover_on)
      (bad_write || bad_read) && aligned && !hit_writable && !hit_readonly && !built_out);
  c_err_unaligned :
  cover property (@(posedge clk) disable iff (!cover_on) (bad_write || bad_read) && !aligned);
  c_err_read_built_out :
  cover property (@(posedge clk) disable iff (!cover_on) bad_read && built_out);
  c_err_write_built_out :
  cover property (@(posedge clk) disable iff (!cover_on) bad_write && built_out);
  c_err_mode_reserved :
  cover property (@(posedge clk) disable iff (!cover_on)
      bad_write && hit[0] && pwdata[1:0] == 2'd3);
  c_err_mode_built_out :
  cover property (@(posedge clk) disable iff (!cover_on)
      bad_write && hit[0] && mod_bad && pwdata[1:0] == 2'd2);
  c_err_cd_mode_reserved :
  cover property (@(posedge clk) disable iff (!cover_on) bad_write && hit[1] && cd_mode_bad);
  c_err_skew_range :
  cover property (@(posedge clk) disable iff (!cover_on) bad_write && hit[2] && skew_bad);
  c_err_start_and_stop :
  cover property (@(posedge clk) disable iff (!cover_on) bad_write && hit[3] && acq_both);
  c_err_snap_src_reserved :
  cover property (@(posedge clk) disable iff (!cover_on)
      bad_write && hit[4] && pwdata[1:0] == 2'd3 && !snap_busy);
  c_err_snap_ctrl_busy :
  cover property (@(posedge clk) disable iff (!cover_on) bad_write && hit[4] && snap_busy);
  c_err_snap_data_busy :
  cover property (@(posedge clk) disable iff (!cover_on) bad_read && hit[5] && snap_busy);

  // requests that meet in one clock (interface chapter, When requests meet)
  c_meet_int_clear_event :
  cover property (@(posedge clk) disable iff (!cover_on) (int_clear & int_events) != 12'd0);
  c_meet_slip_read_count :
  cover property (@(posedge clk) disable iff (!cover_on) count_event[0]);
  c_meet_reseed_read_count :
  cover property (@(posedge clk) disable iff (!cover_on) count_event[1]);
  c_meet_shadow_after_commit :
  cover property (@(posedge clk) disable iff (!cover_on) do_commit ##[1:4] shadow_write);
  c_meet_start_own_move :
  cover property (@(posedge clk) disable iff (!cover_on) (acq_start || acq_stop) && own_move);
  c_meet_status_state_change :
  cover property (@(posedge clk) disable iff (!cover_on) read_ok && hit[7] && enter);
  c_meet_latch_new_value :
  cover property (@(posedge clk) disable iff (!cover_on) do_latch && live_set != $past(live_set));
  c_meet_sticky_at_start :
  cover property (@(posedge clk) disable iff (!cover_on) do_start && err_events != 5'd0);

endmodule

bind dvk_ctl dvk_ctl_sva u_ctl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rst_reg(rst_reg),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .pwrite(s_apb_pwrite),
    .paddr(s_apb_paddr),
    .pwdata(s_apb_pwdata),
    .pready(s_apb_pready),
    .pslverr(s_apb_pslverr),
    .state(seq_state),
    .cause(seq_cause),
    .force_erase(force_erase),
    .acq_restart(acq_restart),
    .acq_start(acq_start),
    .acq_stop(acq_stop),
    .timeout_pending(u_seq.timeout_reg),
    .dwell(u_seq.dwell_reg),
    .los(los_reg),
    .gb_overflow(gb_overflow_reg),
    .tim_loss(tim_loss_reg),
    .frm_loss(frm_loss_reg),
    .dq_ok(dq_ok_reg),
    .collapse(u_seq.collapse_reg),
    .quality_fire(quality_fire),
    .shadow({
      u_regs.u_cfg.shd_mod_reg,
      u_regs.u_cfg.shd_pilots_reg,
      u_regs.u_cfg.shd_cd_mode_reg,
      u_regs.u_cfg.shd_cd_span_reg,
      u_regs.u_cfg.shd_skew_reg,
      u_regs.u_cfg.shd_los_level_reg,
      u_regs.u_cfg.shd_tone_thr_reg,
      u_regs.u_cfg.shd_foe_len_reg,
      u_regs.u_cfg.shd_pa_len_reg
    }),
    .active({
      u_regs.u_cfg.act_mod_reg,
      u_regs.u_cfg.act_pilots_reg,
      u_regs.u_cfg.act_cd_mode_reg,
      u_regs.u_cfg.act_cd_span_reg,
      u_regs.u_cfg.act_skew_reg,
      u_regs.u_cfg.act_los_level_reg,
      u_regs.u_cfg.act_tone_thr_reg,
      u_regs.u_cfg.act_foe_len_reg,
      u_regs.u_cfg.act_pa_len_reg
    }),
    .shadow_time({
      u_regs.u_cfg.shd_rde_dwell_reg,
      u_regs.u_cfg.shd_dd_dwell_reg,
      u_regs.u_cfg.shd_timeout_reg,
      u_regs.u_cfg.shd_dq_enter_reg,
      u_regs.u_cfg.shd_dq_collapse_reg,
      u_regs.u_cfg.shd_dq_win_reg,
      u_regs.u_cfg.shd_wj_en_reg,
      u_regs.u_cfg.shd_wj_thr_reg
    }),
    .active_time({
      u_regs.u_cfg.act_rde_dwell_reg,
      u_regs.u_cfg.act_dd_dwell_reg,
      u_regs.u_cfg.act_timeout_reg,
      u_regs.u_cfg.act_dq_enter_reg,
      u_regs.u_cfg.act_dq_collapse_reg,
      u_regs.u_cfg.act_dq_win_reg,
      u_regs.u_cfg.act_wj_en_reg,
      u_regs.u_cfg.act_wj_thr_reg
    }),
    .commit_mode({cfg_mod, cfg_pilots, cfg_cd_mode, cfg_pa_len}),
    .int_status(u_regs.int_status_reg),
    .int_enable(u_regs.int_enable_reg),
    .latched({u_regs.snr_latch_reg, u_regs.fo_latch_reg, u_regs.cd_latch_reg}),
    .enter(u_seq.enter),
    .state_next(u_seq.state_next),
    .cause_next(u_seq.cause_next),
    .own_move((u_seq.past_signal && u_seq.los) || (u_seq.past_timing && (u_seq.gb_overflow || u_seq.tim_loss)) ||
              (u_seq.past_frame && u_seq.frm_loss) || (u_seq.hold_done && u_seq.state_reg == 4'd2 && u_seq.cd_fail) ||
              (u_seq.hold_done && u_seq.advance) || (u_seq.acquiring && u_seq.timeout_reg)),
    .action(u_regs.action),
    .error(u_regs.error),
    .aligned(u_regs.aligned),
    .hit_writable(u_regs.hit_writable),
    .hit_readonly(u_regs.hit_readonly),
    .built_out(u_regs.aligned && (((u_regs.word == 10'h009 || u_regs.word == 10'h00A || u_regs.word == 10'h042 ||
                                    u_regs.word == 10'h022) && CDC_EN == 0) ||
                                  (u_regs.word >= 10'h080 && u_regs.word <= 10'h082 && SNAP_EN == 0))),
    .mod_bad(u_regs.mod_bad),
    .cd_mode_bad(u_regs.cd_mode_bad),
    .skew_bad(u_regs.skew_bad),
    .acq_both(u_regs.acq_both),
    .snap_busy(u_regs.snap_busy),
    .hit({
      u_regs.hit_status,
      u_regs.hit_int_status,
      u_regs.hit_snap_data,
      u_regs.hit_snap_ctrl,
      u_regs.hit_acq,
      u_regs.hit_skew,
      u_regs.hit_cd_ctrl,
      u_regs.hit_mode
    }),
    .write_ok(u_regs.write_ok),
    .read_ok(u_regs.read_ok),
    .do_start(u_regs.do_start),
    .do_commit(u_regs.do_commit),
    .do_latch(u_regs.do_latch),
    .shadow_write(u_regs.write_ok && (u_regs.hit_mode || u_regs.hit_cd_ctrl || u_regs.hit_cd_span || u_regs.hit_skew ||
                                      u_regs.hit_los_level || u_regs.hit_tone_thr || u_regs.hit_foe_len ||
                                      u_regs.hit_pa_len || u_regs.hit_rde_dwell || u_regs.hit_dd_dwell ||
                                      u_regs.hit_eq_ctrl || (|u_regs.hit_timeout))),
    .int_events(u_regs.int_events),
    .int_clear(u_regs.int_clear),
    .count_event({
      u_regs.read_ok && u_regs.hit_reseed && u_regs.ev_reseed,
      u_regs.read_ok && u_regs.hit_slip && (|u_regs.ev_slip)
    }),
    .err_events(u_regs.err_events),
    .live_set({u_regs.snr_live, u_regs.fo_live, u_regs.cd_live})
);

// Snapshot cover points: a capture from each tap and the cases where a
// capture's start meets another request
module dvk_ctl_snap_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_write,
    input logic       data_read,
    input logic [8:0] wdata,
    input logic       lock_leave,
    input logic       los_rise,
    input logic [1:0] src,
    input logic       armed,
    input logic       trig_lock,
    input logic       trig_los,
    input logic       busy,
    input logic       done,
    input logic       event_hit
);

  wire trigger = (trig_lock & lock_leave) | (trig_los & los_rise);
  wire arm_write = ctrl_write & ~wdata[8] & (wdata[4] | wdata[5]);
  reg  busy_last = 1'b0;

  always @(posedge clk) busy_last <= busy;

  wire capture_done = busy_last && !busy && done;

  c_snap_tap_fe :
  cover property (@(posedge clk) disable iff (!rst_n) capture_done && src == 2'd0);
  c_snap_tap_meq :
  cover property (@(posedge clk) disable iff (!rst_n) capture_done && src == 2'd1);
  c_snap_tap_cpr :
  cover property (@(posedge clk) disable iff (!rst_n) capture_done && src == 2'd2);
  c_snap_trigger_lock :
  cover property (@(posedge clk) disable iff (!rst_n) event_hit && trig_lock && lock_leave);
  c_snap_trigger_los :
  cover property (@(posedge clk) disable iff (!rst_n) event_hit && trig_los && los_rise);
  c_meet_snap_start_and_event :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_write && wdata[8] && armed && trigger);
  c_meet_snap_event_at_arming :
  cover property (@(posedge clk) disable iff (!rst_n)
      arm_write && ((wdata[4] && lock_leave) || (wdata[5] && los_rise)));
  c_meet_snap_read_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) data_read && event_hit);

endmodule

bind dvk_ctl_snap dvk_ctl_snap_cov u_snap_cov (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_write(ctrl_write),
    .data_read(data_read),
    .wdata(wdata[8:0]),
    .lock_leave(lock_leave),
    .los_rise(los_rise),
    .src(src_reg),
    .armed(armed_reg),
    .trig_lock(trig_lock_reg),
    .trig_los(trig_los_reg),
    .busy(busy_reg),
    .done(done_reg),
    .event_hit(event_hit)
);
