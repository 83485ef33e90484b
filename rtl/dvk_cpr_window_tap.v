// Window sum centred at one position relative to the newest beat
module dvk_cpr_window_tap #(
    parameter integer LANES = 8,
    parameter integer DEPTH = 5,
    parameter integer POS   = 0,
    parameter integer HALF  = 16,
    parameter integer SUM_W = 12
) (
    input  wire                         clk,
    // A window reads two words of the current beat or of the history.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      LANES*SUM_W-1:0] run_cur,
    input  wire [DEPTH*LANES*SUM_W-1:0] hist_flat,
    input  wire [            DEPTH-1:0] hist_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [            SUM_W-1:0] win
);

  localparam integer POS_HI = POS + HALF;
  localparam integer POS_LO = POS - HALF - 1;
  localparam integer BACK_HI = (POS_HI >= 0) ? 0 : ((LANES - 1 - POS_HI) / LANES);
  localparam integer BACK_LO = (POS_LO >= 0) ? 0 : ((LANES - 1 - POS_LO) / LANES);
  localparam integer LANE_HI = POS_HI + BACK_HI * LANES;
  localparam integer LANE_LO = POS_LO + BACK_LO * LANES;

  wire [SUM_W-1:0] run_hi;
  wire [SUM_W-1:0] run_lo;
  reg  [SUM_W-1:0] win_reg;

  generate
    if (BACK_HI == 0) begin : g_hi_cur
      assign run_hi = run_cur[LANE_HI*SUM_W+:SUM_W];
    end else begin : g_hi_hist
      assign run_hi = hist_valid[BACK_HI-1] ?
          hist_flat[((BACK_HI-1)*LANES+LANE_HI)*SUM_W+:SUM_W] : {SUM_W{1'b0}};
    end

    if (BACK_LO == 0) begin : g_lo_cur
      assign run_lo = run_cur[LANE_LO*SUM_W+:SUM_W];
    end else begin : g_lo_hist
      assign run_lo = hist_valid[BACK_LO-1] ?
          hist_flat[((BACK_LO-1)*LANES+LANE_LO)*SUM_W+:SUM_W] : {SUM_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    win_reg <= run_hi - run_lo;
  end

  assign win = win_reg;

endmodule
