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
    input logic [ 63:0] latched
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
      u_regs.shd_mod_reg,
      u_regs.shd_pilots_reg,
      u_regs.shd_cd_mode_reg,
      u_regs.shd_cd_span_reg,
      u_regs.shd_skew_reg,
      u_regs.shd_los_level_reg,
      u_regs.shd_tone_thr_reg,
      u_regs.shd_foe_len_reg,
      u_regs.shd_pa_len_reg
    }),
    .active({
      u_regs.act_mod_reg,
      u_regs.act_pilots_reg,
      u_regs.act_cd_mode_reg,
      u_regs.act_cd_span_reg,
      u_regs.act_skew_reg,
      u_regs.act_los_level_reg,
      u_regs.act_tone_thr_reg,
      u_regs.act_foe_len_reg,
      u_regs.act_pa_len_reg
    }),
    .shadow_time({
      u_regs.shd_rde_dwell_reg,
      u_regs.shd_dd_dwell_reg,
      u_regs.shd_timeout_reg,
      u_regs.shd_dq_enter_reg,
      u_regs.shd_dq_collapse_reg,
      u_regs.shd_dq_win_reg,
      u_regs.shd_wj_en_reg,
      u_regs.shd_wj_thr_reg
    }),
    .active_time({
      u_regs.act_rde_dwell_reg,
      u_regs.act_dd_dwell_reg,
      u_regs.act_timeout_reg,
      u_regs.act_dq_enter_reg,
      u_regs.act_dq_collapse_reg,
      u_regs.act_dq_win_reg,
      u_regs.act_wj_en_reg,
      u_regs.act_wj_thr_reg
    }),
    .commit_mode({cfg_mod, cfg_pilots, cfg_cd_mode, cfg_pa_len}),
    .int_status(u_regs.int_status_reg),
    .int_enable(u_regs.int_enable_reg),
    .latched({u_regs.snr_latch_reg, u_regs.fo_latch_reg, u_regs.cd_latch_reg})
);
