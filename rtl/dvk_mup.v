// The MUP adapts the 60 master taps once per gradient beat. CMA and RDE
// errors are formed from the MEQ output as it passes. DD errors wait for
// the phase search's decisions, which are paired by beat number with the
// MEQ output and window kept in a 32-entry beat store. Both error paths
// meet at one error register in front of the gradient and update pipeline.
// Every tap set sent is also measured, so that the taps can be shifted back
// to the centre and a Y row that duplicates the X row can be re-seeded.
// Every decision beat also feeds a gain estimate, which holds the RDE and DD
// outputs at the constellation scale, and the decision-quality average.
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
  output wire tap_limit;
  output wire reseed_event;
  output wire dq_valid;
  output wire [DVK_DQ_W-1:0] dq_level;

  localparam integer S = GRAD_LANES;
  localparam integer LOG_S = $clog2(S);
  localparam integer SYM_CPX = 2 * DVK_SYM_W;
  localparam integer SMP_CPX = 2 * DVK_SMP_W;
  localparam integer PHS_CPX = 2 * DVK_PHS_W;
  localparam integer ERR_W = 12;
  localparam integer ERR_CPX = 2 * ERR_W;
  localparam integer NQ_W = DVK_SMP_W + 1;
  localparam integer GWIN_N = 2 * S + DVK_NTAP - 1;
  localparam integer WIN_W = 2 * GWIN_N * SMP_CPX;
  localparam integer YS_W = 2 * S * SYM_CPX;
  localparam integer DEPTH = 32;
  localparam integer IDX_W = 5;
  localparam integer DROP_W = 16;
  localparam integer ROT_W = DVK_SYM_W + DVK_PHS_W;
  localparam integer USUM_W = ROT_W + 1;
  localparam integer U_W = USUM_W - 10;
  localparam integer SHIFT_CMA = 9 + LOG_S - 9;
  localparam integer SHIFT_DD = 8 + LOG_S - 9;
  localparam integer MAG_W = ERR_W - 1;
  localparam integer MSUM_W = MAG_W + LOG_S + 3;
  localparam integer F_W = 15;
  localparam integer CNT_W = 7;
  localparam [CNT_W-1:0] CONV_COUNT = 7'd64;
  localparam integer M_W = 24;
  localparam integer M_CPX = 2 * M_W;
  localparam integer OFS_W = 3;
  localparam integer GAIN_W = 22;
  localparam integer GTERM_W = 18;
  localparam integer GDD_W = 12;
  localparam integer GM_W = GDD_W + 2;
  localparam signed [GM_W-1:0] GM_OFFSET = 4096;
  localparam integer ACC_W = U_W + 13;
  localparam [11:0] GAIN_HALF = 12'h800;
  localparam integer QP_W = U_W + ERR_W;
  localparam integer QG_W = QP_W + LOG_S + 2;
  localparam integer QQ_W = 2 * ERR_W - 1 + LOG_S + 2;
  localparam integer GNEXT_W = QG_W - LOG_S + 1;
  localparam integer LEVEL_W = 22;
  localparam integer SCALE_W = 13;
  localparam integer VPROD_W = DVK_DQ_W + SCALE_W;
  localparam integer LCNT_W = 7;
  localparam [LCNT_W-1:0] LEVEL_RUN = 7'd64;

  // Start taps of XX and YY. From P = 32 on they are a windowed
  // root-raised-cosine at T/2 that sums to 1024, because there the taps adapt
  // too rarely per symbol to close the band above 0.6/T, where the gradient
  // only sees noise. Below P = 32 they are the centre spike.
  localparam [0:0] LOW_PASS_START = SPC >= 32;

  function integer start_tap;
    input integer k;
    input low_pass;
    begin
      if (!low_pass) begin
        start_tap = (k == 7) ? 1024 : 0;
      end else begin
        case (k)
          0, 14:   start_tap = -1;
          1, 13:   start_tap = -3;
          2, 12:   start_tap = 13;
          3, 11:   start_tap = 12;
          4, 10:   start_tap = -65;
          5, 9:    start_tap = -23;
          6, 8:    start_tap = 309;
          7:       start_tap = 540;
          default: start_tap = 0;
        endcase
      end
    end
  endfunction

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

  wire sym_in = s_sym_valid && s_win_valid && !clear;
  wire blind_in = sym_in && ((algorithm == DVK_EQ_CMA) || (algorithm == DVK_EQ_RDE));
  wire dd_in = s_dec_valid && (algorithm == DVK_EQ_DD) && !clear;
  wire dec_in = s_dec_valid && (algorithm != DVK_EQ_HOLD) && !clear;

  // The gain estimate and the quality average restart in hold and whenever
  // the algorithm changes, together with every beat still in their pipeline.
  reg [1:0] alg_prev_reg;
  always @(posedge clk) begin
    alg_prev_reg <= algorithm;
  end

  wire quality_clear = clear || (algorithm == DVK_EQ_HOLD) || (algorithm != alg_prev_reg);
  reg signed [GAIN_W-1:0] gain_reg;

  // gain terms, A/2 for RDE and A/32 for DD, saturated
  wire [GTERM_W-1:0] gain_rde;
  wire [GDD_W-1:0] gain_dd;

  dvk_sat #(
      .IN_W (GAIN_W - 1),
      .OUT_W(GTERM_W)
  ) u_gain_rde (
      .din (gain_reg[GAIN_W-1:1]),
      .dout(gain_rde)
  );

  dvk_sat #(
      .IN_W (GAIN_W - 5),
      .OUT_W(GDD_W)
  ) u_gain_dd (
      .din (gain_reg[GAIN_W-1:5]),
      .dout(gain_dd)
  );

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
  integer conv_stage;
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
  wire dd_use = dd_in && dec_hit;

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
  // the last element of each window only fills the word
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIN_W-1:0] win2_reg;
  reg [2*GWIN_N*NQ_W-1:0] nq2_reg;
  /* verilator lint_on UNUSEDSIGNAL */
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
  reg [2*S*ERR_CPX-1:0] dd_err_reg;
  wire [2*S*ERR_CPX-1:0] dd_plain;
  reg signed [GDD_W-1:0] gain_dd_reg;
  reg signed [GM_W-1:0] gain_minus_reg;
  wire [4*S*QG_W-1:0] quality_gain_terms;
  wire [4*S*QQ_W-1:0] quality_power_terms;

  // W_D of the decision clock, less 4096, for the gain term below
  always @(posedge clk) begin
    gain_dd_reg <= gain_dd;
    gain_minus_reg <= {{(GM_W - GDD_W) {gain_dd_reg[GDD_W-1]}}, gain_dd_reg} - GM_OFFSET;
  end

  generate
    for (n = 0; n < 2 * S; n = n + 1) begin : g_dd
      wire signed [DVK_SYM_W-1:0] d_i = s_dec_data[n*SYM_CPX+:DVK_SYM_W];
      wire signed [DVK_SYM_W-1:0] d_q = s_dec_data[n*SYM_CPX+DVK_SYM_W+:DVK_SYM_W];
      wire signed [DVK_PHS_W-1:0] c_i = s_dec_phasor[n*PHS_CPX+:DVK_PHS_W];
      wire signed [DVK_PHS_W-1:0] c_q = s_dec_phasor[n*PHS_CPX+DVK_PHS_W+:DVK_PHS_W];

      reg signed [ROT_W-1:0] ii_reg;
      reg signed [ROT_W-1:0] qq_reg;
      reg signed [ROT_W-1:0] qi_reg;
      reg signed [ROT_W-1:0] iq_reg;

      // rotation by the conjugate phasor
      always @(posedge clk) begin
        ii_reg <= d_i * c_i;
        qq_reg <= d_q * c_q;
        qi_reg <= d_q * c_i;
        iq_reg <= d_i * c_q;
      end

      localparam signed [USUM_W-1:0] HALF = 512;
      // the low ten bits fall off the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [USUM_W-1:0] rot_i = ii_reg + qq_reg + HALF;
      wire signed [USUM_W-1:0] rot_q = qi_reg - iq_reg + HALF;
      /* verilator lint_on UNUSEDSIGNAL */

      reg signed [U_W-1:0] u_i_reg;
      reg signed [U_W-1:0] u_q_reg;

      always @(posedge clk) begin
        u_i_reg <= rot_i[USUM_W-1:10];
        u_q_reg <= rot_q[USUM_W-1:10];
      end

      // error against the stored output, with and without the gain term
      wire signed [DVK_SYM_W-1:0] y_i = read_sym[n*SYM_CPX+:DVK_SYM_W];
      wire signed [DVK_SYM_W-1:0] y_q = read_sym[n*SYM_CPX+DVK_SYM_W+:DVK_SYM_W];
      wire signed [U_W:0] diff_i = {u_i_reg[U_W-1], u_i_reg} - {{(U_W + 1 - DVK_SYM_W) {y_i[DVK_SYM_W-1]}}, y_i};
      wire signed [U_W:0] diff_q = {u_q_reg[U_W-1], u_q_reg} - {{(U_W + 1 - DVK_SYM_W) {y_q[DVK_SYM_W-1]}}, y_q};

      // The word arrives in the clock of the error register, so u - y + round(y*W_D/4096)
      // is formed as one multiply-add, (4096*u + 2048 + y*(W_D - 4096)) >> 12, which is
      // exact because 4096*u has no bits below the shift.
      wire signed [ACC_W-1:0] base_i = $signed({u_i_reg[U_W-1], u_i_reg, GAIN_HALF});
      wire signed [ACC_W-1:0] base_q = $signed({u_q_reg[U_W-1], u_q_reg, GAIN_HALF});
      // the low twelve bits fall off the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] acc_i = base_i + y_i * gain_minus_reg;
      wire signed [ACC_W-1:0] acc_q = base_q + y_q * gain_minus_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [U_W+1:0] full_i = {acc_i[ACC_W-1], acc_i[ACC_W-1:12]};
      wire signed [U_W+1:0] full_q = {acc_q[ACC_W-1], acc_q[ACC_W-1:12]};
      wire [ERR_W-1:0] e_i;
      wire [ERR_W-1:0] e_q;
      wire [ERR_W-1:0] e0_i;
      wire [ERR_W-1:0] e0_q;

      dvk_sat #(
          .IN_W (U_W + 2),
          .OUT_W(ERR_W)
      ) u_sat_i (
          .din (full_i),
          .dout(e_i)
      );

      dvk_sat #(
          .IN_W (U_W + 2),
          .OUT_W(ERR_W)
      ) u_sat_q (
          .din (full_q),
          .dout(e_q)
      );

      dvk_sat #(
          .IN_W (U_W + 1),
          .OUT_W(ERR_W)
      ) u_sat0_i (
          .din (diff_i),
          .dout(e0_i)
      );

      dvk_sat #(
          .IN_W (U_W + 1),
          .OUT_W(ERR_W)
      ) u_sat0_q (
          .din (diff_q),
          .dout(e0_q)
      );

      always @(posedge clk) begin
        dd_err_reg[n*ERR_CPX+:ERR_CPX] <= {e_q, e_i};
      end

      // gain and power products of the quality measure
      reg signed [U_W-1:0] u2_i_reg;
      reg signed [U_W-1:0] u2_q_reg;
      reg signed [ERR_W-1:0] e0_i_reg;
      reg signed [ERR_W-1:0] e0_q_reg;
      reg signed [QP_W-1:0] ue_i_reg;
      reg signed [QP_W-1:0] ue_q_reg;
      reg [2*ERR_W-2:0] ee_i_reg;
      reg [2*ERR_W-2:0] ee_q_reg;

      always @(posedge clk) begin
        u2_i_reg <= u_i_reg;
        u2_q_reg <= u_q_reg;
        e0_i_reg <= e0_i;
        e0_q_reg <= e0_q;
      end

      /* verilator lint_off WIDTHTRUNC */
      // a square of a 12-bit part is at most 2^22
      always @(posedge clk) begin
        ue_i_reg <= u2_i_reg * e0_i_reg;
        ue_q_reg <= u2_q_reg * e0_q_reg;
        ee_i_reg <= e0_i_reg * e0_i_reg;
        ee_q_reg <= e0_q_reg * e0_q_reg;
      end
      /* verilator lint_on WIDTHTRUNC */

      assign dd_plain[n*ERR_CPX+:ERR_CPX] = {e0_q_reg, e0_i_reg};
      assign quality_gain_terms[(2*n)*QG_W+:QG_W] = {{(QG_W - QP_W) {ue_i_reg[QP_W-1]}}, ue_i_reg};
      assign quality_gain_terms[(2*n+1)*QG_W+:QG_W] = {
        {(QG_W - QP_W) {ue_q_reg[QP_W-1]}}, ue_q_reg
      };
      assign quality_power_terms[(2*n)*QQ_W+:QQ_W] = {{(QQ_W - 2 * ERR_W + 1) {1'b0}}, ee_i_reg};
      assign quality_power_terms[(2*n+1)*QQ_W+:QQ_W] = {{(QQ_W - 2 * ERR_W + 1) {1'b0}}, ee_q_reg};
    end
  endgenerate

  // quality pipeline: decision beat in q, products in q+3, sums in q+6
  wire [QG_W-1:0] quality_gain_sum;
  wire [QQ_W-1:0] quality_power_sum;
  reg [9:0] quality_valid_reg;
  reg [1:0] quality_mod_reg[0:9];
  integer quality_stage;

  always @(posedge clk) begin
    if (quality_clear) begin
      quality_valid_reg <= 10'd0;
    end else begin
      quality_valid_reg <= {quality_valid_reg[8:0], dec_in && dec_hit};
    end
  end

  always @(posedge clk) begin
    quality_mod_reg[0] <= cfg_mod;
    for (quality_stage = 1; quality_stage < 10; quality_stage = quality_stage + 1) begin
      quality_mod_reg[quality_stage] <= quality_mod_reg[quality_stage-1];
    end
  end

  dvk_meq_tree #(
      .N       (4 * S),
      .W       (QG_W),
      .CUT_MASK((1 << 3) | (1 << 6))
  ) u_gain_tree (
      .clk (clk),
      .din (quality_gain_terms),
      .dout(quality_gain_sum)
  );

  dvk_meq_tree #(
      .N       (4 * S),
      .W       (QQ_W),
      .CUT_MASK((1 << 3) | (1 << 6))
  ) u_power_tree (
      .clk (clk),
      .din (quality_power_terms),
      .dout(quality_power_sum)
  );

  // gain estimate A, 8 (64QAM) or 4 (16QAM) times the smoothed mean of Re(u conj(u - y))
  wire quality_qam = (quality_mod_reg[6] == DVK_MOD_16QAM) || (quality_mod_reg[6] == DVK_MOD_64QAM);
  // the low bits fall off the mean
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [QG_W-1:0] gain_sum = quality_gain_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  // 64QAM adds half and 16QAM a quarter of the mean, the most each gain loop takes without ringing
  wire quality_64qam = (quality_mod_reg[6] == DVK_MOD_64QAM);
  wire signed [GNEXT_W-1:0] gain_mean = $signed(
      quality_64qam ? {{(GNEXT_W - QG_W + LOG_S + 2) {gain_sum[QG_W-1]}}, gain_sum[QG_W-1:LOG_S+2]}
                    : {{(GNEXT_W - QG_W + LOG_S + 3) {gain_sum[QG_W-1]}}, gain_sum[QG_W-1:LOG_S+3]}
  );
  wire signed [GNEXT_W-1:0] gain_wide = $signed(
      {{(GNEXT_W - GAIN_W) {gain_reg[GAIN_W-1]}}, gain_reg}
  );
  wire signed [GNEXT_W-1:0] gain_next = gain_wide + gain_mean - (gain_wide >>> 4);
  wire [GAIN_W-1:0] gain_sat;

  dvk_sat #(
      .IN_W (GNEXT_W),
      .OUT_W(GAIN_W)
  ) u_gain_sat (
      .din (gain_next),
      .dout(gain_sat)
  );

  always @(posedge clk) begin
    if (quality_clear) begin
      gain_reg <= {GAIN_W{1'b0}};
    end else if (quality_valid_reg[6] && quality_qam) begin
      gain_reg <= gain_sat;
    end
  end

  // error power per beat in units of D^2 / 4096
  // the low bits fall off the mean
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QQ_W-1:0] power_sum = quality_power_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire power_over = |power_sum[QQ_W-1:LOG_S+1+DVK_DQ_W];
  reg [DVK_DQ_W-1:0] power_mean_reg;
  reg [VPROD_W-1:0] power_prod_reg;
  reg [DVK_DQ_W-1:0] level_step_reg;
  reg [SCALE_W-1:0] level_scale;

  always @(*) begin
    case (quality_mod_reg[7])
      DVK_MOD_64QAM: level_scale = 13'd5350;
      DVK_MOD_16QAM: level_scale = 13'd1291;
      default: level_scale = 13'd256;
    endcase
  end

  // the low ten bits fall off the scale
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VPROD_W-1:0] power_prod = power_prod_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire level_over = |power_prod[VPROD_W-1:10+DVK_DQ_W];

  always @(posedge clk) begin
    power_mean_reg <= power_over ? {DVK_DQ_W{1'b1}} : power_sum[LOG_S+1+:DVK_DQ_W];
    power_prod_reg <= power_mean_reg * level_scale;
    level_step_reg <= level_over ? {DVK_DQ_W{1'b1}} : power_prod[10+:DVK_DQ_W];
  end

  // quality average, 64 times dq_level, loaded by the first beat after a restart
  reg  [LEVEL_W-1:0] level_reg;
  reg  [ LCNT_W-1:0] level_count_reg;
  wire [LEVEL_W-1:0] level_step = {{(LEVEL_W - DVK_DQ_W) {1'b0}}, level_step_reg};

  always @(posedge clk) begin
    if (quality_clear) begin
      level_reg <= {LEVEL_W{1'b0}};
      level_count_reg <= {LCNT_W{1'b0}};
    end else if (quality_valid_reg[9]) begin
      level_reg <= (level_count_reg == {LCNT_W{1'b0}}) ? {level_step_reg, 6'd0} :
          level_reg + level_step - (level_reg >> 6);
      if (level_count_reg != LEVEL_RUN) begin
        level_count_reg <= level_count_reg + 1'b1;
      end
    end
  end

  // error register, both paths
  wire upd_valid = win_valid_reg[1];
  wire [2*S*ERR_CPX-1:0] err_now = win_dd_reg[1] ? dd_err_reg : blind_err;

  reg [3:0] upd_valid_reg;
  reg [2:0] upd_dd_reg;
  reg [OFS_W-1:0] upd_ofs_reg[0:2];

  always @(posedge clk) begin
    if (clear) begin
      upd_valid_reg <= 4'd0;
    end else begin
      upd_valid_reg <= {upd_valid_reg[2:0], upd_valid};
    end
  end

  always @(posedge clk) begin
    upd_dd_reg <= {upd_dd_reg[1:0], win_dd_reg[1]};
    upd_ofs_reg[0] <= win_ofs_reg;
    upd_ofs_reg[1] <= upd_ofs_reg[0];
    upd_ofs_reg[2] <= upd_ofs_reg[1];
  end

  // tap set, rounded and full precision
  wire [4*DVK_NTAP*2*DVK_TAP_W-1:0] tap_bus;
  wire [M_CPX-1:0] master_arr[0:4*DVK_NTAP-1];

  // recentering and re-seed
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

  // An update is dropped in the clock of a shift or re-seed, and when its
  // beat was filtered at another offset, because its gradient then belongs
  // to taps two positions away.
  wire update_now = upd_valid_reg[2] && (upd_ofs_reg[2] == offset_now) &&
      !(shift_down || shift_up || reseed_load);

  // X row by tap index for the re-seed, index 15 unused
  wire [M_CPX-1:0] xx_master[0:15];
  wire [M_CPX-1:0] xy_master[0:15];

  genvar f;
  genvar k;
  generate
    for (k = 0; k < 16; k = k + 1) begin : g_x_row
      if (k < DVK_NTAP) begin : g_tap
        assign xx_master[k] = master_arr[k];
        assign xy_master[k] = master_arr[DVK_NTAP+k];
      end else begin : g_pad
        assign xx_master[k] = {M_CPX{1'b0}};
        assign xy_master[k] = {M_CPX{1'b0}};
      end
    end
  endgenerate

  // master taps
  generate
    for (f = 0; f < 4; f = f + 1) begin : g_filter
      localparam integer OUT_POL = f / 2;
      localparam integer IN_POL = f % 2;

      wire [S*ERR_CPX-1:0] err_row = err_now[OUT_POL*S*ERR_CPX+:S*ERR_CPX];

      for (k = 0; k < DVK_NTAP; k = k + 1) begin : g_tap
        wire [S*SMP_CPX-1:0] win_tap;
        wire [S*NQ_W-1:0] nq_tap;
        wire [M_CPX-1:0] from_above;
        wire [M_CPX-1:0] from_below;
        wire [M_CPX-1:0] from_x_row;
        wire [M_CPX-1:0] load_value;
        wire load;

        for (n = 0; n < S; n = n + 1) begin : g_pick
          assign win_tap[n*SMP_CPX+:SMP_CPX] = win2_reg[(IN_POL*GWIN_N+2*n+k)*SMP_CPX+:SMP_CPX];
          assign nq_tap[n*NQ_W+:NQ_W] = nq2_reg[(IN_POL*GWIN_N+2*n+k)*NQ_W+:NQ_W];
        end

        // neighbours two positions away, zero past the ends
        if (k + 2 < DVK_NTAP) begin : g_above
          assign from_above = master_arr[f*DVK_NTAP+k+2];
        end else begin : g_above_end
          assign from_above = {M_CPX{1'b0}};
        end

        if (k >= 2) begin : g_below
          assign from_below = master_arr[f*DVK_NTAP+k-2];
        end else begin : g_below_end
          assign from_below = {M_CPX{1'b0}};
        end

        // Y row from the X row reversed about the reseed point. The negation
        // is a ones' complement, so no carry chain follows the mux.
        if (f >= 2) begin : g_reverse
          localparam [5:0] TAP_INDEX = k;
          localparam [4:0] TAP_COUNT = DVK_NTAP[4:0];
          wire [5:0] source_tap = {1'b0, reseed_point} - TAP_INDEX;
          wire source_ok = !source_tap[5] && (source_tap[4:0] < TAP_COUNT);
          wire [M_CPX-1:0] source = (f == 2) ? xy_master[source_tap[3:0]] : xx_master[source_tap[3:0]];
          wire [M_W-1:0] source_i = source[M_W-1:0];
          wire [M_W-1:0] source_q = source[M_CPX-1:M_W];
          wire [M_CPX-1:0] mirrored = (f == 2) ? {source_q, ~source_i} : {~source_q, source_i};
          assign from_x_row = source_ok ? mirrored : {M_CPX{1'b0}};
          assign load = shift_down || shift_up || reseed_load;
        end else begin : g_keep
          assign from_x_row = {M_CPX{1'b0}};
          assign load = shift_down || shift_up;
        end

        assign load_value = shift_down ? from_above : (shift_up ? from_below : from_x_row);

        dvk_mup_tap #(
            .LANES    (S),
            .ERR_W    (ERR_W),
            .SMP_W    (DVK_SMP_W),
            .M_W      (M_W),
            .TAP_W    (DVK_TAP_W),
            .GRAD_W   (28),
            .SHIFT_CMA(SHIFT_CMA),
            .SHIFT_DD (SHIFT_DD),
            .LEAK     (16),
            .INIT_I   ((f == 0 || f == 3) ? start_tap(k, LOW_PASS_START) : 0)
        ) u_tap (
            .clk       (clk),
            .init      (clear),
            .err       (err_row),
            .win       (win_tap),
            .win_nq    (nq_tap),
            .update    (update_now),
            .update_dd (upd_dd_reg[2]),
            .load      (load),
            .load_value(load_value),
            .master    (master_arr[f*DVK_NTAP+k]),
            .tap       (tap_bus[(f*DVK_NTAP+k)*2*DVK_TAP_W+:2*DVK_TAP_W])
        );
      end
    end
  endgenerate

  // tap strobe and offset of the rounded set
  reg tap_valid_reg;
  reg [OFS_W-1:0] offset_out_reg;
  always @(posedge clk) begin
    if (clear) begin
      tap_valid_reg <= 1'b1;
    end else begin
      tap_valid_reg <= upd_valid_reg[3] || event_now;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      offset_out_reg <= {OFS_W{1'b0}};
    end else begin
      offset_out_reg <= offset_now;
    end
  end

  // convergence metric: radius error for CMA and RDE, error for DD
  wire [4*S*MSUM_W-1:0] mag_terms;
  reg [4*S*MAG_W-1:0] mag_reg;
  reg [1:0] conv_alg_reg[0:3];
  reg [1:0] conv_mod_reg[0:3];

  generate
    for (n = 0; n < 4 * S; n = n + 1) begin : g_mag
      // the DD flag measures the error without its gain term
      wire [ERR_W-1:0] part = dd_plain[n*ERR_W+:ERR_W];
      wire [MAG_W-1:0] ones = part[MAG_W-1:0] ^ {MAG_W{part[ERR_W-1]}};
      always @(posedge clk) begin
        mag_reg[n*MAG_W+:MAG_W] <= win_dd_reg[1] ? ones : blind_disp[(n/2)*MAG_W+:MAG_W];
      end
      assign mag_terms[n*MSUM_W+:MSUM_W] = {{(MSUM_W - MAG_W) {1'b0}}, mag_reg[n*MAG_W+:MAG_W]};
    end
  endgenerate

  always @(posedge clk) begin
    conv_alg_reg[0] <= win_alg_reg[1];
    conv_mod_reg[0] <= win_mod_reg[1];
    for (conv_stage = 1; conv_stage < 4; conv_stage = conv_stage + 1) begin
      conv_alg_reg[conv_stage] <= conv_alg_reg[conv_stage-1];
      conv_mod_reg[conv_stage] <= conv_mod_reg[conv_stage-1];
    end
  end

  wire [MSUM_W-1:0] mag_sum;

  dvk_meq_tree #(
      .N       (4 * S),
      .W       (MSUM_W),
      .CUT_MASK(1 << 4)
  ) u_mag_tree (
      .clk (clk),
      .din (mag_terms),
      .dout(mag_sum)
  );

  // state or algorithm change seen on the inputs
  reg [DVK_ST_W-1:0] state_seen_reg;
  reg [1:0] alg_seen_reg;
  always @(posedge clk) begin
    state_seen_reg <= seq_state;
    alg_seen_reg   <= algorithm;
  end

  wire conv_clear = clear || (seq_state != state_seen_reg) || (algorithm != alg_seen_reg) || reseed_load;

  // smoothed metric
  // The first update after a clear loads 16 times its own mean, so that the
  // metric never starts below the threshold and passes an unconverged run.
  reg [F_W-1:0] metric_reg;
  reg [1:0] last_alg_reg;
  reg alg_change_reg;
  wire alg_change = (conv_alg_reg[2] != last_alg_reg);
  /* verilator lint_off WIDTHTRUNC */
  // the mean part magnitude is below 2^11, so the top bits of the shifted sums are zero
  wire [F_W-1:0] metric_step = mag_sum >> (LOG_S + 2);
  wire [F_W-1:0] metric_load = mag_sum >> (LOG_S - 2);
  /* verilator lint_on WIDTHTRUNC */

  always @(posedge clk) begin
    if (conv_clear) begin
      metric_reg <= {F_W{1'b0}};
      last_alg_reg <= DVK_EQ_HOLD;
      alg_change_reg <= 1'b0;
    end else if (upd_valid_reg[2]) begin
      metric_reg <= alg_change ? metric_load : metric_reg - (metric_reg >> 4) + metric_step;
      last_alg_reg <= conv_alg_reg[2];
      alg_change_reg <= alg_change;
    end
  end

  // thresholds on the metric
  reg [F_W-1:0] threshold;
  always @(*) begin
    if (conv_alg_reg[3] == DVK_EQ_DD) begin
      case (conv_mod_reg[3])
        DVK_MOD_16QAM: threshold = 15'd370;
        DVK_MOD_64QAM: threshold = 15'd185;
        default: threshold = 15'd830;
      endcase
    end else if (conv_alg_reg[3] == DVK_EQ_RDE) begin
      threshold = (conv_mod_reg[3] == DVK_MOD_64QAM) ? 15'd600 : 15'd1440;
    end else begin
      case (conv_mod_reg[3])
        DVK_MOD_16QAM: threshold = 15'd5350;
        DVK_MOD_64QAM: threshold = 15'd5750;
        default: threshold = 15'd3580;
      endcase
    end
  end

  reg  [CNT_W-1:0] conv_cnt_reg;
  wire [CNT_W-1:0] conv_cnt_base = alg_change_reg ? {CNT_W{1'b0}} : conv_cnt_reg;

  always @(posedge clk) begin
    if (conv_clear) begin
      conv_cnt_reg <= {CNT_W{1'b0}};
    end else if (upd_valid_reg[3]) begin
      if (metric_reg >= threshold) begin
        conv_cnt_reg <= {CNT_W{1'b0}};
      end else if (conv_cnt_base != CONV_COUNT) begin
        conv_cnt_reg <= conv_cnt_base + 1'b1;
      end else begin
        conv_cnt_reg <= conv_cnt_base;
      end
    end
  end

  assign m_tap_valid = tap_valid_reg;
  assign m_tap_data = tap_bus;
  assign m_tap_offset = offset_out_reg;
  assign eq_conv = (conv_cnt_reg == CONV_COUNT);

  // decision quality
  assign dq_valid = (level_count_reg == LEVEL_RUN);
  assign dq_level = level_reg[LEVEL_W-1:6];

endmodule
