// Pipelined integer square root, rounded down, one result bit per clock
module dvk_ted_isqrt #(
    parameter integer IN_W = 32
) (
    input  wire              clk,
    input  wire [  IN_W-1:0] radicand,
    output wire [IN_W/2-1:0] root
);

  localparam integer STEPS = IN_W / 2;

  reg [IN_W-1:0] rem_reg[0:STEPS];
  reg [IN_W-1:0] res_reg[0:STEPS];

  always @(posedge clk) begin
    rem_reg[0] <= radicand;
    res_reg[0] <= {IN_W{1'b0}};
  end

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      localparam [IN_W-1:0] ONE = {{(IN_W - 1) {1'b0}}, 1'b1} << (IN_W - 2 - 2 * step);
      wire [IN_W-1:0] trial = res_reg[step] | ONE;
      wire fits = rem_reg[step] >= trial;

      always @(posedge clk) begin
        if (fits) begin
          rem_reg[step+1] <= rem_reg[step] - trial;
          res_reg[step+1] <= (res_reg[step] >> 1) | ONE;
        end else begin
          rem_reg[step+1] <= rem_reg[step];
          res_reg[step+1] <= res_reg[step] >> 1;
        end
      end
    end
  endgenerate

  assign root = res_reg[STEPS][IN_W/2-1:0];

endmodule
