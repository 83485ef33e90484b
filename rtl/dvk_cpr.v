// Carrier phase recovery by blind phase search. Every symbol is scaled by
// its polarization's gain, then scored at every test phase, the scores are
// summed over a 33-symbol window with running sums across beats, and the best
// phase is unwrapped by quadrant and applied. The gradient lanes' decisions leave before the unwrap, straight
// after the minimum, to keep the equalizer loop short. With cfg_pilots set,
// the main output comes from the pilot-aided path instead, K_PA beats later.
module dvk_cpr #(
    parameter integer SPC = 8,
    parameter integer QAM64_EN = 1
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    cfg_mod,
    cfg_pilots,
    cfg_pa_len,
    cfg_wj_en,
    cfg_wj_thr,
    s_sym_valid,
    s_sym_data,
    s_sym_beat,
    s_sym_suspect,
    s_sym_phasor,
    s_tb_offset,
    s_tb_swap,
    s_tb_conj,
    s_tb_sync,
    s_slip_valid,
    s_slip_pol,
    s_slip_turn,
    s_dmp_sig_pow,
    s_dmp_noise_var,
    m_sym_valid,
    m_sym_data,
    m_sym_beat,
    m_sym_suspect,
    m_sym_mode,
    m_sym_turn,
    m_sym_jump,
    m_dec_valid,
    m_dec_beat,
    m_dec_data,
    m_dec_phasor,
    m_res_valid,
    m_res_phase,
    m_scale,
    pa_mode
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [2-1:0] cfg_mod;
  input wire cfg_pilots;
  input wire [4-1:0] cfg_pa_len;
  input wire cfg_wj_en;
  input wire [5-1:0] cfg_wj_thr;
  input wire s_sym_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_sym_suspect;
  input wire [GRAD_LANES * 2 * DVK_PHS_W-1:0] s_sym_phasor;
  input wire [2 * DVK_SF_W-1:0] s_tb_offset;
  input wire s_tb_swap;
  input wire [2-1:0] s_tb_conj;
  input wire [2-1:0] s_tb_sync;
  input wire s_slip_valid;
  input wire s_slip_pol;
  input wire [2-1:0] s_slip_turn;
  input wire [2 * DVK_POW_W-1:0] s_dmp_sig_pow;
  input wire [2 * DVK_POW_W-1:0] s_dmp_noise_var;
  output wire m_sym_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_sym_data;
  output wire [DVK_BEAT_W-1:0] m_sym_beat;
  output wire m_sym_suspect;
  output wire m_sym_mode;
  output wire [2*2-1:0] m_sym_turn;
  output wire [2*SPC-1:0] m_sym_jump;
  output wire m_dec_valid;
  output wire [DVK_BEAT_W-1:0] m_dec_beat;
  output wire [2 * GRAD_LANES * 2 * DVK_SYM_W-1:0] m_dec_data;
  output wire [2 * GRAD_LANES * 2 * DVK_PHS_W-1:0] m_dec_phasor;
  output wire m_res_valid;
  output wire [DVK_RES_W-1:0] m_res_phase;
  output wire [2 * DVK_SCALE_W-1:0] m_scale;
  output wire [2-1:0] pa_mode;

  // search size and window geometry
  localparam integer TESTS = (QAM64_EN != 0) ? 32 : 16;
  localparam integer IDX_W = $clog2(TESTS);
  localparam integer LOG_P = $clog2(SPC);
  localparam integer HALF = 16;
  localparam integer AHEAD = (HALF + SPC - 1) / SPC;
  localparam integer AHEAD_DEC = (GRAD_LANES + HALF - 1) / SPC;
  localparam integer FAST = (AHEAD_DEC == 0) ? 1 : 0;
  localparam integer DEPTH = AHEAD + (HALF + SPC) / SPC;
  localparam integer SUM_W = 12;
  localparam integer DIST_W = 6;
  localparam integer CODE_W = 6;
  localparam integer SYM2_W = 2 * DVK_SYM_W;
  localparam integer PHS2_W = 2 * DVK_PHS_W;
  localparam integer DEC_PAY_W = PHS2_W + CODE_W + IDX_W;

  // pipeline depths
  localparam integer PREFIX_LAT = (LOG_P + 1) / 2;
  localparam integer MIN_LAT = (IDX_W + 1) / 2;
  localparam integer UNWRAP_LAT = 1 + (LOG_P + 2) / 2;
  localparam integer ROT_LAT = 4;
  localparam integer TO_WIN = 3 + PREFIX_LAT;
  localparam integer MAIN_TAIL = MIN_LAT + UNWRAP_LAT;
  localparam integer RES_SHIFT = DVK_RES_W - IDX_W - 2;
  localparam integer RES_MID_I = TESTS / 2;
  localparam [IDX_W+1:0] RES_MID = RES_MID_I[IDX_W+1:0];

  // local reset and configuration
  reg rst_n_reg;
  reg [1:0] mod_reg;
  reg pilots_reg;
  reg [3:0] pa_len_reg;
  reg wj_en_reg;
  reg [4:0] wj_thr_reg;
  reg [2*DVK_SF_W+5-1:0] tb_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end
  wire init = !rst_n_reg || acq_restart;

  // input scale
  // The product register of the scale is one clock in front of the symbol
  // input register, so the rest of the beat waits a clock beside it.
  wire [2*SPC*SYM2_W-1:0] scale_data;
  reg scale_valid_reg;
  reg [DVK_BEAT_W-1:0] scale_beat_reg;
  reg scale_suspect_reg;
  reg [GRAD_LANES*PHS2_W-1:0] scale_phasor_reg;

  dvk_cpr_scale #(
      .SPC     (SPC),
      .QAM64_EN(QAM64_EN)
  ) u_scale (
      .clk            (clk),
      .init           (init),
      .seq_state      (seq_state),
      .cfg_mod        (cfg_mod),
      .s_sym_valid    (s_sym_valid),
      .s_sym_suspect  (s_sym_suspect),
      .s_sym_data     (s_sym_data),
      .s_tb_swap      (s_tb_swap),
      .s_dmp_sig_pow  (s_dmp_sig_pow),
      .s_dmp_noise_var(s_dmp_noise_var),
      .m_sym_data     (scale_data),
      .m_scale        (m_scale)
  );

  always @(posedge clk) begin
    if (init) begin
      scale_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg <= s_sym_valid;
    end
  end

  always @(posedge clk) begin
    scale_beat_reg <= s_sym_beat;
    scale_suspect_reg <= s_sym_suspect;
    scale_phasor_reg <= s_sym_phasor;
  end

  // symbol input register
  // The symbols are registered before the phase search, because the rotation
  // by every test phase takes most of a clock. The FOE gave up a clock for it.
  reg sym_valid_reg;
  reg [2*SPC*SYM2_W-1:0] sym_data_reg;
  reg [DVK_BEAT_W-1:0] sym_beat_reg;
  reg sym_suspect_reg;
  reg [GRAD_LANES*PHS2_W-1:0] sym_phasor_reg;

  always @(posedge clk) begin
    if (init) begin
      sym_valid_reg <= 1'b0;
    end else begin
      sym_valid_reg <= scale_valid_reg;
    end
  end

  always @(posedge clk) begin
    sym_data_reg <= scale_data;
    sym_beat_reg <= scale_beat_reg;
    sym_suspect_reg <= scale_suspect_reg;
    sym_phasor_reg <= scale_phasor_reg;
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      mod_reg <= DVK_MOD_QPSK;
      pilots_reg <= 1'b0;
      pa_len_reg <= 4'd0;
      wj_en_reg <= 1'b0;
      wj_thr_reg <= 5'd0;
    end else begin
      mod_reg <= cfg_mod;
      pilots_reg <= cfg_pilots;
      pa_len_reg <= cfg_pa_len;
      wj_en_reg <= cfg_wj_en;
      wj_thr_reg <= cfg_wj_thr;
    end
  end

  always @(posedge clk) begin
    tb_reg <= {s_tb_sync, s_tb_conj, s_tb_swap, s_tb_offset};
  end

  // slip turns from the frame unit
  reg slip_valid_reg;
  reg slip_pol_reg;
  reg [1:0] slip_turn_reg;

  always @(posedge clk) begin
    if (init) begin
      slip_valid_reg <= 1'b0;
    end else begin
      slip_valid_reg <= s_slip_valid;
    end
    slip_pol_reg  <= s_slip_pol;
    slip_turn_reg <= s_slip_turn;
  end

  // valid pipeline to the window stage
  reg [TO_WIN-1:0] win_valid_pipe_reg;
  always @(posedge clk) begin
    if (init) begin
      win_valid_pipe_reg <= {TO_WIN{1'b0}};
    end else begin
      win_valid_pipe_reg <= {win_valid_pipe_reg[TO_WIN-2:0], sym_valid_reg};
    end
  end
  wire win_valid = win_valid_pipe_reg[TO_WIN-1];

  // history-valid bits
  reg [DEPTH-1:0] hist_valid_reg;
  always @(posedge clk) begin
    if (init) begin
      hist_valid_reg <= {DEPTH{1'b0}};
    end else if (win_valid) begin
      hist_valid_reg <= {hist_valid_reg[DEPTH-2:0], 1'b1};
    end
  end

  // metric per symbol
  // Only the gradient lanes' decision codes are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*SPC*TESTS*CODE_W-1:0] code_w;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_grad_w;
  wire [2*SPC*TESTS*DIST_W-1:0] dist_w;
  wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_grad_win;

  genvar lane;
  genvar pol;
  genvar b;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_mpol
      for (lane = 0; lane < SPC; lane = lane + 1) begin : g_mlane
        localparam integer IDX = pol * SPC + lane;
        dvk_cpr_metric #(
            .TESTS   (TESTS),
            .SYM_W   (DVK_SYM_W),
            .QAM64_EN(QAM64_EN)
        ) u_metric (
            .clk     (clk),
            .mode    (mod_reg),
            .sym_in  (sym_data_reg[IDX*SYM2_W+:SYM2_W]),
            .code_out(code_w[IDX*TESTS*CODE_W+:TESTS*CODE_W]),
            .dist_out(dist_w[IDX*TESTS*DIST_W+:TESTS*DIST_W])
        );
      end
    end
  endgenerate

  dvk_cpr_delay #(
      .WIDTH(2 * GRAD_LANES * TESTS * CODE_W),
      .DEPTH(TO_WIN - 2)
  ) u_code_delay (
      .clk (clk),
      .din (code_grad_w),
      .dout(code_grad_win)
  );

  // phasor candidates of the gradient lanes
  wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_w;
  wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_win;

  generate
    for (lane = 0; lane < GRAD_LANES; lane = lane + 1) begin : g_cand
      dvk_cpr_cand #(
          .TESTS(TESTS),
          .PHS_W(DVK_PHS_W)
      ) u_cand (
          .clk      (clk),
          .phasor_in(sym_phasor_reg[lane*PHS2_W+:PHS2_W]),
          .cand_out (cand_w[lane*TESTS*PHS2_W+:TESTS*PHS2_W])
      );
    end
  endgenerate

  dvk_cpr_delay #(
      .WIDTH(GRAD_LANES * TESTS * PHS2_W),
      .DEPTH(TO_WIN - 2)
  ) u_cand_delay (
      .clk (clk),
      .din (cand_w),
      .dout(cand_win)
  );

  // symbols, beat number and suspect bit to the window stage
  localparam integer SIDE_W = 2 * SPC * SYM2_W + DVK_BEAT_W + 1;
  wire [SIDE_W-1:0] side_win;
  wire [2*SPC*SYM2_W-1:0] sym_win = side_win[2*SPC*SYM2_W-1:0];
  wire [DVK_BEAT_W-1:0] beat_win = side_win[2*SPC*SYM2_W+:DVK_BEAT_W];
  wire suspect_win = side_win[SIDE_W-1];

  // The first register is shared with the pilot-aided path.
  reg [SIDE_W-1:0] side_in_reg;
  always @(posedge clk) begin
    side_in_reg <= {sym_suspect_reg, sym_beat_reg, sym_data_reg};
  end

  dvk_cpr_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(TO_WIN - 1)
  ) u_side_delay (
      .clk (clk),
      .din (side_in_reg),
      .dout(side_win)
  );

  // prefix sums and windows per polarization and test phase
  wire [2*TESTS*SPC*SUM_W-1:0] win_main;
  // The decision windows are used only where the decision path has its own
  // search (FAST), otherwise the main windows serve it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*TESTS*GRAD_LANES*SUM_W-1:0] win_fast;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_wpol
      for (b = 0; b < TESTS; b = b + 1) begin : g_wtest
        localparam integer PB = pol * TESTS + b;
        wire [SPC*DIST_W-1:0] dist_row;
        wire [ SPC*SUM_W-1:0] prefix_row;
        for (lane = 0; lane < SPC; lane = lane + 1) begin : g_row
          assign dist_row[lane*DIST_W+:DIST_W] = dist_w[((pol*SPC+lane)*TESTS+b)*DIST_W+:DIST_W];
        end

        dvk_cpr_prefix #(
            .LANES(SPC),
            .IN_W (DIST_W),
            .SUM_W(SUM_W)
        ) u_prefix (
            .clk (clk),
            .din (dist_row),
            .dout(prefix_row)
        );

        dvk_cpr_window #(
            .LANES(SPC),
            .GRAD (GRAD_LANES),
            .AHEAD(AHEAD),
            .DEPTH(DEPTH),
            .FAST (FAST),
            .HALF (HALF),
            .SUM_W(SUM_W)
        ) u_window (
            .clk       (clk),
            .init      (init),
            .valid     (win_valid),
            .hist_valid(hist_valid_reg),
            .prefix    (prefix_row),
            .win_main  (win_main[PB*SPC*SUM_W+:SPC*SUM_W]),
            .win_fast  (win_fast[PB*GRAD_LANES*SUM_W+:GRAD_LANES*SUM_W])
        );
      end
    end
  endgenerate

  // payload histories at the window stage
  wire [2*SPC*SYM2_W-1:0] sym_hist;
  wire [DVK_BEAT_W-1:0] beat_hist;
  reg [2*AHEAD-1:0] suspect_hist;

  dvk_cpr_hist #(
      .WIDTH(2 * SPC * SYM2_W),
      .DEPTH(AHEAD)
  ) u_sym_hist (
      .clk(clk),
      .valid(win_valid),
      .din(sym_win),
      .oldest(sym_hist)
  );

  dvk_cpr_hist #(
      .WIDTH(DVK_BEAT_W),
      .DEPTH(AHEAD)
  ) u_beat_hist (
      .clk(clk),
      .valid(win_valid),
      .din(beat_win),
      .oldest(beat_hist)
  );

  always @(posedge clk) begin
    if (win_valid) begin
      suspect_hist <= {suspect_hist[2*AHEAD-2:0], suspect_win};
    end
  end

  wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_dec;
  wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_dec;
  wire [DVK_BEAT_W-1:0] beat_dec;
  wire dec_window_ok;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_cpol
      assign code_grad_w[pol*GRAD_LANES*TESTS*CODE_W+:GRAD_LANES*TESTS*CODE_W] =
          code_w[pol*SPC*TESTS*CODE_W+:GRAD_LANES*TESTS*CODE_W];
    end

    if (FAST != 0) begin : g_dec_now
      assign code_dec = code_grad_win;
      assign cand_dec = cand_win;
      assign beat_dec = beat_win;
      assign dec_window_ok = 1'b1;
    end else begin : g_dec_hist
      wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_hist;
      wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_hist;
      wire [DVK_BEAT_W-1:0] beat_dec_hist;

      dvk_cpr_hist #(
          .WIDTH(2 * GRAD_LANES * TESTS * CODE_W),
          .DEPTH(AHEAD_DEC)
      ) u_code_hist (
          .clk(clk),
          .valid(win_valid),
          .din(code_grad_win),
          .oldest(code_hist)
      );

      dvk_cpr_hist #(
          .WIDTH(GRAD_LANES * TESTS * PHS2_W),
          .DEPTH(AHEAD_DEC)
      ) u_cand_hist (
          .clk(clk),
          .valid(win_valid),
          .din(cand_win),
          .oldest(cand_hist)
      );

      dvk_cpr_hist #(
          .WIDTH(DVK_BEAT_W),
          .DEPTH(AHEAD_DEC)
      ) u_beat_dec_hist (
          .clk   (clk),
          .valid (win_valid),
          .din   (beat_win),
          .oldest(beat_dec_hist)
      );

      assign code_dec = code_hist;
      assign cand_dec = cand_hist;
      assign beat_dec = beat_dec_hist;
      assign dec_window_ok = hist_valid_reg[AHEAD_DEC-1];
    end
  endgenerate

  // window stage outputs of the side channels
  reg main_valid_reg;
  reg dec_valid_reg;
  reg [2*SPC*SYM2_W-1:0] main_sym_reg;
  reg [DVK_BEAT_W-1:0] main_beat_reg;
  reg main_suspect_reg;
  reg [DVK_BEAT_W-1:0] dec_beat_reg;
  reg [2*GRAD_LANES*TESTS*CODE_W-1:0] dec_code_reg;
  reg [GRAD_LANES*TESTS*PHS2_W-1:0] dec_cand_reg;
  wire suspect_any = suspect_win | (|(suspect_hist & hist_valid_reg[2*AHEAD-1:0]));

  always @(posedge clk) begin
    if (init) begin
      main_valid_reg <= 1'b0;
      dec_valid_reg  <= 1'b0;
    end else begin
      main_valid_reg <= win_valid && hist_valid_reg[AHEAD-1];
      dec_valid_reg  <= win_valid && dec_window_ok;
    end
  end

  always @(posedge clk) begin
    main_sym_reg <= sym_hist;
    main_beat_reg <= beat_hist;
    main_suspect_reg <= suspect_any;
    dec_beat_reg <= beat_dec;
    dec_code_reg <= code_dec;
    dec_cand_reg <= cand_dec;
  end

  // decision payloads of the gradient lanes
  wire [2*GRAD_LANES*TESTS*DEC_PAY_W-1:0] dec_pay;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_ppol
      for (lane = 0; lane < GRAD_LANES; lane = lane + 1) begin : g_plane
        localparam integer GIDX = pol * GRAD_LANES + lane;
        for (b = 0; b < TESTS; b = b + 1) begin : g_ptest
          localparam [IDX_W-1:0] BV = b;
          assign dec_pay[(GIDX*TESTS+b)*DEC_PAY_W+:DEC_PAY_W] = {
            dec_cand_reg[(lane*TESTS+b)*PHS2_W+:PHS2_W],
            dec_code_reg[(GIDX*TESTS+b)*CODE_W+:CODE_W],
            BV
          };
        end
      end
    end
  endgenerate

  // minimum search
  wire [2*SPC*IDX_W-1:0] best_index;
  wire [2*GRAD_LANES*DEC_PAY_W-1:0] best_dec;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_npol
      for (lane = 0; lane < SPC; lane = lane + 1) begin : g_nlane
        localparam integer IDX = pol * SPC + lane;
        localparam integer GIDX = pol * GRAD_LANES + lane;
        wire [TESTS*SUM_W-1:0] sums_main;
        for (b = 0; b < TESTS; b = b + 1) begin : g_col
          assign sums_main[b*SUM_W+:SUM_W] = win_main[((pol*TESTS+b)*SPC+lane)*SUM_W+:SUM_W];
        end

        if ((FAST == 0) && (lane < GRAD_LANES)) begin : g_shared
          wire [DEC_PAY_W-1:0] best;

          dvk_cpr_min #(
              .TESTS(TESTS),
              .SUM_W(SUM_W),
              .PAY_W(DEC_PAY_W)
          ) u_min (
              .clk    (clk),
              .sums   (sums_main),
              .payload(dec_pay[GIDX*TESTS*DEC_PAY_W+:TESTS*DEC_PAY_W]),
              .best   (best)
          );

          assign best_index[IDX*IDX_W+:IDX_W] = best[IDX_W-1:0];
          assign best_dec[GIDX*DEC_PAY_W+:DEC_PAY_W] = best;
        end else begin : g_plain
          wire [TESTS*IDX_W-1:0] pay;
          for (b = 0; b < TESTS; b = b + 1) begin : g_pay
            localparam [IDX_W-1:0] BV = b;
            assign pay[b*IDX_W+:IDX_W] = BV;
          end

          dvk_cpr_min #(
              .TESTS(TESTS),
              .SUM_W(SUM_W),
              .PAY_W(IDX_W)
          ) u_min (
              .clk    (clk),
              .sums   (sums_main),
              .payload(pay),
              .best   (best_index[IDX*IDX_W+:IDX_W])
          );
        end

        if ((FAST != 0) && (lane < GRAD_LANES)) begin : g_fast
          wire [TESTS*SUM_W-1:0] sums_fast;
          for (b = 0; b < TESTS; b = b + 1) begin : g_col
            assign sums_fast[b*SUM_W+:SUM_W] =
                win_fast[((pol*TESTS+b)*GRAD_LANES+lane)*SUM_W+:SUM_W];
          end

          dvk_cpr_min #(
              .TESTS(TESTS),
              .SUM_W(SUM_W),
              .PAY_W(DEC_PAY_W)
          ) u_min_fast (
              .clk    (clk),
              .sums   (sums_fast),
              .payload(dec_pay[GIDX*TESTS*DEC_PAY_W+:TESTS*DEC_PAY_W]),
              .best   (best_dec[GIDX*DEC_PAY_W+:DEC_PAY_W])
          );
        end
      end
    end
  endgenerate

  // decision stream
  wire dec_valid_out;
  wire [DVK_BEAT_W-1:0] dec_beat_out;

  dvk_cpr_vpipe #(
      .DEPTH(MIN_LAT)
  ) u_dec_valid_pipe (
      .clk (clk),
      .init(init),
      .din (dec_valid_reg),
      .dout(dec_valid_out)
  );

  dvk_cpr_delay #(
      .WIDTH(DVK_BEAT_W),
      .DEPTH(MIN_LAT)
  ) u_dec_beat_delay (
      .clk (clk),
      .din (dec_beat_reg),
      .dout(dec_beat_out)
  );

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_dpol
      for (lane = 0; lane < GRAD_LANES; lane = lane + 1) begin : g_dlane
        localparam integer GIDX = pol * GRAD_LANES + lane;
        // The winner's index is not part of the decision stream.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [DEC_PAY_W-1:0] best = best_dec[GIDX*DEC_PAY_W+:DEC_PAY_W];
        /* verilator lint_on UNUSEDSIGNAL */
        wire [2:0] level_i = best[IDX_W+:3];
        wire [2:0] level_q = best[IDX_W+3+:3];
        assign m_dec_data[GIDX*SYM2_W+:SYM2_W] = {
          level_value(level_q, mod_reg), level_value(level_i, mod_reg)
        };
        assign m_dec_phasor[GIDX*PHS2_W+:PHS2_W] = best[DEC_PAY_W-1-:PHS2_W];
      end
    end
  endgenerate

  assign m_dec_valid = dec_valid_out;
  assign m_dec_beat  = dec_beat_out;

  // decision value L*D of a level index
  function [DVK_SYM_W-1:0] level_value;
    input [2:0] level;
    input [1:0] mode;
    // Only the low bits of the product are kept, the value always fits.
    /* verilator lint_off UNUSEDSIGNAL */
    integer lv;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if ((QAM64_EN != 0) && (mode == DVK_MOD_64QAM)) begin
        lv = ({29'd0, level} * 2 - 7) * DVK_GRID_64QAM;
        level_value = lv[DVK_SYM_W-1:0];
      end else if ((mode == DVK_MOD_16QAM) || (mode == DVK_MOD_64QAM)) begin
        lv = ({29'd0, level} * 2 - 3) * DVK_GRID_16QAM;
        level_value = lv[DVK_SYM_W-1:0];
      end else begin
        level_value = level[0] ? DVK_CORNER_QPSK[DVK_SYM_W-1:0] : -DVK_CORNER_QPSK[DVK_SYM_W-1:0];
      end
    end
  endfunction

  // unwrap per polarization
  wire main_valid_min;
  wire [2*SPC*IDX_W-1:0] unwrap_index;
  wire [2*SPC*2-1:0] unwrap_quad;
  wire [2*SPC-1:0] unwrap_jump;
  wire [2*2-1:0] unwrap_tag;

  dvk_cpr_vpipe #(
      .DEPTH(MIN_LAT)
  ) u_main_valid_pipe (
      .clk (clk),
      .init(init),
      .din (main_valid_reg),
      .dout(main_valid_min)
  );

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_upol
      dvk_cpr_unwrap #(
          .LANES(SPC),
          .IDX_W(IDX_W)
      ) u_unwrap (
          .clk       (clk),
          .init      (init),
          .valid     (main_valid_min),
          .index_in  (best_index[pol*SPC*IDX_W+:SPC*IDX_W]),
          .turn_valid(slip_valid_reg && (slip_pol_reg == (pol != 0))),
          .turn      (slip_turn_reg),
          .jump_en   (wj_en_reg),
          .jump_thr  (wj_thr_reg),
          .index_out (unwrap_index[pol*SPC*IDX_W+:SPC*IDX_W]),
          .quad_out  (unwrap_quad[pol*SPC*2+:SPC*2]),
          .jump_out  (unwrap_jump[pol*SPC+:SPC]),
          .tag_out   (unwrap_tag[pol*2+:2])
      );
    end
  endgenerate

  // output rotation
  wire [2*SPC*SYM2_W-1:0] sym_rot_in;
  wire [2*SPC*SYM2_W-1:0] blind_data;

  dvk_cpr_delay #(
      .WIDTH(2 * SPC * SYM2_W),
      .DEPTH(MAIN_TAIL)
  ) u_sym_delay (
      .clk (clk),
      .din (main_sym_reg),
      .dout(sym_rot_in)
  );

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_rpol
      for (lane = 0; lane < SPC; lane = lane + 1) begin : g_rlane
        localparam integer IDX = pol * SPC + lane;
        dvk_cpr_rot #(
            .SYM_W(DVK_SYM_W),
            .IDX_W(IDX_W)
        ) u_rot (
            .clk    (clk),
            .sym_in (sym_rot_in[IDX*SYM2_W+:SYM2_W]),
            .index  (unwrap_index[IDX*IDX_W+:IDX_W]),
            .quad   (unwrap_quad[IDX*2+:2]),
            .sym_out(blind_data[IDX*SYM2_W+:SYM2_W])
        );
      end
    end
  endgenerate

  // residual phase of polarization X lane 0
  wire [IDX_W+1:0] turn_index = {unwrap_quad[1:0], unwrap_index[IDX_W-1:0]} - RES_MID;
  wire [DVK_RES_W-1:0] res_phase = {turn_index, {RES_SHIFT{1'b0}}};
  wire [DVK_RES_W-1:0] res_out;

  wire [2*2-1:0] blind_turn;
  wire [2*SPC-1:0] blind_jump;

  dvk_cpr_delay #(
      .WIDTH(2 * SPC + DVK_RES_W + 2 * 2),
      .DEPTH(ROT_LAT)
  ) u_res_delay (
      .clk (clk),
      .din ({unwrap_jump, unwrap_tag, res_phase}),
      .dout({blind_jump, blind_turn, res_out})
  );

  // side channels to the output
  localparam integer OUT_LAT = MAIN_TAIL + ROT_LAT;
  wire out_valid;
  wire [DVK_BEAT_W:0] out_side;

  dvk_cpr_vpipe #(
      .DEPTH(OUT_LAT)
  ) u_out_valid_pipe (
      .clk (clk),
      .init(init),
      .din (main_valid_reg),
      .dout(out_valid)
  );

  dvk_cpr_delay #(
      .WIDTH(DVK_BEAT_W + 1),
      .DEPTH(OUT_LAT)
  ) u_out_side_delay (
      .clk (clk),
      .din ({main_suspect_reg, main_beat_reg}),
      .dout(out_side)
  );

  // pilot-aided path
  wire pa_valid;
  wire [2*SPC*SYM2_W-1:0] pa_data;
  wire [DVK_BEAT_W-1:0] pa_beat;
  wire pa_suspect;
  wire pa_tag;
  wire [2*2-1:0] pa_turn;
  wire [2*SPC-1:0] pa_jump;

  dvk_cpr_pa #(
      .SPC   (SPC),
      .SYM_W (DVK_SYM_W),
      .BEAT_W(DVK_BEAT_W),
      .SF_W  (DVK_SF_W)
  ) u_pa (
      .clk          (clk),
      .init         (init),
      .pilots       (pilots_reg),
      .pa_len       (pa_len_reg),
      .in_valid     (win_valid_pipe_reg[0]),
      .in_data      (side_in_reg[2*SPC*SYM2_W-1:0]),
      .in_beat      (side_in_reg[2*SPC*SYM2_W+:DVK_BEAT_W]),
      .in_suspect   (side_in_reg[SIDE_W-1]),
      .in_offset    (tb_reg[2*DVK_SF_W-1:0]),
      .in_swap      (tb_reg[2*DVK_SF_W]),
      .in_conj      (tb_reg[2*DVK_SF_W+1+:2]),
      .in_sync      (tb_reg[2*DVK_SF_W+3+:2]),
      .blind_valid  (out_valid),
      .blind_data   (blind_data),
      .blind_beat   (out_side[DVK_BEAT_W-1:0]),
      .blind_suspect(out_side[DVK_BEAT_W]),
      .blind_turn   (blind_turn),
      .blind_jump   (blind_jump),
      .m_valid      (pa_valid),
      .m_data       (pa_data),
      .m_beat       (pa_beat),
      .m_suspect    (pa_suspect),
      .m_mode       (pa_tag),
      .m_turn       (pa_turn),
      .m_jump       (pa_jump)
  );

  // main output by configuration, residual always from the blind path
  assign m_sym_valid = pilots_reg ? pa_valid : out_valid;
  assign m_sym_data = pilots_reg ? pa_data : blind_data;
  assign m_sym_beat = pilots_reg ? pa_beat : out_side[DVK_BEAT_W-1:0];
  assign m_sym_suspect = pilots_reg ? pa_suspect : out_side[DVK_BEAT_W];
  assign m_sym_mode = pilots_reg ? pa_tag : DVK_CPR_BLIND;
  assign m_sym_turn = pilots_reg ? pa_turn : blind_turn;
  assign m_sym_jump = pilots_reg ? pa_jump : blind_jump;
  assign m_res_valid = out_valid;
  assign m_res_phase = res_out;

  // mode tag of the last main beat, the same for both outputs
  reg [1:0] pa_mode_reg;
  always @(posedge clk) begin
    if (init) begin
      pa_mode_reg <= 2'b00;
    end else if (m_sym_valid) begin
      pa_mode_reg <= {2{m_sym_mode}};
    end
  end

  assign pa_mode = pa_mode_reg;

endmodule
