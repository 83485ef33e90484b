// Single-port RAM wrapper: one access per clock, read data one clock after
// the address. This is the behavioural model; synthesis maps arrays over
// 4,096 bits to the PDK's one-port macros behind the same ports.
module dvk_ram_sp #(
    parameter integer ADDR_W = 10,
    parameter integer DATA_W = 32
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

  localparam integer DEPTH = 1 << ADDR_W;

  reg [DATA_W-1:0] mem_reg[0:DEPTH-1];
  reg [DATA_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata_reg <= mem_reg[addr];
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
