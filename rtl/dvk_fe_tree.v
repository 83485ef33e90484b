// Pipelined signed adder tree, one level per clock
module dvk_fe_tree #(
    parameter integer COUNT = 16,
    parameter integer IN_W  = 8,
    parameter integer OUT_W = 12
) (
    input  wire                  clk,
    input  wire [COUNT*IN_W-1:0] terms,
    output wire [     OUT_W-1:0] sum
);

  localparam integer LEVELS = $clog2(COUNT);

  reg signed [OUT_W-1:0] level_reg[1:LEVELS][0:COUNT/2-1];

  integer k1;
  integer level1;
  always @(posedge clk) begin
    for (k1 = 0; k1 < COUNT / 2; k1 = k1 + 1) begin
      level_reg[1][k1] <=
          $signed({{(OUT_W - IN_W) {terms[(2*k1+1)*IN_W-1]}}, terms[2*k1*IN_W+:IN_W]}) +
          $signed({{(OUT_W - IN_W) {terms[(2*k1+2)*IN_W-1]}}, terms[(2*k1+1)*IN_W+:IN_W]});
    end
    for (level1 = 2; level1 <= LEVELS; level1 = level1 + 1) begin
      for (k1 = 0; k1 < (COUNT >> level1); k1 = k1 + 1) begin
        level_reg[level1][k1] <= level_reg[level1-1][2*k1] + level_reg[level1-1][2*k1+1];
      end
    end
  end

  assign sum = level_reg[LEVELS][0];

endmodule
