// Gradient, leaky update and rounding of the 60 master taps. The DD or blind
// error of an update meets its window in the error register, and every tap
// forms its own gradient and update four clocks later. A shift or re-seed
// loads the master taps and their velocities instead, and drops the update
// of that clock.
module dvk_mup_update #(
    parameter integer LANES = 16,
    parameter integer NTAP = 15,
    parameter integer SMP_W = 10,
    parameter integer TAP_W = 12,
    parameter integer ERR_W = 12,
    parameter integer OFS_W = 3,
    parameter integer SHIFT_CMA = 4,
    parameter integer SHIFT_DD = 3,
    parameter integer SHIFT_V = 3,
    parameter integer LEAK_V = 14,
    parameter integer LOW_PASS = 0
) (
    clk,
    clear,
    algorithm,
    track,
    err_valid,
    err_dd,
    err_alg,
    dd_err,
    blind_err,
    err_offset,
    win,
    win_nq,
    shift_down,
    shift_up,
    reseed_load,
    reseed_point,
    offset,
    tap_event,
    tap_valid,
    tap_data,
    tap_offset
);

  localparam integer ERR_CPX = 2 * ERR_W;
  localparam integer SMP_CPX = 2 * SMP_W;
  localparam integer NQ_W = SMP_W + 1;
  localparam integer GWIN_N = 2 * LANES + NTAP - 1;
  localparam integer WIN_W = 2 * GWIN_N * SMP_CPX;
  localparam integer M_W = 24;
  localparam integer M_CPX = 2 * M_W;

  input wire clk;
  input wire clear;
  input wire [1:0] algorithm;
  input wire track;
  input wire err_valid;
  input wire err_dd;
  input wire [1:0] err_alg;
  input wire [2*LANES*ERR_CPX-1:0] dd_err;
  input wire [2*LANES*ERR_CPX-1:0] blind_err;
  input wire [OFS_W-1:0] err_offset;
  // the last element of each window only fills the word
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WIN_W-1:0] win;
  input wire [2*GWIN_N*NQ_W-1:0] win_nq;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire shift_down;
  input wire shift_up;
  input wire reseed_load;
  input wire [4:0] reseed_point;
  input wire [OFS_W-1:0] offset;
  input wire tap_event;
  output wire tap_valid;
  output wire [4*NTAP*2*TAP_W-1:0] tap_data;
  output wire [OFS_W-1:0] tap_offset;

  // Start taps of XX and YY. From P = 32 on they are a windowed
  // root-raised-cosine at T/2 that sums to 1024, because there the taps adapt
  // too rarely per symbol to close the band above 0.6/T, where the gradient
  // only sees noise. Below P = 32 they are the centre spike.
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

  localparam [0:0] LOW_PASS_START = LOW_PASS != 0;

  // error register, both paths
  wire [2*LANES*ERR_CPX-1:0] err_now = err_dd ? dd_err : blind_err;

  reg [3:0] upd_valid_reg;
  reg [2:0] upd_dd_reg;
  reg [1:0] upd_alg_reg[0:2];
  reg [OFS_W-1:0] upd_ofs_reg[0:2];

  always @(posedge clk) begin
    if (clear) begin
      upd_valid_reg <= 4'd0;
    end else begin
      upd_valid_reg <= {upd_valid_reg[2:0], err_valid};
    end
  end

  always @(posedge clk) begin
    upd_dd_reg <= {upd_dd_reg[1:0], err_dd};
    upd_alg_reg[0] <= err_alg;
    upd_alg_reg[1] <= upd_alg_reg[0];
    upd_alg_reg[2] <= upd_alg_reg[1];
    upd_ofs_reg[0] <= err_offset;
    upd_ofs_reg[1] <= upd_ofs_reg[0];
    upd_ofs_reg[2] <= upd_ofs_reg[1];
  end

  // tap set, rounded and full precision
  wire [4*NTAP*2*TAP_W-1:0] tap_bus;
  wire [M_CPX-1:0] master_arr[0:4*NTAP-1];
  wire [M_CPX-1:0] velocity_arr[0:4*NTAP-1];

  // An update is dropped in the clock of a shift or re-seed, and when its
  // beat was filtered at another offset, because its gradient then belongs
  // to taps two positions away.
  wire update_now = upd_valid_reg[2] && (upd_ofs_reg[2] == offset) &&
      !(shift_down || shift_up || reseed_load);

  // An update takes V only in a clock of its own algorithm, so a CMA or RDE
  // update still in flight after a change of algorithm stays first order.
  wire second_order = (upd_alg_reg[2] == algorithm);

  // X row by tap index for the re-seed, index 15 unused
  wire [M_CPX-1:0] xx_master[0:15];
  wire [M_CPX-1:0] xy_master[0:15];
  wire [M_CPX-1:0] xx_velocity[0:15];
  wire [M_CPX-1:0] xy_velocity[0:15];

  genvar f;
  genvar k;
  genvar n;
  generate
    for (k = 0; k < 16; k = k + 1) begin : g_x_row
      if (k < NTAP) begin : g_tap
        assign xx_master[k]   = master_arr[k];
        assign xy_master[k]   = master_arr[NTAP+k];
        assign xx_velocity[k] = velocity_arr[k];
        assign xy_velocity[k] = velocity_arr[NTAP+k];
      end else begin : g_pad
        assign xx_master[k]   = {M_CPX{1'b0}};
        assign xy_master[k]   = {M_CPX{1'b0}};
        assign xx_velocity[k] = {M_CPX{1'b0}};
        assign xy_velocity[k] = {M_CPX{1'b0}};
      end
    end
  endgenerate

  // master taps
  generate
    for (f = 0; f < 4; f = f + 1) begin : g_filter
      localparam integer OUT_POL = f / 2;
      localparam integer IN_POL = f % 2;

      wire [LANES*ERR_CPX-1:0] err_row = err_now[OUT_POL*LANES*ERR_CPX+:LANES*ERR_CPX];

      for (k = 0; k < NTAP; k = k + 1) begin : g_tap
        wire [LANES*SMP_CPX-1:0] win_tap;
        wire [LANES*NQ_W-1:0] nq_tap;
        wire [M_CPX-1:0] from_above;
        wire [M_CPX-1:0] from_below;
        wire [M_CPX-1:0] from_x_row;
        wire [M_CPX-1:0] load_value;
        wire [M_CPX-1:0] velocity_above;
        wire [M_CPX-1:0] velocity_below;
        wire [M_CPX-1:0] velocity_x_row;
        wire [M_CPX-1:0] load_velocity;
        wire load;

        for (n = 0; n < LANES; n = n + 1) begin : g_pick
          assign win_tap[n*SMP_CPX+:SMP_CPX] = win[(IN_POL*GWIN_N+2*n+k)*SMP_CPX+:SMP_CPX];
          assign nq_tap[n*NQ_W+:NQ_W] = win_nq[(IN_POL*GWIN_N+2*n+k)*NQ_W+:NQ_W];
        end

        // neighbours two positions away, zero past the ends
        if (k + 2 < NTAP) begin : g_above
          assign from_above = master_arr[f*NTAP+k+2];
          assign velocity_above = velocity_arr[f*NTAP+k+2];
        end else begin : g_above_end
          assign from_above = {M_CPX{1'b0}};
          assign velocity_above = {M_CPX{1'b0}};
        end

        if (k >= 2) begin : g_below
          assign from_below = master_arr[f*NTAP+k-2];
          assign velocity_below = velocity_arr[f*NTAP+k-2];
        end else begin : g_below_end
          assign from_below = {M_CPX{1'b0}};
          assign velocity_below = {M_CPX{1'b0}};
        end

        // Y row from the X row reversed about the reseed point. The negation
        // is a ones' complement, so no carry chain follows the mux.
        if (f >= 2) begin : g_reverse
          localparam [5:0] TAP_INDEX = k;
          localparam [4:0] TAP_COUNT = NTAP[4:0];
          wire [5:0] source_tap = {1'b0, reseed_point} - TAP_INDEX;
          wire source_ok = !source_tap[5] && (source_tap[4:0] < TAP_COUNT);
          wire [M_CPX-1:0] source = (f == 2) ? xy_master[source_tap[3:0]] : xx_master[source_tap[3:0]];
          wire [M_W-1:0] source_i = source[M_W-1:0];
          wire [M_W-1:0] source_q = source[M_CPX-1:M_W];
          wire [M_CPX-1:0] mirrored = (f == 2) ? {source_q, ~source_i} : {~source_q, source_i};
          wire [M_CPX-1:0] source_v = (f == 2) ? xy_velocity[source_tap[3:0]] : xx_velocity[source_tap[3:0]];
          wire [M_W-1:0] source_v_i = source_v[M_W-1:0];
          wire [M_W-1:0] source_v_q = source_v[M_CPX-1:M_W];
          wire [M_CPX-1:0] mirrored_v = (f == 2) ? {source_v_q, ~source_v_i} : {~source_v_q, source_v_i};
          assign from_x_row = source_ok ? mirrored : {M_CPX{1'b0}};
          assign velocity_x_row = source_ok ? mirrored_v : {M_CPX{1'b0}};
          assign load = shift_down || shift_up || reseed_load;
        end else begin : g_keep
          assign from_x_row = {M_CPX{1'b0}};
          assign velocity_x_row = {M_CPX{1'b0}};
          assign load = shift_down || shift_up;
        end

        assign load_value = shift_down ? from_above : (shift_up ? from_below : from_x_row);
        assign load_velocity = shift_down ? velocity_above : (shift_up ? velocity_below : velocity_x_row);

        dvk_mup_tap #(
            .LANES    (LANES),
            .ERR_W    (ERR_W),
            .SMP_W    (SMP_W),
            .M_W      (M_W),
            .TAP_W    (TAP_W),
            .GRAD_W   (28),
            .SHIFT_CMA(SHIFT_CMA),
            .SHIFT_DD (SHIFT_DD),
            .LEAK     (16),
            .SHIFT_V  (SHIFT_V),
            .LEAK_V   (LEAK_V),
            .INIT_I   ((f == 0 || f == 3) ? start_tap(k, LOW_PASS_START) : 0)
        ) u_tap (
            .clk          (clk),
            .init         (clear),
            .track        (track),
            .err          (err_row),
            .win          (win_tap),
            .win_nq       (nq_tap),
            .update       (update_now),
            .update_dd    (upd_dd_reg[2]),
            .second_order (second_order),
            .load         (load),
            .load_value   (load_value),
            .load_velocity(load_velocity),
            .master       (master_arr[f*NTAP+k]),
            .velocity     (velocity_arr[f*NTAP+k]),
            .tap          (tap_bus[(f*NTAP+k)*2*TAP_W+:2*TAP_W])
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
      tap_valid_reg <= upd_valid_reg[3] || tap_event;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      offset_out_reg <= {OFS_W{1'b0}};
    end else begin
      offset_out_reg <= offset;
    end
  end

  assign tap_valid  = tap_valid_reg;
  assign tap_data   = tap_bus;
  assign tap_offset = offset_out_reg;

endmodule
