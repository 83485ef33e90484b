// Running sum at one position relative to the newest beat
module dvk_cpr_window_tap #(
    parameter integer LANES = 8,
    parameter integer DEPTH = 5,
    parameter integer POS   = 0,
    parameter integer SUM_W = 12
) (
    // A tap reads one word of the current beat or of the history.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      LANES*SUM_W-1:0] run_cur,
    input  wire [DEPTH*LANES*SUM_W-1:0] hist_flat,
    input  wire [            DEPTH-1:0] hist_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [            SUM_W-1:0] run
);

  localparam integer BACK = (POS >= 0) ? 0 : ((LANES - 1 - POS) / LANES);
  localparam integer LANE = POS + BACK * LANES;

  generate
    if (BACK == 0) begin : g_cur
      assign run = run_cur[LANE*SUM_W+:SUM_W];
    end else begin : g_hist
      assign run = hist_valid[BACK-1] ? hist_flat[((BACK-1)*LANES+LANE)*SUM_W+:SUM_W] : {SUM_W{1'b0}};
    end
  endgenerate

endmodule
