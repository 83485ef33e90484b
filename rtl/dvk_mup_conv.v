// Convergence flag. Every update gives a magnitude sum over its error parts
// (DD) or its lane dispersions (CMA, RDE), which a smoothed metric F follows.
// eq_conv is set once F has stayed below the threshold of the algorithm and
// modulation for 64 updates in a row, and a state or algorithm change clears it.
module dvk_mup_conv #(
    parameter integer LANES = 16,
    parameter integer ERR_W = 12
) (
    clk,
    clear,
    seq_state,
    algorithm,
    reseed_load,
    err_valid,
    err_dd,
    err_alg,
    err_mod,
    plain,
    disp,
    eq_conv
);

  `include "dvk_defs.vh"

  localparam integer LOG_S = $clog2(LANES);
  localparam integer MAG_W = ERR_W - 1;
  localparam integer MSUM_W = MAG_W + LOG_S + 3;
  localparam integer F_W = 15;
  localparam integer CNT_W = 7;
  localparam [CNT_W-1:0] CONV_COUNT = 7'd64;

  input wire clk;
  input wire clear;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire [1:0] algorithm;
  input wire reseed_load;
  input wire err_valid;
  input wire err_dd;
  input wire [1:0] err_alg;
  input wire [1:0] err_mod;
  input wire [4*LANES*ERR_W-1:0] plain;
  input wire [2*LANES*MAG_W-1:0] disp;
  output wire eq_conv;

  // update valid, as in the update pipeline
  reg [3:0] upd_valid_reg;
  always @(posedge clk) begin
    if (clear) begin
      upd_valid_reg <= 4'd0;
    end else begin
      upd_valid_reg <= {upd_valid_reg[2:0], err_valid};
    end
  end

  // radius error for CMA and RDE, error for DD
  wire [4*LANES*MSUM_W-1:0] mag_terms;
  reg [4*LANES*MAG_W-1:0] mag_reg;
  reg [1:0] conv_alg_reg[0:3];
  reg [1:0] conv_mod_reg[0:3];
  integer conv_stage;

  genvar n;
  generate
    for (n = 0; n < 4 * LANES; n = n + 1) begin : g_mag
      // the DD flag measures the error without its gain term
      wire [ERR_W-1:0] part = plain[n*ERR_W+:ERR_W];
      wire [MAG_W-1:0] ones = part[MAG_W-1:0] ^ {MAG_W{part[ERR_W-1]}};
      always @(posedge clk) begin
        mag_reg[n*MAG_W+:MAG_W] <= err_dd ? ones : disp[(n/2)*MAG_W+:MAG_W];
      end
      assign mag_terms[n*MSUM_W+:MSUM_W] = {{(MSUM_W - MAG_W) {1'b0}}, mag_reg[n*MAG_W+:MAG_W]};
    end
  endgenerate

  always @(posedge clk) begin
    conv_alg_reg[0] <= err_alg;
    conv_mod_reg[0] <= err_mod;
    for (conv_stage = 1; conv_stage < 4; conv_stage = conv_stage + 1) begin
      conv_alg_reg[conv_stage] <= conv_alg_reg[conv_stage-1];
      conv_mod_reg[conv_stage] <= conv_mod_reg[conv_stage-1];
    end
  end

  wire [MSUM_W-1:0] mag_sum;

  dvk_meq_tree #(
      .N       (4 * LANES),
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

  assign eq_conv = (conv_cnt_reg == CONV_COUNT);

endmodule
