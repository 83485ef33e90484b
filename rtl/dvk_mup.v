// The MUP adapts the 60 master taps once per gradient beat. CMA and RDE
// errors are formed from the MEQ output as it passes. DD errors wait for
// the phase search's decisions, which are paired by beat number with the
// MEQ output and window kept in a 32-entry beat store. Both error paths
// meet at one error register in front of the gradient and update pipeline.
// Every tap set sent is also measured, so that the taps can be shifted back
// to the centre and a Y row that duplicates the X row can be re-seeded.
// Every decision beat also feeds a gain estimate, which holds the RDE and DD
// outputs at the constellation scale, and the decision-quality average. In
// RDE and DD a velocity register beside every master tap part makes the loop
// second order, so that the taps follow a rotating polarization state. A
// suspect beat makes no update and feeds neither measure.
module dvk_mup #(
    parameter integer SPC = 8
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
    s_win_valid,
    s_win_data,
    s_win_beat,
    s_win_offset,
    s_dec_valid,
    s_dec_beat,
    s_dec_data,
    s_dec_phasor,
    m_tap_valid,
    m_tap_data,
    m_tap_offset,
    eq_conv,
    cfg_recentre_en,
    cfg_reseed_en,
    cfg_track_en,
    s_scale,
    tap_limit,
    reseed_event,
    dq_valid,
    dq_level
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [2-1:0] cfg_mod;
  input wire s_sym_valid;
  // lanes past the gradient lanes are not used when SPC > 16
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DVK_BEAT_W-1:0] s_sym_beat;
  input wire s_sym_suspect;
  input wire s_win_valid;
  input wire [2 * (2 * GRAD_LANES + DVK_NTAP - 1) * 2 * DVK_SMP_W-1:0] s_win_data;
  // equal to s_sym_beat by the MEQ's contract, so only the checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DVK_BEAT_W-1:0] s_win_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3-1:0] s_win_offset;
  input wire s_dec_valid;
  input wire [DVK_BEAT_W-1:0] s_dec_beat;
  input wire [2 * GRAD_LANES * 2 * DVK_SYM_W-1:0] s_dec_data;
  input wire [2 * GRAD_LANES * 2 * DVK_PHS_W-1:0] s_dec_phasor;
  output wire m_tap_valid;
  output wire [4 * DVK_NTAP * 2 * DVK_TAP_W-1:0] m_tap_data;
  output wire [3-1:0] m_tap_offset;
  output wire eq_conv;
  input wire cfg_recentre_en;
  input wire cfg_reseed_en;
  input wire cfg_track_en;
  input wire [2*DVK_SCALE_W-1:0] s_scale;
  output wire tap_limit;
  output wire reseed_event;
  output wire dq_valid;
  output wire [DVK_DQ_W-1:0] dq_level;

  localparam integer S = GRAD_LANES;
  localparam integer LOG_S = $clog2(S);
  localparam integer SYM_CPX = 2 * DVK_SYM_W;
  localparam integer SMP_CPX = 2 * DVK_SMP_W;
  localparam integer ERR_W = 12;
  localparam integer ERR_CPX = 2 * ERR_W;
  localparam integer NQ_W = DVK_SMP_W + 1;
  localparam integer GWIN_N = 2 * S + DVK_NTAP - 1;
  localparam integer WIN_W = 2 * GWIN_N * SMP_CPX;
  localparam integer YS_W = 2 * S * SYM_CPX;
  localparam integer DEPTH = 32;
  localparam integer IDX_W = 5;
  localparam integer DROP_W = 16;
  localparam integer U_W = DVK_SYM_W + DVK_PHS_W + 1 - 10;
  localparam integer SHIFT_CMA = 9 + LOG_S - 9;
  localparam integer SHIFT_DD = 8 + LOG_S - 9;
  localparam integer BELOW_64 = 6 - $clog2(SPC);
  localparam integer SHIFT_V = SHIFT_DD + 2 * BELOW_64;
  localparam integer LEAK_V = 14 + BELOW_64;
  localparam integer OFS_W = 3;
  localparam integer GTERM_W = 18;
  localparam integer GDD_W = 12;

  // reset copy
  reg rst_n_reg;
  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // The first clock of SIGNAL clears like acq_restart, which falls in the same
  // clock after ACQ_START, so a retry never starts from a failed attempt's taps.
  reg signal_seen_reg;
  always @(posedge clk) begin
    signal_seen_reg <= (seq_state == DVK_ST_SIGNAL);
  end

  wire signal_entry = (seq_state == DVK_ST_SIGNAL) && !signal_seen_reg;
  wire clear = !rst_n_reg || acq_restart || signal_entry;

  // algorithm
  wire mod_qam = (cfg_mod == DVK_MOD_16QAM) || (cfg_mod == DVK_MOD_64QAM);
  reg [1:0] algorithm;
  always @(*) begin
    case (seq_state)
      DVK_ST_EQ_CMA, DVK_ST_FO_COARSE: algorithm = DVK_EQ_CMA;
      DVK_ST_EQ_RDE, DVK_ST_FRAME: algorithm = mod_qam ? DVK_EQ_RDE : DVK_EQ_CMA;
      DVK_ST_EQ_DD, DVK_ST_LOCKED: algorithm = DVK_EQ_DD;
      default: algorithm = DVK_EQ_HOLD;
    endcase
  end

  // velocity of the taps, only while the decoded algorithm is RDE or DD
  wire track = ((algorithm == DVK_EQ_RDE) || (algorithm == DVK_EQ_DD)) && cfg_track_en;

  wire sym_in = s_sym_valid && s_win_valid && !clear;
  wire blind_in = sym_in && !s_sym_suspect && ((algorithm == DVK_EQ_CMA) || (algorithm == DVK_EQ_RDE));
  wire dd_in = s_dec_valid && (algorithm == DVK_EQ_DD) && !clear;
  wire dec_in = s_dec_valid && (algorithm != DVK_EQ_HOLD) && !clear;

  // The gain estimate and the quality average restart in hold and whenever
  // the algorithm changes, together with every beat still in their pipeline.
  reg [1:0] alg_prev_reg;
  always @(posedge clk) begin
    alg_prev_reg <= algorithm;
  end

  wire quality_clear = clear || (algorithm == DVK_EQ_HOLD) || (algorithm != alg_prev_reg);
  // gain terms of the estimate, W_R for RDE and W_D for DD
  wire [GTERM_W-1:0] gain_rde;
  wire [GDD_W-1:0] gain_dd;

  // gradient lanes of the MEQ output
  wire [YS_W-1:0] sym_grad;
  genvar p;
  genvar n;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_sym_pol
      assign sym_grad[p*S*SYM_CPX+:S*SYM_CPX] = s_sym_data[p*SPC*SYM_CPX+:S*SYM_CPX];
    end
  endgenerate

  // beat store
  // Beat numbers and valid bits stay in flops beside the RAM, because a
  // decision is matched against them in the clock it arrives.
  reg [DVK_BEAT_W-1:0] store_beat_reg[0:DEPTH-1];
  reg [DEPTH-1:0] store_valid_reg;
  reg [DEPTH-1:0] store_suspect_reg;

  wire [IDX_W-1:0] write_idx = s_sym_beat[IDX_W-1:0];

  always @(posedge clk) begin
    if (clear) begin
      store_valid_reg <= {DEPTH{1'b0}};
    end else if (sym_in) begin
      store_valid_reg[write_idx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sym_in) begin
      store_beat_reg[write_idx] <= s_sym_beat;
      store_suspect_reg[write_idx] <= s_sym_suspect;
    end
  end

  // CMA and RDE errors
  reg [2:0] blind_valid_reg;
  reg [IDX_W-1:0] blind_idx_reg[0:2];
  reg [2:0] blind_rde_reg;
  reg [1:0] blind_mod_reg[0:2];
  reg [GTERM_W-1:0] blind_gain_reg[0:1];
  wire [2*S*ERR_CPX-1:0] blind_err;
  wire [2*S*(ERR_W-1)-1:0] blind_disp;

  integer stage;
  integer elem;
  always @(posedge clk) begin
    if (clear) begin
      blind_valid_reg <= 3'd0;
    end else begin
      blind_valid_reg <= {blind_valid_reg[1:0], blind_in};
    end
  end

  always @(posedge clk) begin
    blind_idx_reg[0] <= write_idx;
    blind_rde_reg <= {blind_rde_reg[1:0], algorithm == DVK_EQ_RDE};
    blind_mod_reg[0] <= cfg_mod;
    blind_gain_reg[0] <= gain_rde;
    blind_gain_reg[1] <= blind_gain_reg[0];
    for (stage = 1; stage < 3; stage = stage + 1) begin
      blind_idx_reg[stage] <= blind_idx_reg[stage-1];
      blind_mod_reg[stage] <= blind_mod_reg[stage-1];
    end
  end

  generate
    for (n = 0; n < 2 * S; n = n + 1) begin : g_blind
      dvk_mup_err #(
          .SYM_W (DVK_SYM_W),
          .ERR_W (ERR_W),
          .GAIN_W(GTERM_W)
      ) u_err (
          .clk       (clk),
          .sym       (sym_grad[n*SYM_CPX+:SYM_CPX]),
          .rde       (blind_rde_reg[1]),
          .modulation(blind_mod_reg[1]),
          .gain      (blind_gain_reg[1]),
          .err       (blind_err[n*ERR_CPX+:ERR_CPX]),
          .disp      (blind_disp[n*(ERR_W-1)+:ERR_W-1])
      );
    end
  endgenerate

  // DD lookup
  wire [IDX_W-1:0] dec_idx = s_dec_beat[IDX_W-1:0];
  wire dec_hit = store_valid_reg[dec_idx] && (store_beat_reg[dec_idx] == s_dec_beat);

  // A suspect beat's decision still takes the read port but neither updates
  // nor feeds the gain estimate and quality average.
  wire dec_clean = dec_hit && !store_suspect_reg[dec_idx];
  wire dd_use = dd_in && dec_clean;

  reg [DROP_W-1:0] dec_drop_reg;
  always @(posedge clk) begin
    if (clear) begin
      dec_drop_reg <= {DROP_W{1'b0}};
    end else if (dd_in && !dec_hit && !(&dec_drop_reg)) begin
      dec_drop_reg <= dec_drop_reg + 1'b1;
    end
  end

  // store read port, DD first
  wire blind_read = blind_valid_reg[2] && !dd_in;
  wire [IDX_W-1:0] read_idx = dd_in ? dec_idx : blind_idx_reg[2];

  reg read_valid_reg;
  reg read_dd_reg;
  reg [1:0] read_alg_reg;
  reg [1:0] read_mod_reg;
  wire [WIN_W-1:0] read_win;
  wire [YS_W-1:0] read_sym;
  wire [OFS_W-1:0] read_offset;

  // Both RAMs register their ports at the input, with one address and enable
  // copy per six macros, because one net to every macro is too slow at 600 MHz.
  // A word read with the address of clock q is registered at the end of q+1.
  dvk_ram_1r1w #(
      .ADDR_W   (IDX_W),
      .DATA_W   (OFS_W + WIN_W),
      .INPUT_REG(1)
  ) u_store (
      .clk  (clk),
      .we   (sym_in),
      .waddr(write_idx),
      .wdata({s_win_offset, s_win_data}),
      .re   (dd_in || blind_valid_reg[2]),
      .raddr(read_idx),
      .rdata({read_offset, read_win})
  );

  // Outputs sit in a RAM of their own, so that decisions reach them in every
  // algorithm while the window RAM serves the CMA and RDE reads.
  dvk_ram_1r1w #(
      .ADDR_W   (IDX_W),
      .DATA_W   (YS_W),
      .INPUT_REG(1)
  ) u_out_store (
      .clk  (clk),
      .we   (sym_in),
      .waddr(write_idx),
      .wdata(sym_grad),
      .re   (dec_in),
      .raddr(dec_idx),
      .rdata(read_sym)
  );

  always @(posedge clk) begin
    if (clear) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= dd_use || blind_read;
    end
  end

  always @(posedge clk) begin
    read_dd_reg  <= dd_in;
    read_alg_reg <= dd_in ? DVK_EQ_DD : (blind_rde_reg[2] ? DVK_EQ_RDE : DVK_EQ_CMA);
    read_mod_reg <= dd_in ? cfg_mod : blind_mod_reg[2];
  end

  // window delay, negated Q parts for the gradient
  reg [1:0] win_valid_reg;
  reg [1:0] win_dd_reg;
  reg [1:0] win_alg_reg[0:1];
  reg [1:0] win_mod_reg[0:1];
  reg [OFS_W-1:0] win_ofs_reg;
  reg [WIN_W-1:0] win2_reg;
  reg [2*GWIN_N*NQ_W-1:0] nq2_reg;
  reg [2*GWIN_N*NQ_W-1:0] nq_next;

  always @(*) begin
    for (elem = 0; elem < 2 * GWIN_N; elem = elem + 1) begin
      nq_next[elem*NQ_W+:NQ_W] = -{
        read_win[(2*elem+2)*DVK_SMP_W-1], read_win[(2*elem+1)*DVK_SMP_W+:DVK_SMP_W]
      };
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      win_valid_reg <= 2'd0;
    end else begin
      win_valid_reg <= {win_valid_reg[0], read_valid_reg};
    end
  end

  always @(posedge clk) begin
    win_dd_reg <= {win_dd_reg[0], read_dd_reg};
    win_alg_reg[0] <= read_alg_reg;
    win_alg_reg[1] <= win_alg_reg[0];
    win_mod_reg[0] <= read_mod_reg;
    win_mod_reg[1] <= win_mod_reg[0];
    win_ofs_reg <= read_offset;
    win2_reg <= read_win;
    nq2_reg <= nq_next;
  end

  // DD errors
  wire [2*S*ERR_CPX-1:0] dd_err;
  wire [2*S*ERR_CPX-1:0] dd_plain;
  wire [  2*S*2*U_W-1:0] dd_rotated;

  dvk_mup_dd #(
      .LANES (2 * S),
      .SYM_W (DVK_SYM_W),
      .PHS_W (DVK_PHS_W),
      .ERR_W (ERR_W),
      .GAIN_W(GDD_W)
  ) u_dd (
      .clk       (clk),
      .dec_data  (s_dec_data),
      .dec_phasor(s_dec_phasor),
      .out_word  (read_sym),
      .gain_dd   (gain_dd),
      .err       (dd_err),
      .plain     (dd_plain),
      .rotated   (dd_rotated)
  );

  // gain estimate and decision quality
  dvk_mup_quality #(
      .LANES  (S),
      .SYM_W  (DVK_SYM_W),
      .PHS_W  (DVK_PHS_W),
      .ERR_W  (ERR_W),
      .DQ_W   (DVK_DQ_W),
      .GTERM_W(GTERM_W),
      .GDD_W  (GDD_W)
  ) u_quality (
      .clk       (clk),
      .clear     (quality_clear),
      .beat_valid(dec_in && dec_clean),
      .modulation(cfg_mod),
      .rotated   (dd_rotated),
      .plain     (dd_plain),
      .sym       (read_sym),
      .scale     (s_scale),
      .gain_rde  (gain_rde),
      .gain_dd   (gain_dd),
      .dq_valid  (dq_valid),
      .dq_level  (dq_level)
  );

  // recentering and re-seed
  wire [4*DVK_NTAP*2*DVK_TAP_W-1:0] tap_bus;
  wire shift_down;
  wire shift_up;
  wire reseed_load;
  wire [4:0] reseed_point;
  wire [OFS_W-1:0] offset_now;
  wire event_now;

  dvk_mup_centre #(
      .NTAP (DVK_NTAP),
      .TAP_W(DVK_TAP_W)
  ) u_centre (
      .clk            (clk),
      .clear          (clear),
      .algorithm      (algorithm),
      .cfg_recentre_en(cfg_recentre_en),
      .cfg_reseed_en  (cfg_reseed_en),
      .tap_valid      (m_tap_valid),
      .taps           (tap_bus),
      .shift_down     (shift_down),
      .shift_up       (shift_up),
      .reseed_load    (reseed_load),
      .reseed_point   (reseed_point),
      .offset         (offset_now),
      .tap_event      (event_now),
      .tap_limit      (tap_limit),
      .reseed_event   (reseed_event)
  );

  // master taps
  dvk_mup_update #(
      .LANES    (S),
      .NTAP     (DVK_NTAP),
      .SMP_W    (DVK_SMP_W),
      .TAP_W    (DVK_TAP_W),
      .ERR_W    (ERR_W),
      .OFS_W    (OFS_W),
      .SHIFT_CMA(SHIFT_CMA),
      .SHIFT_DD (SHIFT_DD),
      .SHIFT_V  (SHIFT_V),
      .LEAK_V   (LEAK_V),
      .LOW_PASS ((SPC >= 32) ? 1 : 0)
  ) u_update (
      .clk         (clk),
      .clear       (clear),
      .algorithm   (algorithm),
      .track       (track),
      .err_valid   (win_valid_reg[1]),
      .err_dd      (win_dd_reg[1]),
      .err_alg     (win_alg_reg[1]),
      .dd_err      (dd_err),
      .blind_err   (blind_err),
      .err_offset  (win_ofs_reg),
      .win         (win2_reg),
      .win_nq      (nq2_reg),
      .shift_down  (shift_down),
      .shift_up    (shift_up),
      .reseed_load (reseed_load),
      .reseed_point(reseed_point),
      .offset      (offset_now),
      .tap_event   (event_now),
      .tap_valid   (m_tap_valid),
      .tap_data    (tap_bus),
      .tap_offset  (m_tap_offset)
  );

  // convergence flag
  dvk_mup_conv #(
      .LANES(S),
      .ERR_W(ERR_W)
  ) u_conv (
      .clk        (clk),
      .clear      (clear),
      .seq_state  (seq_state),
      .algorithm  (algorithm),
      .reseed_load(reseed_load),
      .err_valid  (win_valid_reg[1]),
      .err_dd     (win_dd_reg[1]),
      .err_alg    (win_alg_reg[1]),
      .err_mod    (win_mod_reg[1]),
      .plain      (dd_plain),
      .disp       (blind_disp),
      .eq_conv    (eq_conv)
  );

  assign m_tap_data = tap_bus;

endmodule
