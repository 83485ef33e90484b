// Gain per polarization in front of the phase search, so that the search and
// the slicer see the constellation at its own scale whatever gain the
// equalizer taps hold. We sum the power of 2^14 counted input symbols per
// polarization and compare it with the modulation's mean power plus the
// DMP's noise, using two root tables and one multiply instead of a divide.
// The new gain multiplies from the 16th clock after the closing beat.
module dvk_cpr_scale #(
    parameter integer SPC = 8,
    parameter integer QAM64_EN = 1
) (
    clk,
    init,
    seq_state,
    cfg_mod,
    s_sym_valid,
    s_sym_suspect,
    s_sym_data,
    s_tb_swap,
    s_dmp_sig_pow,
    s_dmp_noise_var,
    m_sym_data,
    m_scale
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire init;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [2-1:0] cfg_mod;
  input wire s_sym_valid;
  input wire s_sym_suspect;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_sym_data;
  input wire s_tb_swap;
  input wire [2 * DVK_POW_W-1:0] s_dmp_sig_pow;
  input wire [2 * DVK_POW_W-1:0] s_dmp_noise_var;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_sym_data;
  output wire [2 * DVK_SCALE_W-1:0] m_scale;

  // widths
  localparam integer SYMS = 2 * SPC;
  localparam integer COPY_LANES = (SPC < 4) ? SPC : 4;
  localparam integer GROUPS = SPC / COPY_LANES;
  localparam integer LOG_P = $clog2(SPC);
  localparam integer FRAC_W = 12;
  localparam integer POWER_W = 2 * DVK_SYM_W;
  localparam integer BEAT_W = POWER_W + LOG_P;
  localparam integer SUM_W = DVK_SCALE_BLOCK_LOG2 + POWER_W;
  localparam integer LOW_W = 32;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer COUNT_W = DVK_SCALE_BLOCK_LOG2 - LOG_P;
  localparam integer EXP_W = 6;
  localparam integer SHIFT_W = 4;
  localparam integer MANT_W = 7;
  localparam integer INDEX_W = MANT_W + 1;
  localparam integer ROM_W = 16;
  localparam integer RATIO_W = 2 * ROM_W;
  localparam integer QUOT_W = RATIO_W - FRAC_W;
  localparam integer MEAN_W = 16;
  localparam integer NOISE_W = 14;
  localparam integer TARGET_W = MEAN_W + 1;
  localparam integer EXP_MIN = 18;

  // Clocks from the closing beat. The sums close after two clocks of squares,
  // the tree and two accumulator clocks, the gain stages take five more, and
  // the load waits for the 15th clock. This leaves no spare clock at SPC = 64.
  localparam integer FLAG_LAT = 2 + LOG_P;
  localparam integer APPLY_LAT = 15;

  localparam [DVK_SCALE_W-1:0] SCALE_ONE = DVK_SCALE_ONE[DVK_SCALE_W-1:0];
  localparam [DVK_SCALE_W-1:0] SCALE_MAX = DVK_SCALE_MAX[DVK_SCALE_W-1:0];
  localparam [COUNT_W-1:0] COUNT_LAST = {COUNT_W{1'b1}};
  localparam [MEAN_W-1:0] MEAN_QPSK = 16'd32768;
  localparam [MEAN_W-1:0] MEAN_16QAM = 16'd33499;
  localparam [MEAN_W-1:0] MEAN_64QAM = 16'd34632;
  localparam [NOISE_W-1:0] NOISE_MAX = {NOISE_W{1'b1}};

  localparam integer LOG2_IN_W = SUM_W;
  localparam integer LOG2_OUT_W = EXP_W;
  `include "dvk_log2.vh"

  function automatic [NOISE_W-1:0] noise_term;
    input [DVK_POW_W-1:0] sig_pow;
    input [DVK_POW_W-1:0] noise_var;
    begin
      if (sig_pow == {DVK_POW_W{1'b0}}) begin
        noise_term = {NOISE_W{1'b0}};
      end else if (|noise_var[DVK_POW_W-1:NOISE_W]) begin
        noise_term = NOISE_MAX;
      end else begin
        noise_term = noise_var[NOISE_W-1:0];
      end
    end
  endfunction

  // restarts
  // Entering SIGNAL restarts the measure like acq_restart, as in the MUP.
  reg signal_seen_reg;

  always @(posedge clk) begin
    signal_seen_reg <= (seq_state == DVK_ST_SIGNAL);
  end

  wire restart = init || ((seq_state == DVK_ST_SIGNAL) && !signal_seen_reg);

  // gain registers
  // A restart reaches the registers one clock late, and in that clock the
  // output shows 1.0 instead, as the groups multiply with it. This keeps the
  // restart, which comes from input ports in its own clock, off the gains.
  reg restart_reg;
  reg [2*DVK_SCALE_W-1:0] scale_reg;
  wire [2*DVK_SCALE_W-1:0] gain_next;
  wire apply;

  always @(posedge clk) begin
    restart_reg <= restart;
  end

  always @(posedge clk) begin
    if (restart_reg) begin
      scale_reg <= {SCALE_ONE, SCALE_ONE};
    end else if (apply) begin
      scale_reg <= gain_next;
    end
  end

  assign m_scale = restart_reg ? {SCALE_ONE, SCALE_ONE} : scale_reg;

  // symbol groups with their own gain copies, products and powers
  wire [SYMS*POWER_W-1:0] power_w;

  genvar group;
  generate
    for (group = 0; group < 2 * GROUPS; group = group + 1) begin : g_group
      localparam integer POL = group / GROUPS;
      localparam integer BUS_W = COPY_LANES * 2 * DVK_SYM_W;

      dvk_cpr_scale_group #(
          .SYMS     (COPY_LANES),
          .SYM_W    (DVK_SYM_W),
          .SCALE_W  (DVK_SCALE_W),
          .FRAC_W   (FRAC_W),
          .SCALE_ONE(DVK_SCALE_ONE)
      ) u_group (
          .clk      (clk),
          .restart  (restart),
          .apply    (apply),
          .gain_next(gain_next[POL*DVK_SCALE_W+:DVK_SCALE_W]),
          .sym_in   (s_sym_data[group*BUS_W+:BUS_W]),
          .sym_out  (m_sym_data[group*BUS_W+:BUS_W]),
          .power_out(power_w[group*COPY_LANES*POWER_W+:COPY_LANES*POWER_W])
      );
    end
  endgenerate

  // counted beats
  reg [COUNT_W-1:0] count_reg;
  wire counted = s_sym_valid && !s_sym_suspect && !restart;
  wire closing = counted && (count_reg == COUNT_LAST);

  always @(posedge clk) begin
    if (restart) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (counted) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  // beat flags to the accumulators
  reg [FLAG_LAT-1:0] add_pipe_reg;
  reg [FLAG_LAT-1:0] first_pipe_reg;
  reg [FLAG_LAT-1:0] last_pipe_reg;
  reg close_reg;

  always @(posedge clk) begin
    if (restart) begin
      add_pipe_reg <= {FLAG_LAT{1'b0}};
      close_reg <= 1'b0;
    end else begin
      add_pipe_reg <= {add_pipe_reg[FLAG_LAT-2:0], counted};
      close_reg <= add_pipe_reg[FLAG_LAT-1] && last_pipe_reg[FLAG_LAT-1];
    end
    first_pipe_reg <= {first_pipe_reg[FLAG_LAT-2:0], count_reg == {COUNT_W{1'b0}}};
    last_pipe_reg  <= {last_pipe_reg[FLAG_LAT-2:0], count_reg == COUNT_LAST};
  end

  wire acc_add = add_pipe_reg[FLAG_LAT-1];
  wire acc_first = first_pipe_reg[FLAG_LAT-1];

  // target inputs of the closing beat
  reg [MEAN_W-1:0] mean_reg;
  reg [2*NOISE_W-1:0] noise_reg;
  reg halve_reg;
  reg [MEAN_W-1:0] mean_next;

  always @(*) begin
    if ((QAM64_EN != 0) && (cfg_mod == DVK_MOD_64QAM)) begin
      mean_next = MEAN_64QAM;
    end else if ((cfg_mod == DVK_MOD_16QAM) || (cfg_mod == DVK_MOD_64QAM)) begin
      mean_next = MEAN_16QAM;
    end else begin
      mean_next = MEAN_QPSK;
    end
  end

  // CPR output p carries FRM output p ^ swap, whose measure the DMP keeps
  wire [DVK_POW_W-1:0] sig_pow_x = s_dmp_sig_pow[0+:DVK_POW_W];
  wire [DVK_POW_W-1:0] sig_pow_y = s_dmp_sig_pow[DVK_POW_W+:DVK_POW_W];
  wire [DVK_POW_W-1:0] noise_var_x = s_dmp_noise_var[0+:DVK_POW_W];
  wire [DVK_POW_W-1:0] noise_var_y = s_dmp_noise_var[DVK_POW_W+:DVK_POW_W];

  always @(posedge clk) begin
    if (restart) begin
      halve_reg <= 1'b0;
    end else if (closing) begin
      halve_reg <= (seq_state == DVK_ST_LOCKED);
    end
  end

  always @(posedge clk) begin
    if (closing) begin
      mean_reg <= mean_next;
      if (s_tb_swap) begin
        noise_reg <= {noise_term(sig_pow_x, noise_var_x), noise_term(sig_pow_y, noise_var_y)};
      end else begin
        noise_reg <= {noise_term(sig_pow_y, noise_var_y), noise_term(sig_pow_x, noise_var_x)};
      end
    end
  end

  // load strobe
  reg [APPLY_LAT-1:0] apply_pipe_reg;

  always @(posedge clk) begin
    if (restart) begin
      apply_pipe_reg <= {APPLY_LAT{1'b0}};
    end else begin
      apply_pipe_reg <= {apply_pipe_reg[APPLY_LAT-2:0], closing};
    end
  end

  assign apply = apply_pipe_reg[APPLY_LAT-1];

  // sums and gains per polarization

  genvar pol;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [BEAT_W-1:0] beat_power;

      dvk_dmp_tree #(
          .N    (SPC),
          .IN_W (POWER_W),
          .OUT_W(BEAT_W)
      ) u_tree (
          .clk(clk),
          .din(power_w[pol*SPC*POWER_W+:SPC*POWER_W]),
          .sum(beat_power)
      );

      // accumulator
      // The sum is wider than one adder stage, so the carry out of the low
      // word goes into the high bits one clock later.
      reg [LOW_W-1:0] low_reg;
      reg carry_reg;
      reg [HIGH_W-1:0] high_reg;
      reg [SUM_W-1:0] closed_reg;
      wire [LOW_W-1:0] low_base = acc_first ? {LOW_W{1'b0}} : low_reg;
      wire [LOW_W:0] low_sum = {1'b0, low_base} + {{(LOW_W + 1 - BEAT_W) {1'b0}}, beat_power};
      wire [HIGH_W-1:0] high_sum = high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg};

      always @(posedge clk) begin
        if (acc_add) begin
          low_reg   <= low_sum[LOW_W-1:0];
          carry_reg <= low_sum[LOW_W];
        end else begin
          carry_reg <= 1'b0;
        end
        if (acc_add && acc_first) begin
          high_reg <= {HIGH_W{1'b0}};
        end else begin
          high_reg <= high_sum;
        end
        if (close_reg) begin
          closed_reg <= {high_sum, low_reg};
        end
      end

      // 1: leading one and target
      reg [SUM_W-1:0] sum1_reg;
      reg [EXP_W-1:0] exp1_reg;
      reg small1_reg;
      reg [TARGET_W-1:0] target1_reg;

      always @(posedge clk) begin
        sum1_reg <= closed_reg;
        exp1_reg <= log2_floor(closed_reg);
        small1_reg <= ~|closed_reg[SUM_W-1:EXP_MIN];
        target1_reg <= {1'b0, mean_reg} + {2'b00, noise_reg[pol*NOISE_W+:NOISE_W], 1'b0};
      end

      // 2: table indices and shift
      // Only the seven bits below the leading one index the table.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] mant = sum1_reg >> (exp1_reg - MANT_W[EXP_W-1:0]);
      /* verilator lint_on UNUSEDSIGNAL */
      wire target_high = target1_reg[TARGET_W-1];
      // k - 13 = j_S - j_T - 1, with j_S = e_S / 2 and j_T = 8 for T >= 2^16
      // and 7 below. It lies in 0 to 8 whenever the sum is not small, so four
      // bits of j_S give it exactly.
      wire [SHIFT_W-1:0] shift_k = exp1_reg[SHIFT_W:1] - (target_high ? 4'd9 : 4'd8);
      reg [INDEX_W-1:0] index_s2_reg;
      reg [INDEX_W-1:0] index_t2_reg;
      reg [SHIFT_W-1:0] shift2_reg;
      reg small2_reg;

      always @(posedge clk) begin
        index_s2_reg <= {exp1_reg[0], mant[MANT_W-1:0]};
        index_t2_reg <= target_high ? {1'b0, target1_reg[TARGET_W-2-:MANT_W]} :
            {1'b1, target1_reg[TARGET_W-3-:MANT_W]};
        shift2_reg <= shift_k[SHIFT_W-1:0];
        small2_reg <= small1_reg;
      end

      // 3: root tables
      wire [ROM_W-1:0] rs_value;
      wire [ROM_W-1:0] sq_value;
      reg [ROM_W-1:0] rs3_reg;
      reg [ROM_W-1:0] sq3_reg;
      reg [SHIFT_W-1:0] shift3_reg;
      reg small3_reg;

      dvk_cpr_scale_rs_rom u_rs (
          .index(index_s2_reg),
          .value(rs_value)
      );

      dvk_cpr_scale_sq_rom u_sq (
          .index(index_t2_reg),
          .value(sq_value)
      );

      always @(posedge clk) begin
        rs3_reg <= rs_value;
        sq3_reg <= sq_value;
        shift3_reg <= shift2_reg;
        small3_reg <= small2_reg;
      end

      // 4: product
      reg [RATIO_W-1:0] ratio4_reg;
      reg [SHIFT_W-1:0] shift4_reg;
      reg small4_reg;

      always @(posedge clk) begin
        ratio4_reg <= sq3_reg * rs3_reg;
        shift4_reg <= shift3_reg;
        small4_reg <= small3_reg;
      end

      // 5: shift by k - 1, then round the last bit
      // The low bits drop out in the shift by twelve and in the halving.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [RATIO_W-1:0] ratio = ratio4_reg;
      wire [QUOT_W-1:0] quot = ratio[RATIO_W-1:FRAC_W] >> shift4_reg;
      wire [QUOT_W:0] quot_up = {1'b0, quot} + 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [QUOT_W-1:0] round5_reg;
      reg small5_reg;

      always @(posedge clk) begin
        round5_reg <= quot_up[QUOT_W:1];
        small5_reg <= small4_reg;
      end

      // limit
      wire [DVK_SCALE_W-1:0] measure =
          (small5_reg || (|round5_reg[QUOT_W-1:DVK_SCALE_W])) ? SCALE_MAX :
          round5_reg[DVK_SCALE_W-1:0];

      // A block closed in LOCKED moves the gain halfway, rounded up. A full step,
      // one block late, feeds the equalizer's gain wander back into the slicer.
      // The halving drops the low bit.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DVK_SCALE_W:0] halfway = {1'b0, scale_reg[pol*DVK_SCALE_W+:DVK_SCALE_W]} +
          {1'b0, measure} + 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */

      assign gain_next[pol*DVK_SCALE_W+:DVK_SCALE_W] = halve_reg ? halfway[DVK_SCALE_W:1] : measure;
    end
  endgenerate

endmodule
