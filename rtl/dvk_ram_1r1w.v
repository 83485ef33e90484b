// One-read, one-write RAM wrapper with registered read data. Simulation and
// arrays of up to 4,096 bits use the flop array below. Synthesis with
// DVK_ASAP7_MACROS defined builds larger arrays from the ASAP7 fakeregfile
// macros, in columns for the width and, past 128 words, in banks for the
// depth. The macros read the old word when one address is read and written
// in the same clock, as the flop array does.
module dvk_ram_1r1w #(
    parameter integer ADDR_W = 5,
    parameter integer DATA_W = 32
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [DATA_W-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [DATA_W-1:0] rdata
);

  localparam integer DEPTH = 1 << ADDR_W;

`ifdef DVK_ASAP7_MACROS
  localparam integer FLOP_MAX = 4096;
  localparam integer USE_MACRO = (DEPTH * DATA_W > FLOP_MAX) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 0) begin : g_flop
      reg [DATA_W-1:0] mem_reg[0:DEPTH-1];
      reg [DATA_W-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) begin
          mem_reg[waddr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem_reg[raddr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      // macro shape by depth
      localparam integer MACRO_ADDR_W = (ADDR_W <= 5) ? 5 : ((ADDR_W == 6) ? 6 : 7);
      localparam integer MACRO_W = (ADDR_W <= 5) ? 46 : 64;
      localparam integer COLUMNS = (DATA_W + MACRO_W - 1) / MACRO_W;
      localparam integer PAD_W = COLUMNS * MACRO_W;
      localparam integer BANK_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam integer BANKS = (ADDR_W > MACRO_ADDR_W) ? (1 << BANK_W) : 1;
      localparam integer LOW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

      wire [MACRO_ADDR_W-1:0] macro_waddr = {{(MACRO_ADDR_W - LOW_W) {1'b0}}, waddr[LOW_W-1:0]};
      wire [MACRO_ADDR_W-1:0] macro_raddr = {{(MACRO_ADDR_W - LOW_W) {1'b0}}, raddr[LOW_W-1:0]};
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - DATA_W) {1'b0}}, wdata};
      // the pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rdata_bank[0:BANKS-1];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BANK_W-1:0] wbank;
      wire [BANK_W-1:0] rbank;
      reg [BANK_W-1:0] rbank_reg;

      if (BANKS > 1) begin : g_banked
        assign wbank = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign rbank = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single
        assign wbank = 1'b0;
        assign rbank = 1'b0;
      end

      always @(posedge clk) begin
        if (re) begin
          rbank_reg <= rbank;
        end
      end

      genvar bank;
      genvar column;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = bank;
        wire bank_we = we && (wbank == BANK_ID);
        wire bank_re = re && (rbank == BANK_ID);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_ADDR_W == 5) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(rdata_bank[bank][column*MACRO_W+:MACRO_W]),
                .raddr_in (macro_raddr),
                .ren_in   (bank_re),
                .wdata_in (wdata_pad[column*MACRO_W+:MACRO_W]),
                .waddr_in (macro_waddr),
                .wen_in   (bank_we),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else if (MACRO_ADDR_W == 6) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(rdata_bank[bank][column*MACRO_W+:MACRO_W]),
                .raddr_in (macro_raddr),
                .ren_in   (bank_re),
                .wdata_in (wdata_pad[column*MACRO_W+:MACRO_W]),
                .waddr_in (macro_waddr),
                .wen_in   (bank_we),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(rdata_bank[bank][column*MACRO_W+:MACRO_W]),
                .raddr_in (macro_raddr),
                .ren_in   (bank_re),
                .wdata_in (wdata_pad[column*MACRO_W+:MACRO_W]),
                .waddr_in (macro_waddr),
                .wen_in   (bank_we),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
        end
      end

      assign rdata = rdata_bank[rbank_reg][DATA_W-1:0];
    end
  endgenerate

endmodule
