// Formal harness of the acquisition sequencer at small timeouts
module ctl_seq_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        acq_start,
    input logic        acq_stop,
    input logic [39:0] timeouts,
    input logic [ 4:0] rde_dwell,
    input logic [ 4:0] dd_dwell,
    input logic [ 1:0] cd_mode,
    input logic [ 1:0] mod,
    input logic        los,
    input logic        fe_settled,
    input logic        cd_done,
    input logic        cd_fail,
    input logic        tim_lock,
    input logic        tim_loss,
    input logic        gb_overflow,
    input logic        eq_conv,
    input logic        fo_done,
    input logic        frm_sync,
    input logic        frm_loss,
    input logic        dq_ok,
    input logic        dq_bad,
    input logic [ 4:0] dq_win
);

  localparam int TIME_W = 5;
  localparam int TIMEOUT_MAX = 6;
  localparam int WIN_MAX = 6;

  localparam logic [3:0] IDLE = 4'd0;
  localparam logic [3:0] SIGNAL = 4'd1;
  localparam logic [3:0] CD_SCAN = 4'd2;
  localparam logic [3:0] TIMING = 4'd3;
  localparam logic [3:0] EQ_CMA = 4'd4;
  localparam logic [3:0] EQ_RDE = 4'd6;
  localparam logic [3:0] FRAME = 4'd7;
  localparam logic [3:0] EQ_DD = 4'd8;
  localparam logic [3:0] LOCKED = 4'd9;
  localparam logic [3:0] CAUSE_LOS = 4'd2;
  localparam logic [3:0] CAUSE_OVERFLOW = 4'd4;
  localparam logic [3:0] CAUSE_TIMING = 4'd3;
  localparam logic [3:0] CAUSE_FRAME = 4'd5;
  localparam logic [3:0] CAUSE_QUALITY = 4'd8;

  logic [3:0] state;
  logic [3:0] cause;
  logic force_erase;
  logic timeout_fire;
  logic quality_fire;
  logic lock_enter;
  logic lock_leave;

  dvk_ctl_seq #(
      .CDC_EN(1),
      .TIME_W(TIME_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .acq_start   (acq_start),
      .acq_stop    (acq_stop),
      .timeouts    (timeouts),
      .rde_dwell   (rde_dwell),
      .dd_dwell    (dd_dwell),
      .cd_mode     (cd_mode),
      .mod         (mod),
      .los         (los),
      .fe_settled  (fe_settled),
      .cd_done     (cd_done),
      .cd_fail     (cd_fail),
      .tim_lock    (tim_lock),
      .tim_loss    (tim_loss),
      .gb_overflow (gb_overflow),
      .eq_conv     (eq_conv),
      .fo_done     (fo_done),
      .frm_sync    (frm_sync),
      .frm_loss    (frm_loss),
      .dq_ok       (dq_ok),
      .dq_bad      (dq_bad),
      .dq_win      (dq_win),
      .state       (state),
      .cause       (cause),
      .force_erase (force_erase),
      .timeout_fire(timeout_fire),
      .quality_fire(quality_fire),
      .lock_enter  (lock_enter),
      .lock_leave  (lock_leave)
  );

  // environment: reset first, the register file never starts and stops
  // at once, and every timeout is small
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (!(acq_start && acq_stop));
    for (int s = 0; s < 8; s++) assume (timeouts[s*TIME_W+:TIME_W] <= TIMEOUT_MAX);
    assume (dq_win <= WIN_MAX);
  end

  // history of the last clock
  logic checked = 1'b0;
  logic [3:0] prev_state = IDLE;
  logic prev_reenter = 1'b0;
  logic prev_override = 1'b0;
  logic prev_los = 1'b0;
  logic prev_gb = 1'b0;
  logic prev_tim_loss = 1'b0;
  logic prev_frm_loss = 1'b0;
  logic prev_start = 1'b0;
  logic [4:0] stay = 5'd0;
  logic prev_dq_ok = 1'b0;
  logic [4:0] prev_win = 5'd0;
  logic [4:0] run_1 = 5'd0;
  logic [4:0] run_2 = 5'd0;
  logic collapse_due = 1'b0;

  wire entered = (state != prev_state) || prev_reenter;
  wire [4:0] visit = entered ? 5'd0 : stay;
  wire acquiring = (state >= SIGNAL) && (state <= EQ_DD);

  // Run of bad decisions in EQ_DD and LOCKED that ends in this clock, counted
  // here from the inputs, and the fall-back it makes due: a run of at least
  // max(DQ_WIN, 1) clocks two clocks ago, with the window of the last clock.
  wire decision_directed = (state == EQ_DD) || (state == LOCKED);
  wire prev_directed = (prev_state == EQ_DD) || (prev_state == LOCKED);
  wire [4:0] run = (decision_directed && dq_bad) ? ((run_1 == 5'd31) ? run_1 : run_1 + 5'd1) : 5'd0;
  wire [4:0] prev_window = (prev_win == 5'd0) ? 5'd1 : prev_win;
  wire due = decision_directed && prev_directed && (run_2 >= prev_window);
  wire higher = acq_start || acq_stop || los || gb_overflow || tim_loss || frm_loss;

  always @(posedge clk) begin
    checked <= rst_n;
    prev_state <= state;
    prev_reenter <= timeout_fire || acq_start || acq_stop;
    prev_override <= acq_start || acq_stop;
    prev_los <= los;
    prev_gb <= gb_overflow;
    prev_tim_loss <= tim_loss;
    prev_frm_loss <= frm_loss;
    prev_start <= acq_start;
    prev_dq_ok <= dq_ok;
    prev_win <= dq_win;
    run_1 <= run;
    run_2 <= run_1;
    collapse_due <= due && !higher;
    stay <= (visit == 5'd31) ? visit : visit + 5'd1;
  end

  always @(*) begin
    if (checked) begin
      // legal state and erasure
      assert (state <= LOCKED);
      assert ((state == LOCKED) == !force_erase);

      // every acquisition state is left within TIMEOUT_MAX + 2 clocks
      if (acquiring) assert (visit <= TIMEOUT_MAX + 1);

      // a loss returns to acquisition in the next clock
      if (!prev_override && prev_los && prev_state >= CD_SCAN && prev_state <= LOCKED)
        assert (state == SIGNAL && cause == CAUSE_LOS);
      if (!prev_override && !prev_los && prev_gb && prev_state >= EQ_CMA && prev_state <= LOCKED)
        assert (state == TIMING && cause == CAUSE_OVERFLOW);
      if (!prev_override && !prev_los && !prev_gb && prev_tim_loss &&
          prev_state >= EQ_CMA && prev_state <= LOCKED)
        assert (state == TIMING && cause == CAUSE_TIMING);
      if (!prev_override && !prev_los && !prev_gb && !prev_tim_loss && prev_frm_loss &&
          prev_state >= EQ_DD)
        assert (state == FRAME && cause == CAUSE_FRAME);

      // a run of bad decisions in EQ_DD or LOCKED falls back to EQ_RDE, unless
      // a loss or a write comes first, and nothing else leads there from them
      if (collapse_due) assert (state == EQ_RDE && cause == CAUSE_QUALITY);
      if (prev_directed && state == EQ_RDE) assert (collapse_due);
      if (decision_directed) assert (run <= WIN_MAX + 2);

      // EQ_DD and LOCKED are entered only with a good measure
      if (prev_state == FRAME && state == EQ_DD) assert (prev_dq_ok);
      if (prev_state == EQ_DD && state == LOCKED) assert (prev_dq_ok);

      // TIMING advances only after its hold, whatever tim_lock did before
      if (prev_state == TIMING && state == EQ_CMA) assert (stay >= 5'd5);

      // IDLE is left only by ACQ_START, LOCKED is entered only from EQ_DD
      if (prev_state == IDLE && !prev_start) assert (state == IDLE);
      if (state == LOCKED && prev_state != LOCKED) assert (prev_state == EQ_DD);
      if (prev_start) assert (state == SIGNAL);
    end
  end

endmodule
