// Beat history: shifts on every valid beat and shows the oldest slot
module dvk_cpr_hist #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire             valid,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] oldest
);

  reg [WIDTH-1:0] slot_reg[0:DEPTH-1];
  integer slot;

  always @(posedge clk) begin
    if (valid) begin
      slot_reg[0] <= din;
      for (slot = 1; slot < DEPTH; slot = slot + 1) begin
        slot_reg[slot] <= slot_reg[slot-1];
      end
    end
  end

  assign oldest = slot_reg[DEPTH-1];

endmodule
