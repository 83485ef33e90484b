// Behavioural models of the ASAP7 register-file macros that dvk_ram_1r1w
// tiles from, for gate-level simulation. The PDK gives them timing only.
// Read data is registered and held while ren_in is low, and a read of the
// word being written returns the old word.

module fakeregfile_32x46 (
    output reg [45:0] rdata_out,
    input wire [4:0] raddr_in,
    input wire ren_in,
    input wire [45:0] wdata_in,
    input wire [4:0] waddr_in,
    input wire wen_in,
    input wire [45:0] wmask_in,
    input wire rclk,
    input wire wclk
);

  reg [45:0] mem[0:31];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_64x64 (
    output reg [63:0] rdata_out,
    input wire [5:0] raddr_in,
    input wire ren_in,
    input wire [63:0] wdata_in,
    input wire [5:0] waddr_in,
    input wire wen_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire wclk
);

  reg [63:0] mem[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    output reg [63:0] rdata_out,
    input wire [6:0] raddr_in,
    input wire ren_in,
    input wire [63:0] wdata_in,
    input wire [6:0] waddr_in,
    input wire wen_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire wclk
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
