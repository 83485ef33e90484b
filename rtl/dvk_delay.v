// Free-running delay line of DEPTH clocks for pipeline data
module dvk_delay #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  generate
    if (DEPTH == 0) begin : g_pass
      assign dout = din;
    end else begin : g_line
      reg [WIDTH-1:0] line_reg[0:DEPTH-1];
      integer stage;
      always @(posedge clk) begin
        line_reg[0] <= din;
        for (stage = 1; stage < DEPTH; stage = stage + 1) begin
          line_reg[stage] <= line_reg[stage-1];
        end
      end
      assign dout = line_reg[DEPTH-1];
    end
  endgenerate

endmodule
