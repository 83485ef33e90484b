// Acquisition sequencer. It walks IDLE to LOCKED on the sampled status of the
// other units and falls back on any loss, with a timeout in every acquisition
// state. Advances wait for a short hold after each state change, so that a
// flag left over from the last state is not taken for progress, while
// fall-backs act at once. The entries into EQ_DD and LOCKED also need good
// decisions, and a long run of bad ones in EQ_DD or LOCKED falls back to
// EQ_RDE. The timeout, dwell and run compares are registered.
module dvk_ctl_seq #(
    parameter integer CDC_EN = 1,
    parameter integer TIME_W = 20
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                acq_start,
    input  wire                acq_stop,
    input  wire [8*TIME_W-1:0] timeouts,
    input  wire [  TIME_W-1:0] rde_dwell,
    input  wire [  TIME_W-1:0] dd_dwell,
    input  wire [         1:0] cd_mode,
    input  wire [         1:0] mod,
    input  wire                los,
    input  wire                fe_settled,
    input  wire                cd_done,
    input  wire                cd_fail,
    input  wire                tim_lock,
    input  wire                tim_loss,
    input  wire                gb_overflow,
    input  wire                eq_conv,
    input  wire                fo_done,
    input  wire                frm_sync,
    input  wire                frm_loss,
    input  wire                dq_ok,
    input  wire                dq_bad,
    input  wire [  TIME_W-1:0] dq_win,
    output wire [         3:0] state,
    output wire [         3:0] cause,
    output wire                force_erase,
    output reg                 timeout_fire,
    output reg                 quality_fire,
    output wire                lock_enter,
    output wire                lock_leave
);

  `include "dvk_defs.vh"

  localparam [TIME_W-1:0] DWELL_MAX = {TIME_W{1'b1}};
  localparam integer HOLD_BITS = 2;

  reg [DVK_ST_W-1:0] state_reg;
  reg [DVK_ST_W-1:0] state_next;
  reg [DVK_CAUSE_W-1:0] cause_reg;
  reg [DVK_CAUSE_W-1:0] cause_next;
  reg [TIME_W-1:0] dwell_reg;
  reg [TIME_W-1:0] dwell_next;
  reg timeout_reg;
  reg dwell_done_reg;
  reg erase_reg;
  reg enter;
  reg advance;
  reg [DVK_ST_W-1:0] advance_to;
  reg [TIME_W-1:0] timeout_sel;
  reg [TIME_W-1:0] run_reg;
  reg collapse_reg;

  // state groups
  wire past_signal = (state_reg >= DVK_ST_CD_SCAN) && (state_reg <= DVK_ST_LOCKED);
  wire past_timing = (state_reg >= DVK_ST_EQ_CMA) && (state_reg <= DVK_ST_LOCKED);
  wire past_frame = (state_reg == DVK_ST_EQ_DD) || (state_reg == DVK_ST_LOCKED);
  wire acquiring = (state_reg >= DVK_ST_SIGNAL) && (state_reg <= DVK_ST_EQ_DD);
  wire decision_directed = past_frame;

  // hold: d >= 4
  wire hold_done = |dwell_reg[TIME_W-1:HOLD_BITS];

  wire scan_on = (CDC_EN != 0) && (cd_mode == DVK_CD_SCAN);
  wire rde_on = (mod == DVK_MOD_16QAM) || (mod == DVK_MOD_64QAM);

  // timeout of the current state
  always @* begin
    case (state_reg)
      DVK_ST_SIGNAL: timeout_sel = timeouts[0*TIME_W+:TIME_W];
      DVK_ST_CD_SCAN: timeout_sel = timeouts[1*TIME_W+:TIME_W];
      DVK_ST_TIMING: timeout_sel = timeouts[2*TIME_W+:TIME_W];
      DVK_ST_EQ_CMA: timeout_sel = timeouts[3*TIME_W+:TIME_W];
      DVK_ST_FO_COARSE: timeout_sel = timeouts[4*TIME_W+:TIME_W];
      DVK_ST_EQ_RDE: timeout_sel = timeouts[5*TIME_W+:TIME_W];
      DVK_ST_FRAME: timeout_sel = timeouts[6*TIME_W+:TIME_W];
      default: timeout_sel = timeouts[7*TIME_W+:TIME_W];
    endcase
  end

  // advance conditions
  always @* begin
    advance = 1'b0;
    advance_to = state_reg;
    case (state_reg)
      DVK_ST_SIGNAL: begin
        advance = ~los & fe_settled;
        advance_to = scan_on ? DVK_ST_CD_SCAN : DVK_ST_TIMING;
      end
      DVK_ST_CD_SCAN: begin
        advance = cd_done;
        advance_to = DVK_ST_TIMING;
      end
      DVK_ST_TIMING: begin
        advance = tim_lock;
        advance_to = DVK_ST_EQ_CMA;
      end
      DVK_ST_EQ_CMA: begin
        advance = eq_conv;
        advance_to = DVK_ST_FO_COARSE;
      end
      DVK_ST_FO_COARSE: begin
        advance = fo_done;
        advance_to = rde_on ? DVK_ST_EQ_RDE : DVK_ST_FRAME;
      end
      DVK_ST_EQ_RDE: begin
        advance = dwell_done_reg;
        advance_to = DVK_ST_FRAME;
      end
      DVK_ST_FRAME: begin
        advance = frm_sync & dq_ok;
        advance_to = DVK_ST_EQ_DD;
      end
      DVK_ST_EQ_DD: begin
        advance = dwell_done_reg & dq_ok;
        advance_to = DVK_ST_LOCKED;
      end
      default: begin
        advance = 1'b0;
        advance_to = state_reg;
      end
    endcase
  end

  // transition rules, first match wins
  always @* begin
    state_next = state_reg;
    cause_next = cause_reg;
    enter = 1'b0;
    timeout_fire = 1'b0;
    quality_fire = 1'b0;
    if (acq_start) begin
      state_next = DVK_ST_SIGNAL;
      cause_next = DVK_CAUSE_NONE;
      enter = 1'b1;
    end else if (acq_stop) begin
      state_next = DVK_ST_IDLE;
      cause_next = DVK_CAUSE_STOP;
      enter = 1'b1;
    end else if (past_signal && los) begin
      state_next = DVK_ST_SIGNAL;
      cause_next = DVK_CAUSE_LOS;
      enter = 1'b1;
    end else if (past_timing && gb_overflow) begin
      state_next = DVK_ST_TIMING;
      cause_next = DVK_CAUSE_OVERFLOW;
      enter = 1'b1;
    end else if (past_timing && tim_loss) begin
      state_next = DVK_ST_TIMING;
      cause_next = DVK_CAUSE_TIMING;
      enter = 1'b1;
    end else if (past_frame && frm_loss) begin
      state_next = DVK_ST_FRAME;
      cause_next = DVK_CAUSE_FRAME;
      enter = 1'b1;
    end else if (decision_directed && collapse_reg) begin
      state_next = DVK_ST_EQ_RDE;
      cause_next = DVK_CAUSE_QUALITY;
      enter = 1'b1;
      quality_fire = 1'b1;
    end else if (hold_done && (state_reg == DVK_ST_CD_SCAN) && cd_fail) begin
      state_next = DVK_ST_SIGNAL;
      cause_next = DVK_CAUSE_CD_FAIL;
      enter = 1'b1;
    end else if (hold_done && advance) begin
      state_next = advance_to;
      enter = 1'b1;
    end else if (acquiring && timeout_reg) begin
      state_next = DVK_ST_SIGNAL;
      cause_next = DVK_CAUSE_TIMEOUT;
      enter = 1'b1;
      timeout_fire = 1'b1;
    end
  end

  always @* begin
    if (enter) begin
      dwell_next = {TIME_W{1'b0}};
    end else if (dwell_reg == DWELL_MAX) begin
      dwell_next = DWELL_MAX;
    end else begin
      dwell_next = dwell_reg + 1'b1;
    end
  end

  // run of bad decisions in EQ_DD and LOCKED, a window of 0 acting as 1
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= {TIME_W{1'b0}};
      collapse_reg <= 1'b0;
    end else begin
      if (decision_directed && dq_bad) begin
        run_reg <= (run_reg == DWELL_MAX) ? DWELL_MAX : run_reg + 1'b1;
      end else begin
        run_reg <= {TIME_W{1'b0}};
      end
      collapse_reg <= decision_directed && (run_reg >= dq_win) && (run_reg != {TIME_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= DVK_ST_IDLE;
      cause_reg <= DVK_CAUSE_NONE;
      dwell_reg <= {TIME_W{1'b0}};
      timeout_reg <= 1'b0;
      dwell_done_reg <= 1'b0;
      erase_reg <= 1'b1;
    end else begin
      state_reg <= state_next;
      cause_reg <= cause_next;
      dwell_reg <= dwell_next;
      timeout_reg <= ~enter & (dwell_reg >= timeout_sel);
      dwell_done_reg <= ~enter & (dwell_reg >= ((state_reg == DVK_ST_EQ_RDE) ? rde_dwell : dd_dwell));
      erase_reg <= (state_next != DVK_ST_LOCKED);
    end
  end

  assign state = state_reg;
  assign cause = cause_reg;
  assign force_erase = erase_reg;
  assign lock_enter = enter & (state_next == DVK_ST_LOCKED) & (state_reg != DVK_ST_LOCKED);
  assign lock_leave = enter & (state_reg == DVK_ST_LOCKED) & (state_next != DVK_ST_LOCKED);

endmodule
