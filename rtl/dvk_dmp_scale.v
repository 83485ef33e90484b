// Noise variance, signal power, LLR scale and compression reach of one
// polarization from the closed sums of a superframe. Means and the scale both
// use the normalized reciprocal table instead of a divide. Ten register stages.
module dvk_dmp_scale #(
    parameter integer ACC_W = 32,
    parameter integer CNT_W = 16,
    parameter integer POW_W = 16,
    parameter integer GRID_W = 8,
    parameter integer COMP_W = 8,
    parameter integer MIN_COUNT = 64
) (
    input  wire              clk,
    input  wire              clear,
    input  wire              s_valid,
    input  wire [ ACC_W-1:0] s_err_sum,
    input  wire [ ACC_W-1:0] s_pow_sum,
    input  wire [ CNT_W-1:0] s_count,
    input  wire [GRID_W-1:0] grid,
    input  wire [COMP_W-1:0] s_comp,
    output wire              m_valid,
    output reg               m_update,
    output reg  [ POW_W-1:0] m_noise_var,
    output reg  [ POW_W-1:0] m_sig_pow,
    output reg  [ POW_W-1:0] m_scale,
    output reg  [  COMP_W:0] m_reach
);

  localparam integer STAGES = 10;
  localparam integer MANT_W = 16;
  localparam integer IDX_W = 7;
  localparam integer ROM_W = 12;
  localparam integer SH_W = 6;
  localparam integer LOG_W = 5;
  localparam integer PROD_W = MANT_W + ROM_W;
  localparam integer QUOT_W = GRID_W + ROM_W + 2;
  localparam integer FRAC_SH = 13;
  localparam integer MANT_TOP_INT = MANT_W - 1;
  localparam integer CNT_TOP_INT = CNT_W - 1;
  localparam integer POW_TOP_INT = POW_W - 1;
  localparam [LOG_W-1:0] MANT_TOP = MANT_TOP_INT[LOG_W-1:0];
  localparam [LOG_W-1:0] CNT_TOP = CNT_TOP_INT[LOG_W-1:0];
  localparam [LOG_W-1:0] POW_TOP = POW_TOP_INT[LOG_W-1:0];
  localparam [CNT_W-1:0] COUNT_MIN = MIN_COUNT[CNT_W-1:0];

  localparam integer LOG2_IN_W = ACC_W;
  localparam integer LOG2_OUT_W = LOG_W;
  `include "dvk_log2.vh"

  function automatic [POW_W-1:0] sat_pow;
    input [PROD_W-1:0] value;
    begin
      sat_pow = (|value[PROD_W-1:POW_W]) ? {POW_W{1'b1}} : value[POW_W-1:0];
    end
  endfunction

  reg [STAGES-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (clear) begin
      valid_pipe_reg <= {STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], s_valid};
    end
  end

  assign m_valid = valid_pipe_reg[STAGES-1];

  // compression alongside the arithmetic
  reg [COMP_W-1:0] comp_pipe_reg[1:STAGES-1];

  always @(posedge clk) begin : comp_pipe
    integer s;
    comp_pipe_reg[1] <= s_comp;
    for (s = 2; s < STAGES; s = s + 1) begin
      comp_pipe_reg[s] <= comp_pipe_reg[s-1];
    end
  end

  // 1: leading ones
  reg [ACC_W-1:0] err1_reg;
  reg [ACC_W-1:0] pow1_reg;
  reg [CNT_W-1:0] count1_reg;
  reg [LOG_W-1:0] err_shift1_reg;
  reg [LOG_W-1:0] pow_shift1_reg;
  reg [LOG_W-1:0] count_log1_reg;
  reg update1_reg;

  wire [LOG_W-1:0] err_log = log2_floor(s_err_sum);
  wire [LOG_W-1:0] pow_log = log2_floor(s_pow_sum);

  always @(posedge clk) begin
    err1_reg <= s_err_sum;
    pow1_reg <= s_pow_sum;
    count1_reg <= s_count;
    err_shift1_reg <= (err_log > MANT_TOP) ? err_log - MANT_TOP : {LOG_W{1'b0}};
    pow_shift1_reg <= (pow_log > MANT_TOP) ? pow_log - MANT_TOP : {LOG_W{1'b0}};
    count_log1_reg <= log2_floor({{(ACC_W - CNT_W) {1'b0}}, s_count});
    update1_reg <= (s_count >= COUNT_MIN);
  end

  // 2: mantissas and count index
  reg [MANT_W-1:0] err_mant2_reg;
  reg [MANT_W-1:0] pow_mant2_reg;
  reg [IDX_W-1:0] count_idx2_reg;
  reg [SH_W-1:0] err_sh2_reg;
  reg [SH_W-1:0] pow_sh2_reg;
  reg update2_reg;

  // only the mantissa and index bits of the shifted words are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] err_norm = err1_reg >> err_shift1_reg;
  wire [ACC_W-1:0] pow_norm = pow1_reg >> pow_shift1_reg;
  wire [CNT_W-1:0] count_norm = count1_reg << (CNT_TOP - count_log1_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    err_mant2_reg <= err_norm[MANT_W-1:0];
    pow_mant2_reg <= pow_norm[MANT_W-1:0];
    count_idx2_reg <= count_norm[CNT_W-2-:IDX_W];
    err_sh2_reg <= FRAC_SH[SH_W-1:0] + {1'b0, count_log1_reg} - {1'b0, err_shift1_reg};
    pow_sh2_reg <= FRAC_SH[SH_W-1:0] + {1'b0, count_log1_reg} - {1'b0, pow_shift1_reg};
    update2_reg <= update1_reg;
  end

  // 3: count reciprocal
  wire [ROM_W-1:0] count_recip;

  dvk_dmp_recip_rom u_count_rom (
      .index(count_idx2_reg),
      .value(count_recip)
  );

  reg [MANT_W-1:0] err_mant3_reg;
  reg [MANT_W-1:0] pow_mant3_reg;
  reg [ROM_W-1:0] count_recip3_reg;
  reg [SH_W-1:0] err_sh3_reg;
  reg [SH_W-1:0] pow_sh3_reg;
  reg update3_reg;

  always @(posedge clk) begin
    err_mant3_reg <= err_mant2_reg;
    pow_mant3_reg <= pow_mant2_reg;
    count_recip3_reg <= count_recip;
    err_sh3_reg <= err_sh2_reg;
    pow_sh3_reg <= pow_sh2_reg;
    update3_reg <= update2_reg;
  end

  // 4: sum times count reciprocal
  reg [PROD_W-1:0] err_prod4_reg;
  reg [PROD_W-1:0] pow_prod4_reg;
  reg [SH_W-1:0] err_sh4_reg;
  reg [SH_W-1:0] pow_sh4_reg;
  reg update4_reg;

  always @(posedge clk) begin
    err_prod4_reg <= err_mant3_reg * count_recip3_reg;
    pow_prod4_reg <= pow_mant3_reg * count_recip3_reg;
    err_sh4_reg   <= err_sh3_reg;
    pow_sh4_reg   <= pow_sh3_reg;
    update4_reg   <= update3_reg;
  end

  // 5: means
  reg [POW_W-1:0] var5_reg;
  reg [POW_W-1:0] pow5_reg;
  reg update5_reg;

  wire [PROD_W-1:0] err_mean = err_prod4_reg >> err_sh4_reg;
  wire [PROD_W-1:0] pow_mean = pow_prod4_reg >> pow_sh4_reg;
  wire [POW_W-1:0] var_sat = sat_pow(err_mean);

  always @(posedge clk) begin
    var5_reg <= (var_sat == {POW_W{1'b0}}) ? {{(POW_W - 1) {1'b0}}, 1'b1} : var_sat;
    pow5_reg <= sat_pow(pow_mean);
    update5_reg <= update4_reg;
  end

  // 6: variance leading one
  reg [POW_W-1:0] var6_reg;
  reg [POW_W-1:0] pow6_reg;
  reg [LOG_W-1:0] var_log6_reg;
  reg update6_reg;

  always @(posedge clk) begin
    var6_reg <= var5_reg;
    pow6_reg <= pow5_reg;
    var_log6_reg <= log2_floor({{(ACC_W - POW_W) {1'b0}}, var5_reg});
    update6_reg <= update5_reg;
  end

  // 7: variance index
  reg [POW_W-1:0] var7_reg;
  reg [POW_W-1:0] pow7_reg;
  reg [LOG_W-1:0] var_log7_reg;
  reg [IDX_W-1:0] var_idx7_reg;
  reg update7_reg;

  // only the index bits of the shifted variance are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POW_W-1:0] var_norm = var6_reg << (POW_TOP - var_log6_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    var7_reg <= var6_reg;
    pow7_reg <= pow6_reg;
    var_log7_reg <= var_log6_reg;
    var_idx7_reg <= var_norm[POW_W-2-:IDX_W];
    update7_reg <= update6_reg;
  end

  // 8: variance reciprocal
  wire [ROM_W-1:0] var_recip;

  dvk_dmp_recip_rom u_var_rom (
      .index(var_idx7_reg),
      .value(var_recip)
  );

  reg [POW_W-1:0] var8_reg;
  reg [POW_W-1:0] pow8_reg;
  reg [LOG_W-1:0] var_log8_reg;
  reg [ROM_W-1:0] var_recip8_reg;
  reg update8_reg;

  always @(posedge clk) begin
    var8_reg <= var7_reg;
    pow8_reg <= pow7_reg;
    var_log8_reg <= var_log7_reg;
    var_recip8_reg <= var_recip;
    update8_reg <= update7_reg;
  end

  // 9: grid step times reciprocal, times four
  reg [POW_W-1:0] var9_reg;
  reg [POW_W-1:0] pow9_reg;
  reg [LOG_W-1:0] var_log9_reg;
  reg [QUOT_W-1:0] quot9_reg;
  reg update9_reg;

  wire [GRID_W+ROM_W-1:0] grid_recip = grid * var_recip8_reg;

  always @(posedge clk) begin
    var9_reg <= var8_reg;
    pow9_reg <= pow8_reg;
    var_log9_reg <= var_log8_reg;
    quot9_reg <= {grid_recip, 2'b00};
    update9_reg <= update8_reg;
  end

  // 10: scale
  wire [QUOT_W-1:0] scale_full = quot9_reg >> var_log9_reg;

  always @(posedge clk) begin
    m_noise_var <= var9_reg;
    m_sig_pow <= pow9_reg;
    m_scale <= (|scale_full[QUOT_W-1:POW_W]) ? {POW_W{1'b1}} : scale_full[POW_W-1:0];
    m_update <= update9_reg;
    m_reach <= {comp_pipe_reg[STAGES-1], 1'b0};
  end

endmodule
