// Frame sync and alignment. A correlator per CPR output looks for the training
// word at every lane, a small state machine per output turns its hits into a
// frame offset, word, conjugation and quadrant, and the output stage uses them
// to hand the DMP aligned symbols with erasure, known-symbol and start flags.
module dvk_frm #(
    parameter integer SPC = 8,
    parameter integer CHECKS = 1
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_mod,
    s_sym_valid,
    s_sym_data,
    s_sym_beat,
    s_sym_suspect,
    s_sym_mode,
    s_sym_turn,
    s_sym_jump,
    m_frm_valid,
    m_frm_data,
    m_frm_erase,
    m_frm_known,
    m_frm_ref,
    m_frm_start,
    m_tb_offset,
    m_tb_swap,
    m_tb_conj,
    m_tb_sync,
    m_fcorr_valid,
    m_fcorr_sign,
    m_slip_valid,
    m_slip_pol,
    m_slip_turn,
    frm_sync,
    frm_loss,
    frm_degen,
    frm_slip
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [2-1:0] cfg_mod;
  input wire s_sym_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_sym_suspect;
  input wire s_sym_mode;
  input wire [2*2-1:0] s_sym_turn;
  input wire [2*SPC-1:0] s_sym_jump;
  output wire m_frm_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_frm_data;
  output wire [2 * SPC-1:0] m_frm_erase;
  output wire [2 * SPC-1:0] m_frm_known;
  output wire [2 * 2 * SPC-1:0] m_frm_ref;
  output wire m_frm_start;
  output wire [2 * DVK_SF_W-1:0] m_tb_offset;
  output wire m_tb_swap;
  output wire [2-1:0] m_tb_conj;
  output wire [2-1:0] m_tb_sync;
  output wire m_fcorr_valid;
  output wire m_fcorr_sign;
  output wire m_slip_valid;
  output wire m_slip_pol;
  output wire [2-1:0] m_slip_turn;
  output wire frm_sync;
  output wire frm_loss;
  output wire frm_degen;
  output wire [1:0] frm_slip;

  localparam integer LANE_W = $clog2(SPC);
  localparam integer FBEAT_W = DVK_SF_W - LANE_W;
  localparam integer POL_W = SPC * 2 * DVK_SYM_W;
  localparam integer BUS_W = 2 * POL_W;
  localparam integer MAX_APART = (8 + SPC - 1) / SPC;
  localparam integer DEPTH = MAX_APART + 2;
  localparam integer DLY_W = $clog2(DEPTH);
  localparam integer PIPE = 7;
  localparam integer TRAIN_LAST_INT = DVK_TRAIN_LEN - 1;
  localparam [DVK_SF_W-1:0] TRAIN_LAST = TRAIN_LAST_INT[DVK_SF_W-1:0];
  localparam [DVK_SF_W-1:0] NEAR = 8;
  localparam integer HOLD_W = 12;
  localparam integer HOLD_BEATS_INT = DVK_SF_LEN / SPC;
  localparam [HOLD_W-1:0] HOLD_BEATS = HOLD_BEATS_INT[HOLD_W-1:0];
  localparam integer MAX_APART_W = FBEAT_W;
  localparam [MAX_APART_W-1:0] MAX_APART_BEATS = MAX_APART[MAX_APART_W-1:0];

  // sync states
  localparam [1:0] ST_SEARCH = 2'd0;
  localparam [1:0] ST_VERIFY = 2'd1;
  localparam [1:0] ST_SYNC = 2'd2;
  localparam [1:0] MISS_LIMIT = 2'd2;

  // the modulation does not change what the frame unit does
  wire unused_mod = ^cfg_mod;

  // local reset
  reg  rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  wire frame_states = (seq_state == DVK_ST_FRAME) || (seq_state == DVK_ST_EQ_DD) || (seq_state == DVK_ST_LOCKED);
  wire clear = ~rst_n_reg | acq_restart;

  // input register
  reg in_valid_reg;
  reg [BUS_W-1:0] in_data_reg;
  reg [FBEAT_W-1:0] in_beat_reg;
  reg in_suspect_reg;
  reg in_mode_reg;
  reg [3:0] in_turn_reg;
  reg [2*SPC-1:0] in_jump_reg;

  always @(posedge clk) begin
    if (~rst_n_reg) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_sym_valid;
    end
    in_data_reg <= s_sym_data;
    in_beat_reg <= s_sym_beat[FBEAT_W-1:0];
    in_suspect_reg <= s_sym_suspect;
    in_mode_reg <= s_sym_mode;
    in_turn_reg <= s_sym_turn;
    in_jump_reg <= s_sym_jump;
  end

  // the beat number never exceeds 8192/P - 1, so its top bits stay zero
  wire unused_beat = ^s_sym_beat[DVK_BEAT_W-1:FBEAT_W];

  // sequences
  wire [127:0] train_x;
  wire [127:0] train_y;
  wire [507:0] pilot_x;
  wire [507:0] pilot_y;

  dvk_frm_seq u_seq (
      .train_x(train_x),
      .train_y(train_y),
      .pilot_x(pilot_x),
      .pilot_y(pilot_y)
  );

  // correlators
  wire [1:0] hit;
  wire [LANE_W-1:0] hit_lane[0:1];
  wire [1:0] hit_hyp[0:1];
  wire [1:0] hit_rot[0:1];
  wire [1:0] ramp;
  wire [1:0] ramp_minus;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_corr
      dvk_frm_corr #(
          .SPC   (SPC),
          .LANE_W(LANE_W),
          .SYM_W(DVK_SYM_W)
      ) u_corr (
          .clk         (clk),
          .clear       (clear),
          .s_valid     (in_valid_reg),
          .s_data      (in_data_reg[p*POL_W+:POL_W]),
          .train_x     (train_x),
          .train_y     (train_y),
          .m_hit       (hit[p]),
          .m_hit_lane  (hit_lane[p]),
          .m_hit_hyp   (hit_hyp[p]),
          .m_hit_rot   (hit_rot[p]),
          .m_ramp      (ramp[p]),
          .m_ramp_minus(ramp_minus[p])
      );
    end
  endgenerate

  // beats wait for their correlator result
  reg [PIPE-1:1] pipe_valid_reg;
  reg [BUS_W-1:0] pipe_data_reg[2:PIPE];
  reg [FBEAT_W-1:0] pipe_beat_reg[2:PIPE];
  reg pipe_suspect_reg[2:PIPE];
  reg pipe_mode_reg[2:PIPE];
  reg [3:0] pipe_turn_reg[2:PIPE];
  reg [2*SPC-1:0] pipe_jump_reg[2:PIPE];

  always @(posedge clk) begin : beat_pipe
    integer s;
    if (~rst_n_reg) begin
      pipe_valid_reg <= {(PIPE - 1) {1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[PIPE-2:1], in_valid_reg};
    end
    pipe_data_reg[2] <= in_data_reg;
    pipe_beat_reg[2] <= in_beat_reg;
    pipe_suspect_reg[2] <= in_suspect_reg;
    pipe_mode_reg[2] <= in_mode_reg;
    pipe_turn_reg[2] <= in_turn_reg;
    pipe_jump_reg[2] <= in_jump_reg;
    for (s = 3; s <= PIPE; s = s + 1) begin
      pipe_data_reg[s] <= pipe_data_reg[s-1];
      pipe_beat_reg[s] <= pipe_beat_reg[s-1];
      pipe_suspect_reg[s] <= pipe_suspect_reg[s-1];
      pipe_mode_reg[s] <= pipe_mode_reg[s-1];
      pipe_turn_reg[s] <= pipe_turn_reg[s-1];
      pipe_jump_reg[s] <= pipe_jump_reg[s-1];
    end
  end

  wire beat_valid = pipe_valid_reg[PIPE-1];
  wire [FBEAT_W-1:0] beat_number = pipe_beat_reg[PIPE];

  // sync state machines
  reg [1:0] state_reg[0:1];
  reg [DVK_SF_W-1:0] offset_reg[0:1];
  reg [1:0] hyp_reg[0:1];
  reg [1:0] rot_reg[0:1];
  reg [1:0] miss_reg[0:1];
  reg [FBEAT_W-1:0] expect_reg[0:1];
  wire [DVK_SF_W-1:0] hit_offset[0:1];
  wire [1:0] at_expect;
  wire [1:0] match;
  wire [1:0] lost;

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_event
      assign hit_offset[p] = {beat_number, hit_lane[p]} - TRAIN_LAST;
      assign at_expect[p] = beat_valid && (beat_number == expect_reg[p]);
      assign match[p] = hit[p] && (hit_offset[p] == offset_reg[p]) && (hit_hyp[p] == hyp_reg[p]);
      assign lost[p] = frame_states && (state_reg[p] == ST_SYNC) && at_expect[p] && !match[p] &&
          (miss_reg[p] == MISS_LIMIT);
    end
  endgenerate

  always @(posedge clk) begin : sync_fsm
    integer o;
    for (o = 0; o < 2; o = o + 1) begin
      if (clear || !frame_states) begin
        state_reg[o] <= ST_SEARCH;
        offset_reg[o] <= {DVK_SF_W{1'b0}};
        hyp_reg[o] <= 2'd0;
        rot_reg[o] <= 2'd0;
        miss_reg[o] <= 2'd0;
        expect_reg[o] <= {FBEAT_W{1'b0}};
      end else if (beat_valid) begin
        case (state_reg[o])
          ST_SEARCH: begin
            if (hit[o]) begin
              state_reg[o] <= ST_VERIFY;
              offset_reg[o] <= hit_offset[o];
              hyp_reg[o] <= hit_hyp[o];
              rot_reg[o] <= hit_rot[o];
              expect_reg[o] <= beat_number;
            end
          end
          ST_VERIFY: begin
            if (match[o]) begin
              state_reg[o] <= ST_SYNC;
              rot_reg[o]   <= hit_rot[o];
              miss_reg[o]  <= 2'd0;
            end else if (hit[o]) begin
              offset_reg[o] <= hit_offset[o];
              hyp_reg[o] <= hit_hyp[o];
              rot_reg[o] <= hit_rot[o];
              expect_reg[o] <= beat_number;
            end else if (at_expect[o]) begin
              state_reg[o] <= ST_SEARCH;
            end
          end
          default: begin
            if (at_expect[o]) begin
              if (match[o]) begin
                // with the checks the slip correction owns the quadrant once in sync
                if (CHECKS == 0) begin
                  rot_reg[o] <= hit_rot[o];
                end
                miss_reg[o] <= 2'd0;
              end else if (miss_reg[o] == MISS_LIMIT) begin
                state_reg[o] <= ST_SEARCH;
                miss_reg[o]  <= 2'd0;
              end else begin
                miss_reg[o] <= miss_reg[o] + 1'b1;
              end
            end
          end
        endcase
      end
    end
  end

  // unit results from the state machines
  wire [1:0] active;
  wire [1:0] in_sync;
  wire [1:0] word;
  wire [1:0] conj;

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_result
      assign active[p]  = (state_reg[p] != ST_SEARCH);
      assign in_sync[p] = (state_reg[p] == ST_SYNC);
      assign word[p]    = hyp_reg[p][1];
      assign conj[p]    = hyp_reg[p][0];
    end
  endgenerate

  wire swap = active[0] ? word[0] : (active[1] & ~word[1]);
  wire [DVK_SF_W-1:0] offset_diff = offset_reg[0] - offset_reg[1];
  wire near = (offset_diff <= NEAR) || (offset_diff >= DVK_SF_LEN[DVK_SF_W-1:0] - NEAR);
  wire sync_now = in_sync[0] & in_sync[1] & (word[0] != word[1]) & near;
  wire degen_now = active[0] & active[1] & (word[0] == word[1]);

  // output stage configuration, one clock behind the state machines
  reg cfg_sync_reg;
  reg cfg_swap_reg;
  reg [2*DLY_W-1:0] cfg_newer_reg;
  reg [2*LANE_W-1:0] cfg_shift_reg;
  reg [3:0] cfg_rot_reg;
  reg [1:0] cfg_conj_reg;
  reg [FBEAT_W-1:0] cfg_late_reg;

  wire [FBEAT_W-1:0] frame_beat0 = offset_reg[0][DVK_SF_W-1:LANE_W];
  wire [FBEAT_W-1:0] frame_beat1 = offset_reg[1][DVK_SF_W-1:LANE_W];
  wire [FBEAT_W-1:0] beats_apart = frame_beat1 - frame_beat0;
  // only the low bits of the negative distance are used, it is small when in sync
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FBEAT_W-1:0] beats_apart_neg = frame_beat0 - frame_beat1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire one_later = (beats_apart <= MAX_APART_BEATS);

  always @(posedge clk) begin
    if (clear || !sync_now) begin
      cfg_sync_reg  <= 1'b0;
      cfg_swap_reg  <= 1'b0;
      cfg_newer_reg <= {(2 * DLY_W) {1'b0}};
      cfg_shift_reg <= {(2 * LANE_W) {1'b0}};
      cfg_rot_reg   <= 4'd0;
      cfg_conj_reg  <= 2'd0;
      cfg_late_reg  <= {FBEAT_W{1'b0}};
    end else begin
      cfg_sync_reg  <= 1'b1;
      cfg_swap_reg  <= swap;
      cfg_shift_reg <= {offset_reg[1][LANE_W-1:0], offset_reg[0][LANE_W-1:0]};
      cfg_rot_reg   <= {rot_reg[1], rot_reg[0]};
      cfg_conj_reg  <= conj;
      if (one_later) begin
        cfg_newer_reg <= {{DLY_W{1'b0}}, beats_apart[DLY_W-1:0]};
        cfg_late_reg  <= frame_beat1;
      end else begin
        cfg_newer_reg <= {beats_apart_neg[DLY_W-1:0], {DLY_W{1'b0}}};
        cfg_late_reg  <= frame_beat0;
      end
    end
  end

  // output stage
  wire align_valid;
  wire [BUS_W-1:0] align_data;
  wire [2*SPC-1:0] align_erase;
  wire [2*SPC-1:0] align_known;
  wire [4*SPC-1:0] align_ref;
  wire align_start;
  // the beat, sync and mode of an aligned beat serve only the checks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FBEAT_W-1:0] align_beat;
  wire align_sync;
  wire [2*SPC-1:0] align_blind;
  wire [4*SPC-1:0] align_tag;
  wire [2*SPC-1:0] align_jump;
  wire align_swap;
  wire [1:0] align_conj;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] slip_counted;

  dvk_frm_align #(
      .SPC   (SPC),
      .LANE_W(LANE_W),
      .SYM_W (DVK_SYM_W),
      .BEAT_W(FBEAT_W),
      .DEPTH (DEPTH),
      .DLY_W (DLY_W)
  ) u_align (
      .clk      (clk),
      .clear    (~rst_n_reg),
      .s_valid  (beat_valid),
      .s_beat   (beat_number),
      .s_data   (pipe_data_reg[PIPE]),
      .s_suspect(pipe_suspect_reg[PIPE]),
      .s_mode   (pipe_mode_reg[PIPE]),
      .s_turn   (pipe_turn_reg[PIPE]),
      .s_jump   (pipe_jump_reg[PIPE]),
      .cfg_sync (cfg_sync_reg),
      .cfg_swap (cfg_swap_reg),
      .cfg_newer(cfg_newer_reg),
      .cfg_shift(cfg_shift_reg),
      .cfg_rot  (cfg_rot_reg),
      .cfg_conj (cfg_conj_reg),
      .cfg_late (cfg_late_reg),
      .train_x  (train_x),
      .train_y  (train_y),
      .pilot_x  (pilot_x),
      .pilot_y  (pilot_y),
      .m_valid  (align_valid),
      .m_data   (align_data),
      .m_erase  (align_erase),
      .m_known  (align_known),
      .m_ref    (align_ref),
      .m_start  (align_start),
      .m_beat   (align_beat),
      .m_sync   (align_sync),
      .m_blind  (align_blind),
      .m_tag    (align_tag),
      .m_jump   (align_jump),
      .m_swap   (align_swap),
      .m_conj   (align_conj)
  );

  // known-symbol checks and hold
  generate
    if (CHECKS != 0) begin : g_checks
      `include "dvk_frm_slot.vh"
      wire dec_re;
      wire [DEC_A_W-1:0] dec_raddr;
      wire [6*GROUPS-1:0] dec_rdata;
      // confirmations per output polarization, read by the testbench only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] slip_found;
      wire [3:0] slip_turn;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [1:0] found_cpr;
      wire [3:0] cpr_turn;
      wire [1:0] trusted;
      wire drop;
      reg [3:0] sent_reg;

      dvk_frm_check #(
          .SPC   (SPC),
          .SYM_W (DVK_SYM_W),
          .BEAT_W(FBEAT_W)
      ) u_check (
          .clk           (clk),
          .clear         (clear),
          .cfg_mod       (cfg_mod),
          .s_valid       (align_valid),
          .s_beat        (align_beat),
          .s_sync        (align_sync),
          .s_swap        (align_swap),
          .s_conj        (align_conj),
          .s_sent        (sent_reg),
          .s_data        (align_data),
          .s_erase       (align_erase),
          .s_known       (align_known),
          .s_ref         (align_ref),
          .s_blind       (align_blind),
          .s_tag         (align_tag),
          .s_jump        (align_jump),
          .dec_re        (dec_re),
          .dec_raddr     (dec_raddr),
          .dec_rdata     (dec_rdata),
          .m_confirm     (slip_found),
          .m_counted     (slip_counted),
          .m_confirm_turn(slip_turn),
          .m_request     (found_cpr),
          .m_request_turn(cpr_turn),
          .m_trusted     (trusted),
          .m_drop        (drop)
      );

      dvk_frm_hold #(
          .SPC   (SPC),
          .SYM_W (DVK_SYM_W),
          .BEAT_W(FBEAT_W)
      ) u_hold (
          .clk      (clk),
          .rst      (~rst_n_reg),
          .s_valid  (align_valid),
          .s_beat   (align_beat),
          .s_sync   (align_sync),
          .s_data   (align_data),
          .s_erase  (align_erase),
          .s_known  (align_known),
          .s_ref    (align_ref),
          .s_start  (align_start),
          .s_blind  (align_blind),
          .s_tag    (align_tag),
          .dec_re   (dec_re),
          .dec_raddr(dec_raddr),
          .dec_rdata(dec_rdata),
          .m_valid  (m_frm_valid),
          .m_data   (m_frm_data),
          .m_erase  (m_frm_erase),
          .m_known  (m_frm_known),
          .m_ref    (m_frm_ref),
          .m_start  (m_frm_start)
      );

      // Turn requests to the CPR, one per clock. A second confirmation for
      // the same output before its request leaves is added to it, because
      // only the sum of the turns matters. A request waits while the
      // polarization it came from is not trusted, and a restart of the
      // checks drops it, so that chance turns of a misaligned stream never
      // reach the CPR.
      reg [1:0] req_pending_reg;
      reg [3:0] req_turn_reg;
      reg req_last_reg;
      reg slip_valid_reg;
      reg slip_pol_reg;
      reg [1:0] slip_turn_reg;
      wire [1:0] ready = req_pending_reg & trusted;
      wire [1:0] send;

      assign send[0] = ready[0] && (!ready[1] || req_last_reg);
      assign send[1] = ready[1] && !send[0];

      always @(posedge clk) begin : requests
        integer q;
        if (clear) begin
          req_pending_reg <= 2'b00;
          req_turn_reg <= 4'd0;
          // taken as last served, so output 0 goes first
          req_last_reg <= 1'b1;
          slip_valid_reg <= 1'b0;
          sent_reg <= 4'd0;
        end else begin
          for (q = 0; q < 2; q = q + 1) begin
            if (drop) begin
              req_pending_reg[q]   <= 1'b0;
              req_turn_reg[q*2+:2] <= 2'd0;
            end else if (found_cpr[q]) begin
              req_pending_reg[q]   <= 1'b1;
              req_turn_reg[q*2+:2] <= (send[q] ? 2'd0 : req_turn_reg[q*2+:2]) + cpr_turn[q*2+:2];
            end else if (send[q]) begin
              req_pending_reg[q]   <= 1'b0;
              req_turn_reg[q*2+:2] <= 2'd0;
            end
            if (send[q]) begin
              sent_reg[q*2+:2] <= sent_reg[q*2+:2] + req_turn_reg[q*2+:2];
            end
          end
          if (send != 2'b00) begin
            req_last_reg <= send[1];
          end
          slip_valid_reg <= (send != 2'b00);
        end
        slip_pol_reg  <= send[1];
        slip_turn_reg <= send[1] ? req_turn_reg[3:2] : req_turn_reg[1:0];
      end

      assign m_slip_valid = slip_valid_reg;
      assign m_slip_pol   = slip_pol_reg;
      assign m_slip_turn  = slip_turn_reg;
    end else begin : g_direct
      assign m_frm_valid = align_valid;
      assign m_frm_data = align_data;
      assign m_frm_erase = align_erase;
      assign m_frm_known = align_known;
      assign m_frm_ref = align_ref;
      assign m_frm_start = align_start;
      assign slip_counted = 2'b00;
      assign m_slip_valid = 1'b0;
      assign m_slip_pol = 1'b0;
      assign m_slip_turn = 2'd0;
    end
  endgenerate

  // frequency correction requests
  reg [HOLD_W-1:0] hold_reg;
  reg request_reg;
  reg request_minus_reg;
  reg fcorr_valid_reg;
  reg fcorr_sign_reg;

  always @(posedge clk) begin
    if (clear || !frame_states) begin
      hold_reg <= {HOLD_W{1'b0}};
      request_reg <= 1'b0;
    end else begin
      request_reg <= 1'b0;
      if (beat_valid) begin
        if (hold_reg != {HOLD_W{1'b0}}) begin
          hold_reg <= hold_reg - 1'b1;
        end else if (ramp[0] || ramp[1]) begin
          hold_reg <= HOLD_BEATS;
          request_reg <= 1'b1;
        end
      end
    end
    request_minus_reg <= ramp[0] ? ramp_minus[0] : ramp_minus[1];
  end

  always @(posedge clk) begin
    if (~rst_n_reg) begin
      fcorr_valid_reg <= 1'b0;
    end else begin
      fcorr_valid_reg <= request_reg;
    end
    fcorr_sign_reg <= request_minus_reg;
  end

  // status
  reg lost_reg;
  reg sync_reg;
  reg loss_reg;
  reg degen_reg;
  reg swap_reg;
  reg [1:0] conj_reg;
  reg [1:0] tb_sync_reg;
  reg [2*DVK_SF_W-1:0] tb_offset_reg;

  always @(posedge clk) begin
    if (clear) begin
      lost_reg <= 1'b0;
      sync_reg <= 1'b0;
      loss_reg <= 1'b0;
      degen_reg <= 1'b0;
      swap_reg <= 1'b0;
      conj_reg <= 2'd0;
      tb_sync_reg <= 2'd0;
      tb_offset_reg <= {(2 * DVK_SF_W) {1'b0}};
    end else begin
      lost_reg <= sync_now & (|lost);
      loss_reg <= lost_reg;
      sync_reg <= sync_now;
      degen_reg <= degen_now;
      swap_reg <= swap;
      conj_reg <= conj;
      tb_sync_reg <= {in_sync[1] & (word[1] == ~swap), in_sync[0] & (word[0] == swap)};
      tb_offset_reg <= {offset_reg[1], offset_reg[0]};
    end
  end

  assign m_tb_offset = tb_offset_reg;
  assign m_tb_swap = swap_reg;
  assign m_tb_conj = conj_reg;
  assign m_tb_sync = tb_sync_reg;
  assign m_fcorr_valid = fcorr_valid_reg;
  assign m_fcorr_sign = fcorr_sign_reg;
  assign frm_sync = sync_reg;
  assign frm_loss = loss_reg;
  assign frm_degen = degen_reg;
  assign frm_slip = slip_counted;

endmodule
