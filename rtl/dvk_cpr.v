// Carrier phase recovery by blind phase search. Every symbol is scaled by
// its polarization's gain, then scored at every test phase, the scores are
// summed over a 33-symbol window with running sums across beats, and the best
// phase is unwrapped by quadrant and applied. The gradient lanes' decisions
// leave straight after the minimum, to keep the equalizer loop short. With
// cfg_pilots set, the main output comes from the pilot-aided path instead,
// K_PA beats later.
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

  // blind phase search
  wire [2*GRAD_LANES*TESTS*DEC_PAY_W-1:0] dec_pay;
  wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_grad;
  wire [DEPTH-1:0] hist_valid;
  wire [2*SPC*IDX_W-1:0] best_index;
  wire [2*GRAD_LANES*DEC_PAY_W-1:0] best_dec;

  dvk_cpr_search #(
      .SPC       (SPC),
      .QAM64_EN  (QAM64_EN),
      .GRAD_LANES(GRAD_LANES),
      .TESTS     (TESTS),
      .IDX_W     (IDX_W),
      .SYM_W     (DVK_SYM_W),
      .HALF      (HALF),
      .AHEAD     (AHEAD),
      .DEPTH     (DEPTH),
      .FAST      (FAST),
      .SUM_W     (SUM_W),
      .DIST_W    (DIST_W),
      .CODE_W    (CODE_W),
      .DEC_PAY_W (DEC_PAY_W)
  ) u_search (
      .clk       (clk),
      .init      (init),
      .mode      (mod_reg),
      .sym_in    (sym_data_reg),
      .valid     (win_valid),
      .dec_pay   (dec_pay),
      .code_grad (code_grad),
      .hist_valid(hist_valid),
      .best_index(best_index),
      .best_dec  (best_dec)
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

  dvk_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(TO_WIN - 1)
  ) u_side_delay (
      .clk (clk),
      .din (side_in_reg),
      .dout(side_win)
  );

  // decisions of the gradient lanes
  dvk_cpr_decide #(
      .QAM64_EN  (QAM64_EN),
      .GRAD_LANES(GRAD_LANES),
      .TESTS     (TESTS),
      .IDX_W     (IDX_W),
      .SYM_W     (DVK_SYM_W),
      .PHS_W     (DVK_PHS_W),
      .BEAT_W    (DVK_BEAT_W),
      .AHEAD_DEC (AHEAD_DEC),
      .DEPTH     (DEPTH),
      .FAST      (FAST),
      .TO_WIN    (TO_WIN),
      .MIN_LAT   (MIN_LAT),
      .CODE_W    (CODE_W),
      .DEC_PAY_W (DEC_PAY_W)
  ) u_decide (
      .clk         (clk),
      .init        (init),
      .mode        (mod_reg),
      .phasor_in   (sym_phasor_reg),
      .code_grad   (code_grad),
      .valid       (win_valid),
      .hist_valid  (hist_valid),
      .beat_win    (beat_win),
      .best_dec    (best_dec),
      .dec_pay     (dec_pay),
      .m_dec_valid (m_dec_valid),
      .m_dec_beat  (m_dec_beat),
      .m_dec_data  (m_dec_data),
      .m_dec_phasor(m_dec_phasor)
  );

  // unwrap, rotation and residual phase
  wire blind_valid;
  wire [2*SPC*SYM2_W-1:0] blind_data;
  wire [DVK_BEAT_W-1:0] blind_beat;
  wire blind_suspect;
  wire [2*2-1:0] blind_turn;
  wire [2*SPC-1:0] blind_jump;

  dvk_cpr_blind #(
      .SPC       (SPC),
      .TESTS     (TESTS),
      .IDX_W     (IDX_W),
      .SYM_W     (DVK_SYM_W),
      .BEAT_W    (DVK_BEAT_W),
      .RES_W     (DVK_RES_W),
      .AHEAD     (AHEAD),
      .MIN_LAT   (MIN_LAT),
      .UNWRAP_LAT(UNWRAP_LAT),
      .ROT_LAT   (ROT_LAT)
  ) u_blind (
      .clk        (clk),
      .init       (init),
      .valid      (win_valid),
      .hist_valid (hist_valid[2*AHEAD-1:0]),
      .sym_win    (sym_win),
      .beat_win   (beat_win),
      .suspect_win(suspect_win),
      .best_index (best_index),
      .turn_valid (slip_valid_reg),
      .turn_pol   (slip_pol_reg),
      .turn       (slip_turn_reg),
      .jump_en    (wj_en_reg),
      .jump_thr   (wj_thr_reg),
      .m_valid    (blind_valid),
      .m_data     (blind_data),
      .m_beat     (blind_beat),
      .m_suspect  (blind_suspect),
      .m_turn     (blind_turn),
      .m_jump     (blind_jump),
      .m_res_phase(m_res_phase)
  );

  // The residual phase always comes from the blind path.
  assign m_res_valid = blind_valid;

  // pilot-aided path and main output
  dvk_cpr_handover #(
      .SPC   (SPC),
      .SYM_W (DVK_SYM_W),
      .BEAT_W(DVK_BEAT_W),
      .SF_W  (DVK_SF_W)
  ) u_handover (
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
      .blind_valid  (blind_valid),
      .blind_data   (blind_data),
      .blind_beat   (blind_beat),
      .blind_suspect(blind_suspect),
      .blind_turn   (blind_turn),
      .blind_jump   (blind_jump),
      .m_sym_valid  (m_sym_valid),
      .m_sym_data   (m_sym_data),
      .m_sym_beat   (m_sym_beat),
      .m_sym_suspect(m_sym_suspect),
      .m_sym_mode   (m_sym_mode),
      .m_sym_turn   (m_sym_turn),
      .m_sym_jump   (m_sym_jump),
      .pa_mode      (pa_mode)
  );

endmodule
