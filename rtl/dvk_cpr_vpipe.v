// Valid bit delay line, cleared by reset and restart
module dvk_cpr_vpipe #(
    parameter integer DEPTH = 1
) (
    input  wire clk,
    input  wire init,
    input  wire din,
    output wire dout
);

  reg  [DEPTH-1:0] pipe_reg;
  wire [DEPTH-1:0] pipe_next;

  generate
    if (DEPTH == 1) begin : g_one
      assign pipe_next = din;
    end else begin : g_many
      assign pipe_next = {pipe_reg[DEPTH-2:0], din};
    end
  endgenerate

  always @(posedge clk) begin
    if (init) begin
      pipe_reg <= {DEPTH{1'b0}};
    end else begin
      pipe_reg <= pipe_next;
    end
  end

  assign dout = pipe_reg[DEPTH-1];

endmodule
