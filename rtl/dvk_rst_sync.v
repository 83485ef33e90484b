// Reset synchronizer wrapper: asynchronous assert, two-flop synchronous release
module dvk_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [1:0] sync_reg;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_reg <= 2'b00;
    end else begin
      sync_reg <= {sync_reg[0], 1'b1};
    end
  end

  assign rst_out_n = sync_reg[1];

endmodule
