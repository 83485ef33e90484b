// Recentering and re-seed decisions from the measures of every tap set the
// MUP sends. A pair centroid beyond one symbol shifts all taps by two
// positions and moves the window offset, and 256 singular results in a row
// during CMA or RDE start a re-seed. Its reversal point comes from two short
// restoring divisions, one on the X row and one on its cross filter, which
// never held the centre spike. Each event changes an epoch bit, so that
// results of tap sets from before the event are ignored.
module dvk_mup_centre #(
    parameter integer NTAP  = 15,
    parameter integer TAP_W = 12
) (
    input  wire                      clk,
    input  wire                      clear,
    input  wire [               1:0] algorithm,
    input  wire                      cfg_recentre_en,
    input  wire                      cfg_reseed_en,
    input  wire                      tap_valid,
    input  wire [4*NTAP*2*TAP_W-1:0] taps,
    output wire                      shift_down,
    output wire                      shift_up,
    output wire                      reseed_load,
    output wire [               4:0] reseed_point,
    output wire [               2:0] offset,
    output wire                      tap_event,
    output wire                      tap_limit,
    output wire                      reseed_event
);

  `include "dvk_defs.vh"

  localparam integer OFS_W = 3;
  localparam signed [OFS_W-1:0] OFS_MIN = -3'sd2;
  localparam signed [OFS_W-1:0] OFS_MAX = 3'sd2;
  localparam integer SING_W = 8;
  localparam integer DIV_W = 25;
  localparam integer STEP_W = 3;
  localparam [STEP_W-1:0] STEP_LOAD = 3'd5;
  localparam [4:0] MID_POINT = 5'd14;

  // measures of every tap set sent
  reg epoch_reg;
  reg tap_epoch_reg;
  wire res_valid;
  wire res_epoch;
  wire res_late;
  wire res_early;
  wire res_centred;
  wire res_singular;
  wire [19:0] res_x_m0;
  wire [21:0] res_x_mag;
  wire res_x_neg;
  wire [19:0] res_cross_m0;
  wire [21:0] res_cross_mag;
  wire res_cross_neg;

  dvk_mup_track #(
      .NTAP (NTAP),
      .TAP_W(TAP_W)
  ) u_track (
      .clk      (clk),
      .clear    (clear),
      .tap_valid(tap_valid),
      .tap_epoch(tap_epoch_reg),
      .taps     (taps),
      .res_valid(res_valid),
      .res_epoch(res_epoch),
      .late     (res_late),
      .early    (res_early),
      .centred  (res_centred),
      .singular (res_singular),
      .x_m0     (res_x_m0),
      .x_mag    (res_x_mag),
      .x_neg    (res_x_neg),
      .cross_m0 (res_cross_m0),
      .cross_mag(res_cross_mag),
      .cross_neg(res_cross_neg)
  );

  // A result counts only if no shift or re-seed has touched the master taps
  // since its set was rounded, and never while a re-seed runs.
  reg [STEP_W-1:0] reseed_step_reg;
  wire reseed_busy = (reseed_step_reg != {STEP_W{1'b0}});
  wire res_use = res_valid && (res_epoch == epoch_reg) && !reseed_busy;
  wire blind_alg = (algorithm == DVK_EQ_CMA) || (algorithm == DVK_EQ_RDE);

  // singular results in a row
  reg [SING_W-1:0] sing_cnt_reg;
  wire reseed_start = res_use && cfg_reseed_en && blind_alg && res_singular && (&sing_cnt_reg);

  always @(posedge clk) begin
    if (clear || !cfg_reseed_en || !blind_alg || reseed_busy || reseed_start) begin
      sing_cnt_reg <= {SING_W{1'b0}};
    end else if (res_use) begin
      sing_cnt_reg <= res_singular ? sing_cnt_reg + 1'b1 : {SING_W{1'b0}};
    end
  end

  // recentering
  // A shift blocks the opposite direction until the centroid is back within
  // half a symbol, so a centroid near a threshold never shifts back and forth.
  reg signed [OFS_W-1:0] offset_reg;
  reg block_down_reg;
  reg block_up_reg;
  reg limit_reg;
  wire shift_ok = res_use && cfg_recentre_en && (algorithm != DVK_EQ_HOLD) && !reseed_start;
  wire want_down = shift_ok && !block_down_reg && res_late;
  wire want_up = shift_ok && !block_up_reg && res_early;
  assign shift_down = want_down && (offset_reg != OFS_MAX);
  assign shift_up   = want_up && (offset_reg != OFS_MIN);
  wire limit_hit = (want_down && !shift_down) || (want_up && !shift_up);

  always @(posedge clk) begin
    if (clear) begin
      offset_reg <= {OFS_W{1'b0}};
    end else if (shift_down) begin
      offset_reg <= offset_reg + 1'b1;
    end else if (shift_up) begin
      offset_reg <= offset_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (clear || !cfg_recentre_en || (res_use && res_centred)) begin
      block_down_reg <= 1'b0;
      block_up_reg <= 1'b0;
      limit_reg <= 1'b0;
    end else begin
      if (shift_down) begin
        block_up_reg <= 1'b1;
      end
      if (shift_up) begin
        block_down_reg <= 1'b1;
      end
      if (limit_hit) begin
        limit_reg <= 1'b1;
      end
    end
  end

  // re-seed: reversal points by restoring division, then the load
  assign reseed_load = (reseed_step_reg == STEP_LOAD);

  always @(posedge clk) begin
    if (clear) begin
      reseed_step_reg <= {STEP_W{1'b0}};
    end else if (reseed_start) begin
      reseed_step_reg <= 3'd1;
    end else if (reseed_load) begin
      reseed_step_reg <= {STEP_W{1'b0}};
    end else if (reseed_busy) begin
      reseed_step_reg <= reseed_step_reg + 1'b1;
    end
  end

  // division 0 on the X row, division 1 on filter 1 alone
  wire [19:0] div_m0[0:1];
  wire [21:0] div_mag[0:1];
  wire div_m1_neg[0:1];
  wire [4:0] div_point[0:1];

  assign div_m0[0] = res_x_m0;
  assign div_mag[0] = res_x_mag;
  assign div_m1_neg[0] = res_x_neg;
  assign div_m0[1] = res_cross_m0;
  assign div_mag[1] = res_cross_mag;
  assign div_m1_neg[1] = res_cross_neg;

  genvar d;
  generate
    for (d = 0; d < 2; d = d + 1) begin : g_div
      reg [DIV_W-1:0] rem_reg;
      reg [DIV_W-1:0] base_reg;
      reg [3:0] quot_reg;
      reg zero_reg;
      reg neg_reg;
      wire [DIV_W:0] trial = {1'b0, rem_reg} - {1'b0, base_reg};
      wire fits = !trial[DIV_W];

      always @(posedge clk) begin
        if (reseed_start) begin
          rem_reg  <= {1'b0, div_mag[d], 2'b00} + {5'd0, div_m0[d]};
          base_reg <= {1'b0, div_m0[d], 4'd0};
          quot_reg <= 4'd0;
          zero_reg <= (div_m0[d] == 20'd0);
          neg_reg  <= div_m1_neg[d];
        end else if (reseed_busy && !reseed_load) begin
          rem_reg  <= fits ? trial[DIV_W-1:0] : rem_reg;
          base_reg <= base_reg >> 1;
          quot_reg <= {quot_reg[2:0], fits};
        end
      end

      wire [4:0] quot_clamped = (quot_reg > 4'd14) ? 5'd14 : {1'b0, quot_reg};
      assign div_point[d] = zero_reg ? MID_POINT :
          (neg_reg ? MID_POINT - quot_clamped : MID_POINT + quot_clamped);
    end
  endgenerate

  // the cross filter's point, kept within one tap of the X row's
  wire [4:0] row_point = div_point[0];
  wire [4:0] cross_point = div_point[1];
  wire cross_above = (cross_point > row_point + 5'd1);
  wire cross_below = (cross_point + 5'd1 < row_point);
  assign reseed_point = cross_above ? row_point + 5'd1 :
      (cross_below ? row_point - 5'd1 : cross_point);

  // events and their strobe
  reg event_reg;
  reg reseed_event_reg;

  always @(posedge clk) begin
    if (clear) begin
      epoch_reg <= 1'b0;
      event_reg <= 1'b0;
      reseed_event_reg <= 1'b0;
    end else begin
      epoch_reg <= epoch_reg ^ (shift_down || shift_up || reseed_load);
      event_reg <= shift_down || shift_up || reseed_load;
      reseed_event_reg <= reseed_load;
    end
  end


  // epoch of the rounded set, one clock behind the master taps
  always @(posedge clk) begin
    if (clear) begin
      tap_epoch_reg <= 1'b0;
    end else begin
      tap_epoch_reg <= epoch_reg;
    end
  end

  assign offset = offset_reg;
  assign tap_event = event_reg;
  assign tap_limit = limit_reg;
  assign reseed_event = reseed_event_reg;

endmodule
