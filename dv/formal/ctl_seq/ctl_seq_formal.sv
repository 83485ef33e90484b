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
    input logic        frm_loss
);

  localparam int TIME_W = 5;
  localparam int TIMEOUT_MAX = 6;

  localparam logic [3:0] IDLE = 4'd0;
  localparam logic [3:0] SIGNAL = 4'd1;
  localparam logic [3:0] CD_SCAN = 4'd2;
  localparam logic [3:0] TIMING = 4'd3;
  localparam logic [3:0] EQ_CMA = 4'd4;
  localparam logic [3:0] FRAME = 4'd7;
  localparam logic [3:0] EQ_DD = 4'd8;
  localparam logic [3:0] LOCKED = 4'd9;
  localparam logic [3:0] CAUSE_LOS = 4'd2;
  localparam logic [3:0] CAUSE_OVERFLOW = 4'd4;
  localparam logic [3:0] CAUSE_TIMING = 4'd3;
  localparam logic [3:0] CAUSE_FRAME = 4'd5;

  logic [3:0] state;
  logic [3:0] cause;
  logic force_erase;
  logic timeout_fire;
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
      .state       (state),
      .cause       (cause),
      .force_erase (force_erase),
      .timeout_fire(timeout_fire),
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

  wire entered = (state != prev_state) || prev_reenter;
  wire [4:0] visit = entered ? 5'd0 : stay;
  wire acquiring = (state >= SIGNAL) && (state <= EQ_DD);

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

      // TIMING advances only after its hold, whatever tim_lock did before
      if (prev_state == TIMING && state == EQ_CMA) assert (stay >= 5'd5);

      // IDLE is left only by ACQ_START, LOCKED is entered only from EQ_DD
      if (prev_state == IDLE && !prev_start) assert (state == IDLE);
      if (state == LOCKED && prev_state != LOCKED) assert (prev_state == EQ_DD);
      if (prev_start) assert (state == SIGNAL);
    end
  end

endmodule
