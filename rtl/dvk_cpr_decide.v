// Decision path of the gradient lanes. Each test phase's decision code and
// phasor candidate travel beside the window sums as the minimum's payload, so
// the winner's decision and phasor leave straight after the minimum, ahead of
// the unwrap, to keep the equalizer loop short.
module dvk_cpr_decide #(
    parameter integer QAM64_EN = 1,
    parameter integer GRAD_LANES = 8,
    parameter integer TESTS = 32,
    parameter integer IDX_W = 5,
    parameter integer SYM_W = 10,
    parameter integer PHS_W = 12,
    parameter integer BEAT_W = 13,
    parameter integer AHEAD_DEC = 2,
    parameter integer DEPTH = 5,
    parameter integer FAST = 0,
    parameter integer TO_WIN = 4,
    parameter integer MIN_LAT = 3,
    parameter integer CODE_W = 6,
    parameter integer DEC_PAY_W = 35
) (
    clk,
    init,
    mode,
    phasor_in,
    code_grad,
    valid,
    hist_valid,
    beat_win,
    best_dec,
    dec_pay,
    m_dec_valid,
    m_dec_beat,
    m_dec_data,
    m_dec_phasor
);

  `include "dvk_defs.vh"

  localparam integer SYM2_W = 2 * SYM_W;
  localparam integer PHS2_W = 2 * PHS_W;

  input wire clk;
  input wire init;
  input wire [2-1:0] mode;
  input wire [GRAD_LANES*PHS2_W-1:0] phasor_in;
  input wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_grad;
  input wire valid;
  // Only the decision window's bit is read, and none with FAST set.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DEPTH-1:0] hist_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BEAT_W-1:0] beat_win;
  input wire [2*GRAD_LANES*DEC_PAY_W-1:0] best_dec;
  output wire [2*GRAD_LANES*TESTS*DEC_PAY_W-1:0] dec_pay;
  output wire m_dec_valid;
  output wire [BEAT_W-1:0] m_dec_beat;
  output wire [2*GRAD_LANES*SYM2_W-1:0] m_dec_data;
  output wire [2*GRAD_LANES*PHS2_W-1:0] m_dec_phasor;

  // decision codes to the window stage
  wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_win;

  dvk_delay #(
      .WIDTH(2 * GRAD_LANES * TESTS * CODE_W),
      .DEPTH(TO_WIN - 2)
  ) u_code_delay (
      .clk (clk),
      .din (code_grad),
      .dout(code_win)
  );

  // phasor candidates of the gradient lanes
  wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_w;
  wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_win;

  genvar lane;
  genvar pol;
  genvar b;
  generate
    for (lane = 0; lane < GRAD_LANES; lane = lane + 1) begin : g_cand
      dvk_cpr_cand #(
          .TESTS(TESTS),
          .PHS_W(PHS_W)
      ) u_cand (
          .clk      (clk),
          .phasor_in(phasor_in[lane*PHS2_W+:PHS2_W]),
          .cand_out (cand_w[lane*TESTS*PHS2_W+:TESTS*PHS2_W])
      );
    end
  endgenerate

  dvk_delay #(
      .WIDTH(GRAD_LANES * TESTS * PHS2_W),
      .DEPTH(TO_WIN - 2)
  ) u_cand_delay (
      .clk (clk),
      .din (cand_w),
      .dout(cand_win)
  );

  // codes, candidates and beat of the decision window
  wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_dec;
  wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_dec;
  wire [BEAT_W-1:0] beat_dec;
  wire dec_window_ok;

  generate
    if (FAST != 0) begin : g_dec_now
      assign code_dec = code_win;
      assign cand_dec = cand_win;
      assign beat_dec = beat_win;
      assign dec_window_ok = 1'b1;
    end else begin : g_dec_hist
      wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_hist;
      wire [GRAD_LANES*TESTS*PHS2_W-1:0] cand_hist;
      wire [BEAT_W-1:0] beat_dec_hist;

      dvk_cpr_hist #(
          .WIDTH(2 * GRAD_LANES * TESTS * CODE_W),
          .DEPTH(AHEAD_DEC)
      ) u_code_hist (
          .clk(clk),
          .valid(valid),
          .din(code_win),
          .oldest(code_hist)
      );

      dvk_cpr_hist #(
          .WIDTH(GRAD_LANES * TESTS * PHS2_W),
          .DEPTH(AHEAD_DEC)
      ) u_cand_hist (
          .clk(clk),
          .valid(valid),
          .din(cand_win),
          .oldest(cand_hist)
      );

      dvk_cpr_hist #(
          .WIDTH(BEAT_W),
          .DEPTH(AHEAD_DEC)
      ) u_beat_dec_hist (
          .clk   (clk),
          .valid (valid),
          .din   (beat_win),
          .oldest(beat_dec_hist)
      );

      assign code_dec = code_hist;
      assign cand_dec = cand_hist;
      assign beat_dec = beat_dec_hist;
      assign dec_window_ok = hist_valid[AHEAD_DEC-1];
    end
  endgenerate

  // window stage registers
  reg dec_valid_reg;
  reg [BEAT_W-1:0] dec_beat_reg;
  reg [2*GRAD_LANES*TESTS*CODE_W-1:0] dec_code_reg;
  reg [GRAD_LANES*TESTS*PHS2_W-1:0] dec_cand_reg;

  always @(posedge clk) begin
    if (init) begin
      dec_valid_reg <= 1'b0;
    end else begin
      dec_valid_reg <= valid && dec_window_ok;
    end
  end

  always @(posedge clk) begin
    dec_beat_reg <= beat_dec;
    dec_code_reg <= code_dec;
    dec_cand_reg <= cand_dec;
  end

  // decision payloads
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

  // decision stream
  dvk_cpr_vpipe #(
      .DEPTH(MIN_LAT)
  ) u_dec_valid_pipe (
      .clk (clk),
      .init(init),
      .din (dec_valid_reg),
      .dout(m_dec_valid)
  );

  dvk_delay #(
      .WIDTH(BEAT_W),
      .DEPTH(MIN_LAT)
  ) u_dec_beat_delay (
      .clk (clk),
      .din (dec_beat_reg),
      .dout(m_dec_beat)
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
          level_value(level_q, mode), level_value(level_i, mode)
        };
        assign m_dec_phasor[GIDX*PHS2_W+:PHS2_W] = best[DEC_PAY_W-1-:PHS2_W];
      end
    end
  endgenerate

  // decision value L*D of a level index
  function [SYM_W-1:0] level_value;
    input [2:0] level;
    input [1:0] level_mode;
    // Only the low bits of the product are kept, the value always fits.
    /* verilator lint_off UNUSEDSIGNAL */
    integer lv;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if ((QAM64_EN != 0) && (level_mode == DVK_MOD_64QAM)) begin
        lv = ({29'd0, level} * 2 - 7) * DVK_GRID_64QAM;
        level_value = lv[SYM_W-1:0];
      end else if ((level_mode == DVK_MOD_16QAM) || (level_mode == DVK_MOD_64QAM)) begin
        lv = ({29'd0, level} * 2 - 3) * DVK_GRID_16QAM;
        level_value = lv[SYM_W-1:0];
      end else begin
        level_value = level[0] ? DVK_CORNER_QPSK[SYM_W-1:0] : -DVK_CORNER_QPSK[SYM_W-1:0];
      end
    end
  endfunction

endmodule
