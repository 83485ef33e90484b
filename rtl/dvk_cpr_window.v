// Window sums of one polarization and test phase. The running sum G of the
// distances is kept modulo 2^12 and a window is the difference of G at its
// two ends, so a window reaching into earlier beats reads the history. A
// history slot that was never filled reads as zero.
module dvk_cpr_window #(
    parameter integer LANES = 8,
    parameter integer GRAD  = 8,
    parameter integer AHEAD = 2,
    parameter integer DEPTH = 5,
    parameter integer FAST  = 0,
    parameter integer HALF  = 16,
    parameter integer SUM_W = 12
) (
    input  wire                   clk,
    input  wire                   init,
    input  wire                   valid,
    input  wire [      DEPTH-1:0] hist_valid,
    input  wire [LANES*SUM_W-1:0] prefix,
    output wire [LANES*SUM_W-1:0] win_main,
    output wire [ GRAD*SUM_W-1:0] win_fast
);

  reg [SUM_W-1:0] base_reg;
  reg [LANES*SUM_W-1:0] hist_reg[0:DEPTH-1];
  wire [LANES*SUM_W-1:0] run_cur;
  wire [DEPTH*LANES*SUM_W-1:0] hist_flat;
  integer slot;

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_run
      assign run_cur[j*SUM_W+:SUM_W] = base_reg + prefix[j*SUM_W+:SUM_W];
    end
  endgenerate

  // running base and history
  always @(posedge clk) begin
    if (init) begin
      base_reg <= {SUM_W{1'b0}};
    end else if (valid) begin
      base_reg <= run_cur[(LANES-1)*SUM_W+:SUM_W];
    end
  end

  always @(posedge clk) begin
    if (valid) begin
      hist_reg[0] <= run_cur;
      for (slot = 1; slot < DEPTH; slot = slot + 1) begin
        hist_reg[slot] <= hist_reg[slot-1];
      end
    end
  end

  // main windows, centred AHEAD beats back
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_main
      dvk_cpr_window_tap #(
          .LANES(LANES),
          .DEPTH(DEPTH),
          .POS  (j - AHEAD * LANES),
          .HALF (HALF),
          .SUM_W(SUM_W)
      ) u_tap (
          .clk       (clk),
          .run_cur   (run_cur),
          .hist_flat (hist_flat),
          .hist_valid(hist_valid),
          .win       (win_main[j*SUM_W+:SUM_W])
      );
    end

    // decision windows on the newest beat
    for (j = 0; j < GRAD; j = j + 1) begin : g_fast
      if (FAST != 0) begin : g_on
        dvk_cpr_window_tap #(
            .LANES(LANES),
            .DEPTH(DEPTH),
            .POS  (j),
            .HALF (HALF),
            .SUM_W(SUM_W)
        ) u_tap (
            .clk       (clk),
            .run_cur   (run_cur),
            .hist_flat (hist_flat),
            .hist_valid(hist_valid),
            .win       (win_fast[j*SUM_W+:SUM_W])
        );
      end else begin : g_off
        assign win_fast[j*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  // flat view of the history for the taps
  genvar s;
  generate
    for (s = 0; s < DEPTH; s = s + 1) begin : g_flat
      assign hist_flat[s*LANES*SUM_W+:LANES*SUM_W] = hist_reg[s];
    end
  endgenerate

endmodule
