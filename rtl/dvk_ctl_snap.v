// Snapshot buffer. A capture writes 4,096 entries per polarization from the
// FE, MEQ or CPR stream into the RAM at line rate, one row of 2P
// entries per polarization per write, so a symbol row takes two beats and a
// sample row one. The RAM reads the row of SNAP_ADDR in every clock, so the
// entry is ready for the next SNAP_DATA read.
module dvk_ctl_snap #(
    parameter integer SPC = 8,
    parameter integer PART_W = 10
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      ctrl_write,
    input  wire                      addr_write,
    input  wire                      data_read,
    // whole APB write word, of which the unit uses the fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      lock_leave,
    input  wire                      los_rise,
    input  wire                      fe_valid,
    input  wire [4*SPC*2*PART_W-1:0] fe_data,
    input  wire                      meq_valid,
    input  wire [2*SPC*2*PART_W-1:0] meq_data,
    input  wire                      cpr_valid,
    input  wire [2*SPC*2*PART_W-1:0] cpr_data,
    output wire                      busy,
    output wire [              31:0] ctrl_word,
    output wire [              31:0] addr_word,
    output wire [              31:0] data_word
);

  localparam integer ENTRY_W = 2 * PART_W;
  localparam integer HALF_W = SPC * ENTRY_W;
  localparam integer POL_W = 2 * HALF_W;
  localparam integer ROW_W = 2 * POL_W;
  localparam integer ROWS = 2048 / SPC;
  localparam integer ROW_AW = $clog2(ROWS);
  localparam integer WORD_AW = $clog2(4 * SPC);
  localparam integer LANE_AW = $clog2(2 * SPC);
  localparam integer ENTRY_AW = 12;
  localparam integer ADDR_W = ENTRY_AW + 1;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_AW-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_AW-1:0];

  localparam [1:0] SRC_FE = 2'd0;
  localparam [1:0] SRC_MEQ = 2'd1;

  // control register
  reg [1:0] src_reg;
  reg trig_lock_reg;
  reg trig_los_reg;
  reg armed_reg;
  reg capture_reg;
  reg busy_reg;
  reg done_reg;
  reg [1:0] tail_reg;

  wire start_now = ctrl_write & wdata[8];
  wire arm = ctrl_write & ~wdata[8] & (wdata[4] | wdata[5]);
  wire event_hit = armed_reg & ~ctrl_write & ((trig_lock_reg & lock_leave) | (trig_los_reg & los_rise));
  wire start = start_now | event_hit;

  // stream of the tap point
  reg tap_valid;
  reg [2*HALF_W-1:0] tap_symbols;

  always @* begin
    if (src_reg == SRC_MEQ) begin
      tap_valid   = meq_valid;
      tap_symbols = meq_data;
    end else begin
      tap_valid   = cpr_valid;
      tap_symbols = cpr_data;
    end
  end

  wire sample_tap = (src_reg == SRC_FE);
  wire take = capture_reg & (sample_tap ? fe_valid : tap_valid);

  // row assembly: a sample beat fills a row, a symbol beat half of each polarization
  reg [ROW_W-1:0] row_reg;
  reg odd_reg;
  reg write_reg;

  always @(posedge clk) begin
    if (take) begin
      if (sample_tap) begin
        row_reg <= fe_data;
      end else if (!odd_reg) begin
        row_reg[0+:HALF_W] <= tap_symbols[0+:HALF_W];
        row_reg[POL_W+:HALF_W] <= tap_symbols[HALF_W+:HALF_W];
      end else begin
        row_reg[HALF_W+:HALF_W] <= tap_symbols[0+:HALF_W];
        row_reg[POL_W+HALF_W+:HALF_W] <= tap_symbols[HALF_W+:HALF_W];
      end
    end
  end

  wire row_full = take & (sample_tap | odd_reg);

  reg [ROW_AW-1:0] fill_reg;
  reg [ROW_AW-1:0] write_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      src_reg <= SRC_FE;
      trig_lock_reg <= 1'b0;
      trig_los_reg <= 1'b0;
      armed_reg <= 1'b0;
      capture_reg <= 1'b0;
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      tail_reg <= 2'd0;
      odd_reg <= 1'b0;
      write_reg <= 1'b0;
      fill_reg <= {ROW_AW{1'b0}};
      write_row_reg <= {ROW_AW{1'b0}};
    end else begin
      if (ctrl_write) begin
        src_reg <= wdata[1:0];
        trig_lock_reg <= wdata[4];
        trig_los_reg <= wdata[5];
      end

      if (start) begin
        armed_reg <= 1'b0;
      end else if (ctrl_write) begin
        armed_reg <= arm;
      end

      // Busy stays up three clocks past the last beat, until the RAM has
      // written it and the read path holds the entry of SNAP_ADDR again.
      if (start) begin
        capture_reg <= 1'b1;
        busy_reg <= 1'b1;
        done_reg <= 1'b0;
        tail_reg <= 2'd0;
        odd_reg <= 1'b0;
        fill_reg <= {ROW_AW{1'b0}};
      end else begin
        if (take) begin
          odd_reg <= ~sample_tap & ~odd_reg;
        end
        if (row_full) begin
          fill_reg <= fill_reg + 1'b1;
          write_row_reg <= fill_reg;
        end
        if (row_full && fill_reg == LAST_ROW) begin
          capture_reg <= 1'b0;
          tail_reg <= 2'd3;
        end else if (tail_reg != 2'd0) begin
          tail_reg <= tail_reg - 1'b1;
          if (tail_reg == 2'd1) begin
            busy_reg <= 1'b0;
            done_reg <= 1'b1;
          end
        end
      end
      write_reg <= row_full;
    end
  end

  // read address
  reg [ADDR_W-1:0] addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= {ADDR_W{1'b0}};
    end else if (addr_write) begin
      addr_reg <= wdata[ADDR_W-1:0];
    end else if (data_read) begin
      addr_reg <= addr_reg + 1'b1;
    end
  end

  // RAM: capture writes, and the row of SNAP_ADDR is read in every clock
  wire [ ROW_AW-1:0] read_row = addr_reg[LANE_AW+:ROW_AW];
  wire [WORD_AW-1:0] read_word = {addr_reg[ENTRY_AW], addr_reg[LANE_AW-1:0]};
  wire [  ROW_W-1:0] ram_rdata;
  reg  [WORD_AW-1:0] word_sel_reg;
  reg  [ENTRY_W-1:0] entry_reg;

  dvk_ram_1r1w #(
      .ADDR_W(ROW_AW),
      .DATA_W(ROW_W)
  ) u_ram (
      .clk  (clk),
      .we   (write_reg),
      .waddr(write_row_reg),
      .wdata(row_reg),
      .re   (1'b1),
      .raddr(read_row),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    word_sel_reg <= read_word;
    entry_reg <= ram_rdata[word_sel_reg*ENTRY_W+:ENTRY_W];
  end

  wire [PART_W-1:0] entry_re = entry_reg[0+:PART_W];
  wire [PART_W-1:0] entry_im = entry_reg[PART_W+:PART_W];

  assign busy = busy_reg;
  assign ctrl_word = {
    13'd0, done_reg, busy_reg, armed_reg, 10'd0, trig_los_reg, trig_lock_reg, 2'd0, src_reg
  };
  assign addr_word = {{(32 - ADDR_W) {1'b0}}, addr_reg};
  assign data_word = {
    {(16 - PART_W) {entry_im[PART_W-1]}}, entry_im, {(16 - PART_W) {entry_re[PART_W-1]}}, entry_re
  };

endmodule
