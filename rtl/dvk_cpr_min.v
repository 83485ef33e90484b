// Minimum of the window sums over the test phases. Every node keeps its left
// input on a tie, so the lowest test phase wins, and the payload of the
// winner travels with it.
module dvk_cpr_min #(
    parameter integer TESTS = 32,
    parameter integer SUM_W = 12,
    parameter integer PAY_W = 5
) (
    input  wire                   clk,
    input  wire [TESTS*SUM_W-1:0] sums,
    input  wire [TESTS*PAY_W-1:0] payload,
    output wire [      PAY_W-1:0] best
);

  localparam integer LEVELS = $clog2(TESTS);
  localparam integer NODE_W = SUM_W + PAY_W;

  wire [TESTS*NODE_W-1:0] level_w[0:LEVELS];

  genvar l;
  genvar n;
  generate
    for (n = 0; n < TESTS; n = n + 1) begin : g_leaf
      assign level_w[0][n*NODE_W+:NODE_W] = {payload[n*PAY_W+:PAY_W], sums[n*SUM_W+:SUM_W]};
    end

    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam integer NODES = TESTS >> l;
      wire [TESTS*NODE_W-1:0] comb;
      for (n = 0; n < NODES; n = n + 1) begin : g_node
        wire [NODE_W-1:0] left = level_w[l-1][(2*n)*NODE_W+:NODE_W];
        wire [NODE_W-1:0] right = level_w[l-1][(2*n+1)*NODE_W+:NODE_W];
        assign comb[n*NODE_W+:NODE_W] = (left[SUM_W-1:0] <= right[SUM_W-1:0]) ? left : right;
      end
      if (NODES < TESTS) begin : g_fill
        assign comb[TESTS*NODE_W-1:NODES*NODE_W] = {((TESTS - NODES) * NODE_W) {1'b0}};
      end
      if (((l % 2) == 0) || (l == LEVELS)) begin : g_reg
        reg [TESTS*NODE_W-1:0] level_reg;
        always @(posedge clk) begin
          level_reg <= comb;
        end
        assign level_w[l] = level_reg;
      end else begin : g_wire
        assign level_w[l] = comb;
      end
    end
  endgenerate

  assign best = level_w[LEVELS][NODE_W-1:SUM_W];

endmodule
