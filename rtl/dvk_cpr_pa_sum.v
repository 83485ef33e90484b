// Adder tree over the lanes of a beat, two levels per register stage
module dvk_cpr_pa_sum #(
    parameter integer LANES = 8,
    parameter integer IN_W  = 12,
    parameter integer OUT_W = 17
) (
    input  wire                  clk,
    input  wire [LANES*IN_W-1:0] din,
    output wire [     OUT_W-1:0] sum
);

  localparam integer LEVELS = $clog2(LANES);

  // node k adds nodes 2k and 2k+1, the leaves are LANES to 2*LANES-1
  wire [OUT_W-1:0] node[1:2*LANES-1];

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_leaf
      assign node[LANES+k] = {{(OUT_W - IN_W) {din[k*IN_W+IN_W-1]}}, din[k*IN_W+:IN_W]};
    end

    for (k = 1; k < LANES; k = k + 1) begin : g_node
      localparam integer HEIGHT = LEVELS - ($clog2(k + 1) - 1);
      wire [OUT_W-1:0] pair = node[2*k] + node[2*k+1];
      if ((HEIGHT % 2 == 0) || (k == 1)) begin : g_reg
        reg [OUT_W-1:0] pair_reg;
        always @(posedge clk) begin
          pair_reg <= pair;
        end
        assign node[k] = pair_reg;
      end else begin : g_comb
        assign node[k] = pair;
      end
    end
  endgenerate

  assign sum = node[1];

endmodule
