// Parallel prefix sum across the lanes of a beat, modulo 2^SUM_W, with a
// register after every second level
module dvk_cpr_prefix #(
    parameter integer LANES = 8,
    parameter integer IN_W  = 6,
    parameter integer SUM_W = 12
) (
    input  wire                   clk,
    input  wire [ LANES*IN_W-1:0] din,
    output wire [LANES*SUM_W-1:0] dout
);

  localparam integer LEVELS = $clog2(LANES);

  wire [LANES*SUM_W-1:0] level_w[0:LEVELS];

  genvar l;
  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_in
      assign level_w[0][j*SUM_W+:SUM_W] = {{(SUM_W - IN_W) {1'b0}}, din[j*IN_W+:IN_W]};
    end

    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam integer SPAN = 1 << (l - 1);
      wire [LANES*SUM_W-1:0] comb;
      for (j = 0; j < LANES; j = j + 1) begin : g_lane
        if (j >= SPAN) begin : g_add
          assign comb[j*SUM_W+:SUM_W] = level_w[l-1][j*SUM_W+:SUM_W] +
              level_w[l-1][(j-SPAN)*SUM_W+:SUM_W];
        end else begin : g_pass
          assign comb[j*SUM_W+:SUM_W] = level_w[l-1][j*SUM_W+:SUM_W];
        end
      end
      if (((l % 2) == 0) || (l == LEVELS)) begin : g_reg
        reg [LANES*SUM_W-1:0] level_reg;
        always @(posedge clk) begin
          level_reg <= comb;
        end
        assign level_w[l] = level_reg;
      end else begin : g_wire
        assign level_w[l] = comb;
      end
    end
  endgenerate

  assign dout = level_w[LEVELS];

endmodule
