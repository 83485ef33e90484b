// One-read, one-write RAM wrapper with registered read data. Simulation and
// arrays of up to 4,096 bits use the flop array below. Synthesis with
// DVK_ASAP7_MACROS defined builds larger arrays from the ASAP7 fakeregfile
// macros, in columns for the width and, past 128 words, in banks for the
// depth. The macros read the old word when one address is read and written
// in the same clock, as the flop array does. With INPUT_REG set, both ports
// are registered once more at the input, so a read returns its word two
// clocks after its address and a write lands one clock late. In the macro
// build every group of six columns then has its own address and enable flops.
module dvk_ram_1r1w #(
    parameter integer ADDR_W = 5,
    parameter integer DATA_W = 32,
    parameter integer INPUT_REG = 0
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
      wire mem_we;
      wire [ADDR_W-1:0] mem_waddr;
      wire [DATA_W-1:0] mem_wdata;
      wire mem_re;
      wire [ADDR_W-1:0] mem_raddr;

      if (INPUT_REG != 0) begin : g_input_reg
        reg we_reg;
        reg [ADDR_W-1:0] waddr_reg;
        reg [DATA_W-1:0] wdata_reg;
        reg re_reg;
        reg [ADDR_W-1:0] raddr_reg;

        always @(posedge clk) begin
          we_reg <= we;
          waddr_reg <= waddr;
          wdata_reg <= wdata;
          re_reg <= re;
          raddr_reg <= raddr;
        end

        assign mem_we = we_reg;
        assign mem_waddr = waddr_reg;
        assign mem_wdata = wdata_reg;
        assign mem_re = re_reg;
        assign mem_raddr = raddr_reg;
      end else begin : g_input_wire
        assign mem_we = we;
        assign mem_waddr = waddr;
        assign mem_wdata = wdata;
        assign mem_re = re;
        assign mem_raddr = raddr;
      end

      always @(posedge clk) begin
        if (mem_we) begin
          mem_reg[mem_waddr] <= mem_wdata;
        end
      end

      always @(posedge clk) begin
        if (mem_re) begin
          rdata_reg <= mem_reg[mem_raddr];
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
      localparam integer GROUP_COLUMNS = 6;
      localparam integer GROUPS = (COLUMNS + GROUP_COLUMNS - 1) / GROUP_COLUMNS;

      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - DATA_W) {1'b0}}, wdata};
      wire [PAD_W-1:0] macro_wdata;
      wire [GROUPS-1:0] group_we;
      wire [GROUPS*ADDR_W-1:0] group_waddr;
      wire [GROUPS-1:0] group_re;
      wire [GROUPS*ADDR_W-1:0] group_raddr;
      // the pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rdata_bank[0:BANKS-1];
      /* verilator lint_on UNUSEDSIGNAL */
      reg [BANK_W-1:0] rbank_reg;

      genvar group;
      if (INPUT_REG != 0) begin : g_input_reg
        reg [PAD_W-1:0] wdata_reg;

        always @(posedge clk) begin
          wdata_reg <= wdata_pad;
        end

        assign macro_wdata = wdata_reg;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          reg we_reg;
          reg [ADDR_W-1:0] waddr_reg;
          reg re_reg;
          reg [ADDR_W-1:0] raddr_reg;

          // The copies are kept, because merged flops would drive every macro again.
          // Like the stored words they have no reset, so the user must not read
          // an entry that it has not written since reset.
          (* keep *)
          always @(posedge clk) begin
            we_reg <= we;
            waddr_reg <= waddr;
            re_reg <= re;
            raddr_reg <= raddr;
          end

          assign group_we[group] = we_reg;
          assign group_waddr[group*ADDR_W+:ADDR_W] = waddr_reg;
          assign group_re[group] = re_reg;
          assign group_raddr[group*ADDR_W+:ADDR_W] = raddr_reg;
        end
      end else begin : g_input_wire
        assign macro_wdata = wdata_pad;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          assign group_we[group] = we;
          assign group_waddr[group*ADDR_W+:ADDR_W] = waddr;
          assign group_re[group] = re;
          assign group_raddr[group*ADDR_W+:ADDR_W] = raddr;
        end
      end

      // bank of the read word
      wire [ADDR_W-1:0] first_raddr = group_raddr[ADDR_W-1:0];
      wire [BANK_W-1:0] rbank;

      if (BANKS > 1) begin : g_banked
        assign rbank = first_raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single
        assign rbank = 1'b0;
      end

      always @(posedge clk) begin
        if (group_re[0]) begin
          rbank_reg <= rbank;
        end
      end

      genvar bank;
      genvar column;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = bank;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer GROUP = column / GROUP_COLUMNS;
          wire [ADDR_W-1:0] col_waddr = group_waddr[GROUP*ADDR_W+:ADDR_W];
          wire [ADDR_W-1:0] col_raddr = group_raddr[GROUP*ADDR_W+:ADDR_W];
          wire [MACRO_ADDR_W-1:0] macro_waddr = {
            {(MACRO_ADDR_W - LOW_W) {1'b0}}, col_waddr[LOW_W-1:0]
          };
          wire [MACRO_ADDR_W-1:0] macro_raddr = {
            {(MACRO_ADDR_W - LOW_W) {1'b0}}, col_raddr[LOW_W-1:0]
          };
          wire bank_we;
          wire bank_re;

          if (BANKS > 1) begin : g_banked
            assign bank_we = group_we[GROUP] && (col_waddr[ADDR_W-1:MACRO_ADDR_W] == BANK_ID);
            assign bank_re = group_re[GROUP] && (col_raddr[ADDR_W-1:MACRO_ADDR_W] == BANK_ID);
          end else begin : g_single
            assign bank_we = group_we[GROUP];
            assign bank_re = group_re[GROUP];
          end

          if (MACRO_ADDR_W == 5) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(rdata_bank[bank][column*MACRO_W+:MACRO_W]),
                .raddr_in (macro_raddr),
                .ren_in   (bank_re),
                .wdata_in (macro_wdata[column*MACRO_W+:MACRO_W]),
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
                .wdata_in (macro_wdata[column*MACRO_W+:MACRO_W]),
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
                .wdata_in (macro_wdata[column*MACRO_W+:MACRO_W]),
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
