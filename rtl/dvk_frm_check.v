// Known-symbol checks of the frame unit. Every known symbol of the aligned
// stream is sorted by its quadrant turn against the expected point, the
// sorts are counted per 32-symbol slot, and a small state machine per output
// polarization turns the slot checks into slip confirmations, a release
// window and a misalignment flag. One decision per slot (erase and quadrant
// correction) is written to a table that the hold output reads, and each
// confirmation becomes a turn request for the CPR output that feeds the
// polarization. A slot with a CPR winner jump is erased with the slot after it,
// and a running mean of the known amplitude outside its bounds fails the
// slot's check for the release.
module dvk_frm_check #(
    parameter integer SPC    = 8,
    parameter integer SYM_W  = 10,
    parameter integer BEAT_W = 10
) (
    clk,
    clear,
    cfg_mod,
    s_valid,
    s_beat,
    s_sync,
    s_swap,
    s_conj,
    s_sent,
    s_data,
    s_erase,
    s_known,
    s_ref,
    s_blind,
    s_tag,
    s_jump,
    dec_re,
    dec_raddr,
    dec_rdata,
    m_confirm,
    m_counted,
    m_confirm_turn,
    m_request,
    m_request_turn,
    m_trusted,
    m_drop
);

  `include "dvk_defs.vh"

  // slot geometry
  `include "dvk_frm_slot.vh"
  localparam integer GROUP_LANES = (SPC >= SLOT) ? SLOT : SPC;
  localparam integer BEATS_PER_SLOT = (SPC >= SLOT) ? 1 : (SLOT / SPC);
  localparam integer BPS_W = (BEATS_PER_SLOT > 1) ? $clog2(BEATS_PER_SLOT) : 1;

  input wire clk;
  input wire clear;
  input wire [1:0] cfg_mod;
  input wire s_valid;
  input wire [BEAT_W-1:0] s_beat;
  input wire s_sync;
  input wire s_swap;
  input wire [1:0] s_conj;
  input wire [3:0] s_sent;
  input wire [SPC*4*SYM_W-1:0] s_data;
  input wire [2*SPC-1:0] s_erase;
  input wire [2*SPC-1:0] s_known;
  input wire [4*SPC-1:0] s_ref;
  input wire [2*SPC-1:0] s_blind;
  input wire [4*SPC-1:0] s_tag;
  input wire [2*SPC-1:0] s_jump;
  input wire dec_re;
  input wire [DEC_A_W-1:0] dec_raddr;
  output wire [6*GROUPS-1:0] dec_rdata;
  output wire [1:0] m_confirm;
  output wire [1:0] m_counted;
  output wire [3:0] m_confirm_turn;
  output wire [1:0] m_request;
  output wire [3:0] m_request_turn;
  output wire [1:0] m_trusted;
  output reg m_drop;

  // release windows
  localparam integer WIN_MAX = 40;
  localparam integer CNT_W = 6;
  localparam integer BUCKETS = 18;
  localparam integer AIDED = 16;
  localparam integer ERASED = 17;
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] TRAIN_MIN = 6'd28;
  localparam [COUNT_W-1:0] PILOT_MIN = 6'd1;
  localparam integer CLEAR_INT = 4 * DVK_GRID_64QAM;
  localparam signed [SYM_W-1:0] CLEAR_64QAM = CLEAR_INT[SYM_W-1:0];

  localparam integer COUNT_LAT = 3;

  // scale check: level and spread means of the known amplitude |I| + |Q|
  localparam integer AMP_W = SYM_W + 1;
  localparam integer SCALE_SHIFT = 3;
  localparam integer SPREAD_SHIFT = 5;
  localparam integer LEVEL_W = AMP_W + SCALE_SHIFT;
  localparam integer SPREAD_W = AMP_W + SPREAD_SHIFT;
  localparam integer NOMINAL_16QAM = (2 * DVK_CORNER_16QAM) << SCALE_SHIFT;
  localparam integer NOMINAL_64QAM = (2 * DVK_CORNER_64QAM) << SCALE_SHIFT;
  localparam integer SPREAD_16QAM = ((2 * DVK_CORNER_16QAM) << SPREAD_SHIFT) >> 3;
  localparam integer SPREAD_64QAM = ((2 * DVK_CORNER_64QAM) << SPREAD_SHIFT) >> 4;
  localparam [LEVEL_W-1:0] LEVEL_16QAM = NOMINAL_16QAM[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_64QAM = NOMINAL_64QAM[LEVEL_W-1:0];
  localparam [SPREAD_W-1:0] START_16QAM = SPREAD_16QAM[SPREAD_W-1:0];
  localparam [SPREAD_W-1:0] START_64QAM = SPREAD_64QAM[SPREAD_W-1:0];

  genvar o;
  genvar j;
  genvar g;
  genvar k;

  reg [1:0] mod_reg;

  always @(posedge clk) begin
    if (clear) begin
      mod_reg <= DVK_MOD_QPSK;
    end else begin
      mod_reg <= cfg_mod;
    end
  end

  wire use_clear = (mod_reg == DVK_MOD_64QAM);

  // Per-lane sort into buckets 4k + e (blind turn e under correction k), 16
  // (pilot-aided good) and 17 (erased). The turn is taken on the symbol turned
  // by each correction, because a symbol with a zero component does not step
  // one quadrant per quarter turn, so the four corrections cannot share one
  // set of turn counts.
  reg [BUCKETS*2*SPC-1:0] bucket_reg;

  generate
    for (j = 0; j < 2 * SPC; j = j + 1) begin : g_lane
      wire signed [SYM_W-1:0] sym_i = s_data[j*2*SYM_W+:SYM_W];
      wire signed [SYM_W-1:0] sym_q = s_data[j*2*SYM_W+SYM_W+:SYM_W];
      wire [1:0] quad_sym = {sym_q[SYM_W-1], sym_i[SYM_W-1] ^ sym_q[SYM_W-1]};
      wire [1:0] quad_ref = {s_ref[2*j+1], s_ref[2*j] ^ s_ref[2*j+1]};
      wire [1:0] turn_raw = quad_sym - quad_ref;
      wire clear_i = (sym_i >= CLEAR_64QAM) || (sym_i <= -CLEAR_64QAM);
      wire clear_q = (sym_q >= CLEAR_64QAM) || (sym_q <= -CLEAR_64QAM);
      wire usable = s_known[j] && !s_erase[j] && (!use_clear || (clear_i && clear_q));

      // sign bits of the symbol turned by -pi/2 times 0 to 3
      wire neg_i = sym_i[SYM_W-1];
      wire neg_q = sym_q[SYM_W-1];
      wire pos_i = !neg_i && (sym_i != {SYM_W{1'b0}});
      wire pos_q = !neg_q && (sym_q != {SYM_W{1'b0}});
      wire [7:0] turned_signs = {neg_i, pos_q, pos_q, pos_i, pos_i, neg_q, neg_q, neg_i};

      for (k = 0; k < 4; k = k + 1) begin : g_corr
        localparam [1:0] CORR = k;
        wire [1:0] turns = CORR - s_tag[2*j+:2];
        wire [1:0] signs = turned_signs[2*turns+:2];
        wire [1:0] quad = {signs[1], signs[0] ^ signs[1]};
        wire [1:0] turn = quad - quad_ref;

        always @(posedge clk) begin
          bucket_reg[(4*k+0)*2*SPC+j] <= usable && s_blind[j] && (turn == 2'd0);
          bucket_reg[(4*k+1)*2*SPC+j] <= usable && s_blind[j] && (turn == 2'd1);
          bucket_reg[(4*k+2)*2*SPC+j] <= usable && s_blind[j] && (turn == 2'd2);
          bucket_reg[(4*k+3)*2*SPC+j] <= usable && s_blind[j] && (turn == 2'd3);
        end
      end

      always @(posedge clk) begin
        bucket_reg[AIDED*2*SPC+j]  <= usable && !s_blind[j] && (turn_raw == 2'd0);
        bucket_reg[ERASED*2*SPC+j] <= s_known[j] && s_erase[j];
      end
    end
  endgenerate

  // amplitude of the first symbol of each group
  reg [2*GROUPS*AMP_W-1:0] amp_reg;

  generate
    for (o = 0; o < 2; o = o + 1) begin : g_apol
      for (g = 0; g < GROUPS; g = g + 1) begin : g_agroup
        localparam integer LANE = o * SPC + g * GROUP_LANES;
        wire signed [SYM_W-1:0] sym_i = s_data[LANE*2*SYM_W+:SYM_W];
        wire signed [SYM_W-1:0] sym_q = s_data[LANE*2*SYM_W+SYM_W+:SYM_W];
        wire [SYM_W-1:0] mag_i = sym_i[SYM_W-1] ? (~sym_i + 1'b1) : sym_i;
        wire [SYM_W-1:0] mag_q = sym_q[SYM_W-1] ? (~sym_q + 1'b1) : sym_q;
        always @(posedge clk) begin
          amp_reg[(o*GROUPS+g)*AMP_W+:AMP_W] <= {1'b0, mag_i} + {1'b0, mag_q};
        end
      end
    end
  endgenerate

  // winner jumps per polarization and group
  reg [2*GROUPS-1:0] jump_reg;

  generate
    for (o = 0; o < 2; o = o + 1) begin : g_jpol
      for (g = 0; g < GROUPS; g = g + 1) begin : g_jgroup
        always @(posedge clk) begin
          jump_reg[o*GROUPS+g] <= |s_jump[o*SPC+g*GROUP_LANES+:GROUP_LANES];
        end
      end
    end
  endgenerate

  // slot of each group from the superframe beat
  reg [GROUPS*SLOT_W-1:0] slot_reg;
  reg first_reg;
  reg last_reg;
  reg valid_reg;
  reg sync_reg;
  reg swap_reg;
  reg [1:0] conj_reg;

  generate
    if (SPC > SLOT) begin : g_two
      // the beat holds slots 2m and 2m + 1
      always @(posedge clk) begin
        slot_reg <= {s_beat[SLOT_W-2:0], 1'b1, s_beat[SLOT_W-2:0], 1'b0};
      end
    end else if (SPC == SLOT) begin : g_one
      always @(posedge clk) begin
        slot_reg <= s_beat[SLOT_W-1:0];
      end
    end

    if (SPC >= SLOT) begin : g_wide
      always @(posedge clk) begin
        first_reg <= 1'b1;
        last_reg  <= 1'b1;
      end
    end else begin : g_narrow
      wire [BPS_W-1:0] phase = s_beat[BPS_W-1:0];
      always @(posedge clk) begin
        slot_reg  <= s_beat[BPS_W+:SLOT_W];
        first_reg <= (phase == {BPS_W{1'b0}});
        last_reg  <= (phase == BEATS_PER_SLOT[BPS_W-1:0] - 1'b1);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= s_valid;
    end
    sync_reg <= s_sync;
    swap_reg <= s_swap;
    conj_reg <= s_conj;
  end

  // counts per polarization, group and bucket
  wire [2*GROUPS*BUCKETS*COUNT_W-1:0] count_w;

  generate
    for (o = 0; o < 2; o = o + 1) begin : g_cpol
      for (g = 0; g < GROUPS; g = g + 1) begin : g_cgroup
        for (k = 0; k < BUCKETS; k = k + 1) begin : g_cbucket
          localparam integer BASE = k * 2 * SPC + o * SPC + g * GROUP_LANES;
          localparam integer AT = ((o * GROUPS + g) * BUCKETS + k) * COUNT_W;
          wire [63:0] bits = {{(64 - GROUP_LANES) {1'b0}}, bucket_reg[BASE+:GROUP_LANES]};
          // a group holds at most 32 lanes, so the top bit of the count is 0
          /* verilator lint_off UNUSEDSIGNAL */
          wire [ 6:0] total;
          /* verilator lint_on UNUSEDSIGNAL */

          dvk_frm_popcount u_count (
              .clk  (clk),
              .bits (bits),
              .count(total)
          );

          assign count_w[AT+:COUNT_W] = total[COUNT_W-1:0];
        end
      end
    end
  endgenerate

  // beat information alongside the counts
  reg [COUNT_LAT-1:0] cnt_valid_pipe_reg;
  reg [COUNT_LAT-1:0] cnt_sync_pipe_reg;
  reg [COUNT_LAT-1:0] cnt_swap_pipe_reg;
  reg [2*COUNT_LAT-1:0] cnt_conj_pipe_reg;
  reg [COUNT_LAT-1:0] cnt_first_pipe_reg;
  reg [COUNT_LAT-1:0] cnt_last_pipe_reg;
  reg [GROUPS*SLOT_W-1:0] cnt_slot_pipe_reg[0:COUNT_LAT-1];
  reg [2*GROUPS-1:0] cnt_jump_pipe_reg[0:COUNT_LAT-1];
  reg [2*GROUPS*AMP_W-1:0] cnt_amp_pipe_reg[0:COUNT_LAT-1];

  always @(posedge clk) begin : count_side
    integer s;
    if (clear) begin
      cnt_valid_pipe_reg <= {COUNT_LAT{1'b0}};
    end else begin
      cnt_valid_pipe_reg <= {cnt_valid_pipe_reg[COUNT_LAT-2:0], valid_reg};
    end
    cnt_sync_pipe_reg <= {cnt_sync_pipe_reg[COUNT_LAT-2:0], sync_reg};
    cnt_swap_pipe_reg <= {cnt_swap_pipe_reg[COUNT_LAT-2:0], swap_reg};
    cnt_conj_pipe_reg <= {cnt_conj_pipe_reg[2*COUNT_LAT-3:0], conj_reg};
    cnt_first_pipe_reg <= {cnt_first_pipe_reg[COUNT_LAT-2:0], first_reg};
    cnt_last_pipe_reg <= {cnt_last_pipe_reg[COUNT_LAT-2:0], last_reg};
    cnt_slot_pipe_reg[0] <= slot_reg;
    cnt_jump_pipe_reg[0] <= jump_reg;
    cnt_amp_pipe_reg[0] <= amp_reg;
    for (s = 1; s < COUNT_LAT; s = s + 1) begin
      cnt_slot_pipe_reg[s] <= cnt_slot_pipe_reg[s-1];
      cnt_jump_pipe_reg[s] <= cnt_jump_pipe_reg[s-1];
      cnt_amp_pipe_reg[s]  <= cnt_amp_pipe_reg[s-1];
    end
  end

  wire cnt_valid = cnt_valid_pipe_reg[COUNT_LAT-1];
  wire cnt_sync = cnt_sync_pipe_reg[COUNT_LAT-1];
  wire cnt_swap = cnt_swap_pipe_reg[COUNT_LAT-1];
  wire [1:0] cnt_conj = cnt_conj_pipe_reg[2*COUNT_LAT-1-:2];
  wire cnt_first = cnt_first_pipe_reg[COUNT_LAT-1];
  wire cnt_last = cnt_last_pipe_reg[COUNT_LAT-1];
  wire [GROUPS*SLOT_W-1:0] cnt_slot = cnt_slot_pipe_reg[COUNT_LAT-1];
  wire [2*GROUPS-1:0] cnt_jump = cnt_jump_pipe_reg[COUNT_LAT-1];
  wire [2*GROUPS*AMP_W-1:0] cnt_amp = cnt_amp_pipe_reg[COUNT_LAT-1];

  // slot totals over the beats of a slot
  reg [2*GROUPS*BUCKETS*COUNT_W-1:0] acc_reg;
  reg [2*GROUPS*BUCKETS*COUNT_W-1:0] total_reg;
  reg acc_whole_reg;
  reg tot_whole_reg;
  reg tot_valid_reg;
  reg tot_sync_reg;
  reg tot_swap_reg;
  reg [1:0] tot_conj_reg;
  reg tot_last_reg;
  reg [GROUPS*SLOT_W-1:0] tot_slot_reg;

  generate
    for (k = 0; k < 2 * GROUPS * BUCKETS; k = k + 1) begin : g_acc
      wire [COUNT_W-1:0] sum = (cnt_first ? {COUNT_W{1'b0}} : acc_reg[k*COUNT_W+:COUNT_W]) +
          count_w[k*COUNT_W+:COUNT_W];
      always @(posedge clk) begin
        if (clear) begin
          acc_reg[k*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (cnt_valid) begin
          acc_reg[k*COUNT_W+:COUNT_W] <= sum;
        end
        total_reg[k*COUNT_W+:COUNT_W] <= sum;
      end
    end
  endgenerate

  // a slot that began before sync has no check
  wire whole = (cnt_first || acc_whole_reg) && cnt_sync;

  // winner jumps over the beats of a slot
  reg [2*GROUPS-1:0] acc_jump_reg;
  reg [2*GROUPS-1:0] tot_jump_reg;
  reg [2*GROUPS-1:0] cls_jump_reg;
  wire [2*GROUPS-1:0] jump_sum = (cnt_first ? {(2 * GROUPS) {1'b0}} : acc_jump_reg) | cnt_jump;

  always @(posedge clk) begin
    if (clear) begin
      acc_jump_reg <= {(2 * GROUPS) {1'b0}};
    end else if (cnt_valid) begin
      acc_jump_reg <= jump_sum;
    end
    tot_jump_reg <= jump_sum;
    cls_jump_reg <= tot_jump_reg;
  end

  // amplitude of the slot's first symbol, kept over its beats
  reg [2*GROUPS*AMP_W-1:0] acc_amp_reg;
  reg [2*GROUPS*AMP_W-1:0] tot_amp_reg;
  reg [2*GROUPS*AMP_W-1:0] cls_amp_reg;

  always @(posedge clk) begin
    if (cnt_valid && cnt_first) begin
      acc_amp_reg <= cnt_amp;
    end
    tot_amp_reg <= cnt_first ? cnt_amp : acc_amp_reg;
    cls_amp_reg <= tot_amp_reg;
  end

  always @(posedge clk) begin
    if (clear) begin
      acc_whole_reg <= 1'b0;
    end else if (cnt_valid) begin
      acc_whole_reg <= whole;
    end
    tot_whole_reg <= whole;
  end

  always @(posedge clk) begin
    if (clear) begin
      tot_valid_reg <= 1'b0;
    end else begin
      tot_valid_reg <= cnt_valid;
    end
    tot_sync_reg <= cnt_sync;
    tot_swap_reg <= cnt_swap;
    tot_conj_reg <= cnt_conj;
    tot_last_reg <= cnt_last;
    tot_slot_reg <= cnt_slot;
  end

  // slot outcome under each of the four corrections
  reg [2*GROUPS*4-1:0] good_reg;
  reg [2*GROUPS-1:0] erased_reg;
  reg [2*GROUPS*4-1:0] turned_reg;
  reg [2*GROUPS*4*2-1:0] turn_reg;
  reg cls_whole_reg;
  reg cls_valid_reg;
  reg cls_sync_reg;
  reg cls_swap_reg;
  reg [1:0] cls_conj_reg;
  reg cls_last_reg;
  reg [GROUPS*SLOT_W-1:0] cls_slot_reg;

  generate
    for (o = 0; o < 2; o = o + 1) begin : g_kpol
      for (g = 0; g < GROUPS; g = g + 1) begin : g_kgroup
        localparam integer AT = (o * GROUPS + g) * BUCKETS * COUNT_W;
        wire [ SLOT_W-1:0] slot = tot_slot_reg[g*SLOT_W+:SLOT_W];
        wire [COUNT_W-1:0] need = (slot < 2) ? TRAIN_MIN : PILOT_MIN;
        wire [COUNT_W-1:0] pilot_good = total_reg[AT+AIDED*COUNT_W+:COUNT_W];
        wire [COUNT_W-1:0] erased = total_reg[AT+ERASED*COUNT_W+:COUNT_W];

        always @(posedge clk) begin
          erased_reg[o*GROUPS+g] <= (erased != {COUNT_W{1'b0}});
        end

        for (k = 0; k < 4; k = k + 1) begin : g_corr
          localparam integer CI = (o * GROUPS + g) * 4 + k;
          wire [COUNT_W-1:0] n0 = total_reg[AT+(4*k+0)*COUNT_W+:COUNT_W];
          wire [COUNT_W-1:0] n1 = total_reg[AT+(4*k+1)*COUNT_W+:COUNT_W];
          wire [COUNT_W-1:0] n2 = total_reg[AT+(4*k+2)*COUNT_W+:COUNT_W];
          wire [COUNT_W-1:0] n3 = total_reg[AT+(4*k+3)*COUNT_W+:COUNT_W];
          wire is_good = ((n0 + pilot_good) >= need);
          wire t1 = (n1 >= need);
          wire t2 = (n2 >= need);
          wire t3 = (n3 >= need);

          always @(posedge clk) begin
            good_reg[CI] <= is_good;
            turned_reg[CI] <= !is_good && (t1 || t2 || t3);
            turn_reg[CI*2+:2] <= t1 ? 2'd1 : (t2 ? 2'd2 : 2'd3);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      cls_valid_reg <= 1'b0;
    end else begin
      cls_valid_reg <= tot_valid_reg;
    end
    cls_sync_reg  <= tot_sync_reg;
    cls_swap_reg  <= tot_swap_reg;
    cls_conj_reg  <= tot_conj_reg;
    cls_whole_reg <= tot_whole_reg;
    cls_last_reg  <= tot_last_reg;
    cls_slot_reg  <= tot_slot_reg;
  end

  // window size and allowed failures of the modulation
  reg [CNT_W-1:0] window_len;
  reg [CNT_W-1:0] allowed;

  always @(*) begin
    case (mod_reg)
      DVK_MOD_16QAM: begin
        window_len = 6'd20;
        allowed = 6'd0;
      end
      DVK_MOD_64QAM: begin
        window_len = 6'd10;
        allowed = 6'd0;
      end
      default: begin
        window_len = 6'd40;
        allowed = 6'd8;
      end
    endcase
  end

  // nominal level and starting spread, no scale check for QPSK
  reg scale_on;
  reg [LEVEL_W-1:0] scale_nominal;
  reg [SPREAD_W-1:0] spread_start;

  always @(*) begin
    scale_on = 1'b1;
    case (mod_reg)
      DVK_MOD_16QAM: begin
        scale_nominal = LEVEL_16QAM;
        spread_start  = START_16QAM;
      end
      DVK_MOD_64QAM: begin
        scale_nominal = LEVEL_64QAM;
        spread_start  = START_64QAM;
      end
      default: begin
        scale_on = 1'b0;
        scale_nominal = {LEVEL_W{1'b0}};
        spread_start = {SPREAD_W{1'b0}};
      end
    endcase
  end

  // fixed part of the scale bound, 1/32 of the nominal level
  wire [SPREAD_W-1:0] scale_margin = {
    {(SPREAD_W - LEVEL_W + 5) {1'b0}}, scale_nominal[LEVEL_W-1:5]
  };

  wire restart = clear || (cls_valid_reg && !cls_sync_reg);
  wire step = cls_valid_reg && cls_sync_reg && cls_last_reg;

  // slip, release and misalignment per output polarization
  wire [2*GROUPS-1:0] dec_erase;
  wire [4*GROUPS-1:0] dec_corr;
  reg dec_we_reg;
  reg [GROUPS*SLOT_W-1:0] dec_slot_reg;
  wire [1:0] trusted;

  generate
    for (o = 0; o < 2; o = o + 1) begin : g_fsm
      // A new sync starts from the turns that have left for the CPR output
      // now feeding this polarization, seen through its conjugation.
      localparam [0:0] O_BIT = o;
      wire source = cls_swap_reg ^ O_BIT;
      wire [1:0] sent = s_sent[source*2+:2];
      wire [1:0] start_corr = cls_conj_reg[o] ? (2'd0 - sent) : sent;
      reg fresh_reg;
      reg released_reg;
      reg trusted_reg;
      reg pend_reg;
      reg [1:0] pend_turn_reg;
      reg [1:0] corr_reg;
      reg [WIN_MAX-1:0] fail_reg;
      reg [WIN_MAX-1:0] hard_reg;
      reg [CNT_W-1:0] fail_cnt_reg;
      reg [CNT_W-1:0] hard_cnt_reg;
      reg [WIN_MAX:0] slip_erase_reg;
      reg [WIN_MAX+1:0] jump_hist_reg;
      reg [2*(WIN_MAX+1)-1:0] slot_corr_reg;
      reg misaligned_reg;
      reg train0_good_reg;
      reg [CNT_W-1:0] since_good_reg;
      reg [LEVEL_W-1:0] level_reg;
      reg [SPREAD_W-1:0] spread_reg;
      reg [AMP_W-1:0] previous_reg;
      reg [GROUPS-1:0] erase_out_reg;
      reg [2*GROUPS-1:0] corr_out_reg;
      reg confirm_reg;
      reg counted_reg;
      reg [1:0] confirm_turn_reg;

      always @(posedge clk) begin : slot_steps
        integer n;
        reg pend;
        reg [1:0] pend_turn;
        reg [1:0] corr;
        reg [WIN_MAX-1:0] fail;
        reg [WIN_MAX-1:0] hard;
        reg [CNT_W-1:0] fail_cnt;
        reg [CNT_W-1:0] hard_cnt;
        reg [WIN_MAX:0] slip_erase;
        reg [WIN_MAX+1:0] jump_hist;
        reg [2*(WIN_MAX+1)-1:0] slot_corr;
        reg misaligned;
        reg train0_good;
        reg [CNT_W-1:0] since_good;
        reg [LEVEL_W-1:0] level;
        reg [SPREAD_W-1:0] spread;
        reg [AMP_W-1:0] previous;
        reg [AMP_W-1:0] amp;
        reg [AMP_W-1:0] amp_step;
        reg [SPREAD_W-1:0] bound;
        reg [LEVEL_W-1:0] deviation;
        reg scale_bad;
        integer back;
        reg no_check;
        reg [3:0] goods;
        reg [3:0] turneds;
        reg [7:0] turns;
        reg good;
        reg turned;
        reg [1:0] turn;
        reg bad;
        reg confirm;
        reg leave_fail;
        reg leave_hard;
        reg [SLOT_W-1:0] slot;
        reg [GROUPS-1:0] erase_out;
        reg [2*GROUPS-1:0] corr_out;
        reg confirm_any;
        reg counted_any;
        reg [1:0] confirm_turn;
        reg released;

        pend = pend_reg;
        pend_turn = pend_turn_reg;
        corr = fresh_reg ? start_corr : corr_reg;
        fail = fail_reg;
        hard = hard_reg;
        fail_cnt = fail_cnt_reg;
        hard_cnt = hard_cnt_reg;
        slip_erase = slip_erase_reg;
        jump_hist = jump_hist_reg;
        slot_corr = fresh_reg ? {(WIN_MAX + 1) {start_corr}} : slot_corr_reg;
        released = released_reg;
        misaligned = misaligned_reg;
        train0_good = train0_good_reg;
        since_good = since_good_reg;
        level = level_reg;
        spread = spread_reg;
        previous = previous_reg;
        erase_out = {GROUPS{1'b1}};
        corr_out = {(2 * GROUPS) {1'b0}};
        confirm_any = 1'b0;
        counted_any = 1'b0;
        confirm_turn = 2'd0;

        for (n = 0; n < GROUPS; n = n + 1) begin
          slot = cls_slot_reg[n*SLOT_W+:SLOT_W];
          goods = good_reg[(o*GROUPS+n)*4+:4];
          turneds = turned_reg[(o*GROUPS+n)*4+:4];
          turns = turn_reg[(o*GROUPS+n)*8+:8];
          no_check = !cls_whole_reg || erased_reg[o*GROUPS+n];
          good = goods[corr] && !no_check;
          turned = turneds[corr] && !no_check;
          turn = turns[{corr, 1'b0}+:2];
          bad = !good && !turned && !no_check;
          confirm = pend && turned && (turn == pend_turn);

          // level and spread of the known amplitude, bound from the spread before this slot
          amp = cls_amp_reg[(o*GROUPS+n)*AMP_W+:AMP_W];
          scale_bad = 1'b0;
          if (scale_on && !no_check) begin
            bound = scale_margin + (spread >> 2);
            amp_step = (amp >= previous) ? (amp - previous) : (previous - amp);
            spread = spread + {{(SPREAD_W - AMP_W) {1'b0}}, amp_step} - (spread >> SPREAD_SHIFT);
            previous = amp;
            level = level + {{(LEVEL_W - AMP_W) {1'b0}}, amp} - (level >> SCALE_SHIFT);
            deviation = (level >= scale_nominal) ? (level - scale_nominal) : (scale_nominal - level);
            scale_bad = {{(SPREAD_W - LEVEL_W) {1'b0}}, deviation} > bound;
          end

          // a suspect that a real check leaves unconfirmed is a hard failure
          if (pend && !confirm && !no_check) begin
            hard[0]  = 1'b1;
            hard_cnt = hard_cnt + 1'b1;
          end

          // erase back to the last good check, which since_good slots back
          if (confirm) begin
            corr = corr + pend_turn;
            for (back = 0; back <= WIN_MAX; back = back + 1) begin
              if (back <= since_good) begin
                slip_erase[back] = 1'b1;
              end
            end
            slot_corr[1:0] = corr;
            confirm_any = 1'b1;
            counted_any = counted_any || !misaligned;
            confirm_turn = pend_turn;
          end
          pend = turned && !confirm;
          pend_turn = turn;

          // slot k enters the windows
          leave_fail = fail[window_len-1'b1];
          leave_hard = hard[window_len-1'b1];
          fail = {fail[WIN_MAX-2:0], !good || scale_bad};
          hard = {hard[WIN_MAX-2:0], bad};
          fail_cnt = fail_cnt + {{(CNT_W - 1) {1'b0}}, !good || scale_bad} -
              {{(CNT_W - 1) {1'b0}}, leave_fail};
          hard_cnt = hard_cnt + {{(CNT_W - 1) {1'b0}}, bad} - {{(CNT_W - 1) {1'b0}}, leave_hard};
          slip_erase = {slip_erase[WIN_MAX-1:0], 1'b0};
          jump_hist = {jump_hist[WIN_MAX:0], cls_jump_reg[o*GROUPS+n]};
          slot_corr = {slot_corr[2*WIN_MAX-1:0], corr};
          if (good) begin
            since_good = {CNT_W{1'b0}};
          end else if (since_good != WIN_MAX[CNT_W-1:0]) begin
            since_good = since_good + 1'b1;
          end

          // training word and misalignment
          if (slot == 8'd0) begin
            train0_good = good;
          end
          if (((slot < 8'd2) && bad) || (hard_cnt > allowed)) begin
            misaligned = 1'b1;
          end else if ((slot == 8'd1) && good && train0_good) begin
            misaligned = 1'b0;
          end

          // decision for slot k - W
          erase_out[n] = (fail_cnt > allowed) || slip_erase[window_len] || misaligned ||
              jump_hist[window_len] || jump_hist[window_len+1'b1];
          corr_out[2*n+:2] = slot_corr[2*window_len+:2];
          released = released || !erase_out[n];
        end

        if (clear) begin
          corr_reg <= 2'd0;
        end else if (step) begin
          corr_reg <= corr;
        end
        if (restart) begin
          fresh_reg <= 1'b1;
          released_reg <= 1'b0;
          trusted_reg <= 1'b0;
          pend_reg <= 1'b0;
          pend_turn_reg <= 2'd0;
          fail_reg <= {WIN_MAX{1'b1}};
          hard_reg <= {WIN_MAX{1'b0}};
          fail_cnt_reg <= window_len;
          hard_cnt_reg <= {CNT_W{1'b0}};
          slip_erase_reg <= {(WIN_MAX + 1) {1'b0}};
          jump_hist_reg <= {(WIN_MAX + 2) {1'b0}};
          misaligned_reg <= 1'b0;
          train0_good_reg <= 1'b0;
          since_good_reg <= WIN_MAX[CNT_W-1:0];
          level_reg <= scale_nominal;
          spread_reg <= spread_start;
          previous_reg <= scale_nominal[LEVEL_W-1:SCALE_SHIFT];
          confirm_reg <= 1'b0;
          counted_reg <= 1'b0;
        end else if (step) begin
          fresh_reg <= 1'b0;
          released_reg <= released;
          trusted_reg <= released && !misaligned;
          pend_reg <= pend;
          pend_turn_reg <= pend_turn;
          fail_reg <= fail;
          hard_reg <= hard;
          fail_cnt_reg <= fail_cnt;
          hard_cnt_reg <= hard_cnt;
          slip_erase_reg <= slip_erase;
          jump_hist_reg <= jump_hist;
          slot_corr_reg <= slot_corr;
          misaligned_reg <= misaligned;
          train0_good_reg <= train0_good;
          since_good_reg <= since_good;
          level_reg <= level;
          spread_reg <= spread;
          previous_reg <= previous;
          confirm_reg <= confirm_any;
          counted_reg <= counted_any;
        end else begin
          confirm_reg <= 1'b0;
          counted_reg <= 1'b0;
        end
        erase_out_reg <= erase_out;
        corr_out_reg <= corr_out;
        confirm_turn_reg <= confirm_turn;
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_dec
        assign dec_erase[g*2+o] = erase_out_reg[g];
        assign dec_corr[(g*2+o)*2+:2] = corr_out_reg[2*g+:2];
      end
      assign m_confirm[o] = confirm_reg;
      assign m_counted[o] = counted_reg;
      assign m_confirm_turn[2*o+:2] = confirm_turn_reg;
      assign trusted[o] = trusted_reg;
    end
  endgenerate

  // turn requests per CPR output, with the swap and conjugation of the step
  reg req_swap_reg;
  reg [1:0] req_conj_reg;

  always @(posedge clk) begin
    if (clear) begin
      req_swap_reg <= 1'b0;
      req_conj_reg <= 2'd0;
    end else if (step) begin
      req_swap_reg <= cls_swap_reg;
      req_conj_reg <= cls_conj_reg;
    end
    m_drop <= restart;
  end

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_request
      localparam [0:0] P_BIT = k;
      wire feeds = req_swap_reg ^ P_BIT;
      wire [1:0] seen = m_confirm_turn[feeds*2+:2];
      assign m_request[k] = m_confirm[feeds];
      assign m_request_turn[k*2+:2] = req_conj_reg[feeds] ? (2'd0 - seen) : seen;
      assign m_trusted[k] = trusted[feeds];
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      dec_we_reg <= 1'b0;
    end else begin
      dec_we_reg <= step;
    end
    dec_slot_reg <= cls_slot_reg;
  end

  // decision table, one bank per group; slot k - W sits in the same bank as k
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_bank
      // the low bits of the slot number pick the bank, which is the group itself
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ SLOT_W-1:0] target = dec_slot_reg[g*SLOT_W+:SLOT_W] - {2'b00, window_len};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [DEC_A_W-1:0] waddr = target[SLOT_W-1-:DEC_A_W];

      dvk_ram_1r1w #(
          .ADDR_W(DEC_A_W),
          .DATA_W(6)
      ) u_table (
          .clk  (clk),
          .we   (dec_we_reg),
          .waddr(waddr),
          .wdata({dec_corr[(g*2+1)*2+:2], dec_erase[g*2+1], dec_corr[g*4+:2], dec_erase[g*2]}),
          .re   (dec_re),
          .raddr(dec_raddr),
          .rdata(dec_rdata[g*6+:6])
      );
    end
  endgenerate

endmodule
