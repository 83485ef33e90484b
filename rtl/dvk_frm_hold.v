// Hold delay line of the frame unit. Aligned beats wait in a RAM until the
// checks have reached far enough past them, then leave with the erase bit and
// quadrant correction that the check unit decided for their slot. The read
// waits a few clocks after the beat that releases it, so that the decision
// for that beat's own slot has been written.
module dvk_frm_hold #(
    parameter integer SPC    = 8,
    parameter integer SYM_W  = 10,
    parameter integer BEAT_W = 10
) (
    clk,
    rst,
    s_valid,
    s_beat,
    s_sync,
    s_data,
    s_erase,
    s_known,
    s_ref,
    s_start,
    s_blind,
    s_tag,
    dec_re,
    dec_raddr,
    dec_rdata,
    m_valid,
    m_data,
    m_erase,
    m_known,
    m_ref,
    m_start
);

  `include "dvk_defs.vh"

  `include "dvk_frm_slot.vh"
  localparam integer CPLX_W = 2 * SYM_W;

  // reach of the widest window (40 slots) plus the last training symbol
  localparam integer REACH = 40 * SLOT + SLOT - 1;
  localparam integer HOLD = (REACH + SPC - 1) / SPC;
  localparam integer READ_WAIT = 8;
  localparam integer ADDR_W = $clog2(HOLD + READ_WAIT + 1);
  localparam [ADDR_W-1:0] HOLD_A = HOLD[ADDR_W-1:0];
  localparam [BEAT_W-1:0] HOLD_B = HOLD[BEAT_W-1:0];
  localparam integer FILL_W = ADDR_W + 1;
  localparam [FILL_W-1:0] HOLD_F = HOLD[FILL_W-1:0];

  // stored beat
  localparam integer OFS_DATA = 0;
  localparam integer OFS_ERASE = OFS_DATA + SPC * 2 * CPLX_W;
  localparam integer OFS_KNOWN = OFS_ERASE + 2 * SPC;
  localparam integer OFS_REF = OFS_KNOWN + 2 * SPC;
  localparam integer OFS_BLIND = OFS_REF + 4 * SPC;
  localparam integer OFS_TAG = OFS_BLIND + 2 * SPC;
  localparam integer OFS_BEAT = OFS_TAG + 4 * SPC;
  localparam integer OFS_SYNC = OFS_BEAT + BEAT_W;
  localparam integer OFS_START = OFS_SYNC + 1;
  localparam integer ENTRY_W = OFS_START + 1;

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire [BEAT_W-1:0] s_beat;
  input wire s_sync;
  input wire [SPC*2*CPLX_W-1:0] s_data;
  input wire [2*SPC-1:0] s_erase;
  input wire [2*SPC-1:0] s_known;
  input wire [4*SPC-1:0] s_ref;
  input wire s_start;
  input wire [2*SPC-1:0] s_blind;
  input wire [4*SPC-1:0] s_tag;
  output wire dec_re;
  output wire [DEC_A_W-1:0] dec_raddr;
  input wire [6*GROUPS-1:0] dec_rdata;
  output reg m_valid;
  output reg [SPC*2*CPLX_W-1:0] m_data;
  output reg [2*SPC-1:0] m_erase;
  output reg [2*SPC-1:0] m_known;
  output reg [4*SPC-1:0] m_ref;
  output reg m_start;

  `include "dvk_frm_turn.vh"

  // write side
  reg [ADDR_W-1:0] wptr_reg;
  reg [FILL_W-1:0] fill_reg;
  wire full = (fill_reg == HOLD_F);

  always @(posedge clk) begin
    if (rst) begin
      wptr_reg <= {ADDR_W{1'b0}};
      fill_reg <= {FILL_W{1'b0}};
    end else if (s_valid) begin
      wptr_reg <= wptr_reg + 1'b1;
      if (!full) begin
        fill_reg <= fill_reg + 1'b1;
      end
    end
  end

  // read requests wait for the decision of the releasing beat
  reg [READ_WAIT-1:0] req_valid_reg;
  reg [ADDR_W-1:0] req_addr_reg[0:READ_WAIT-1];
  reg [BEAT_W-1:0] req_beat_reg[0:READ_WAIT-1];
  reg req_sync_reg[0:READ_WAIT-1];

  always @(posedge clk) begin : requests
    integer s;
    if (rst) begin
      req_valid_reg <= {READ_WAIT{1'b0}};
    end else begin
      req_valid_reg <= {req_valid_reg[READ_WAIT-2:0], s_valid && full};
    end
    req_addr_reg[0] <= wptr_reg - HOLD_A;
    req_beat_reg[0] <= s_beat - HOLD_B;
    req_sync_reg[0] <= s_sync;
    for (s = 1; s < READ_WAIT; s = s + 1) begin
      req_addr_reg[s] <= req_addr_reg[s-1];
      req_beat_reg[s] <= req_beat_reg[s-1];
      req_sync_reg[s] <= req_sync_reg[s-1];
    end
  end

  wire read_now = req_valid_reg[READ_WAIT-1];
  wire [BEAT_W-1:0] read_beat = req_beat_reg[READ_WAIT-1];

  wire [ENTRY_W-1:0] entry;

  dvk_ram_1r1w #(
      .ADDR_W(ADDR_W),
      .DATA_W(ENTRY_W)
  ) u_line (
      .clk  (clk),
      .we   (s_valid),
      .waddr(wptr_reg),
      .wdata({s_start, s_sync, s_beat, s_tag, s_blind, s_ref, s_known, s_erase, s_data}),
      .re   (read_now),
      .raddr(req_addr_reg[READ_WAIT-1]),
      .rdata(entry)
  );

  // decision table read for the slots of the same beat
  generate
    if (SPC >= SLOT) begin : g_wide
      assign dec_raddr = read_beat[DEC_A_W-1:0];
    end else begin : g_narrow
      assign dec_raddr = read_beat[BEAT_W-1-:DEC_A_W];
    end
  endgenerate

  assign dec_re = read_now;

  reg out_pending_reg;
  reg out_sync_reg;
  reg [BEAT_W-1:0] out_beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_pending_reg <= 1'b0;
    end else begin
      out_pending_reg <= read_now;
    end
    out_sync_reg <= req_sync_reg[READ_WAIT-1];
    out_beat_reg <= read_beat;
  end

  // The beat number was predicted from the releasing beat, which holds while
  // the frame stays in sync; a beat whose stored number differs is erased.
  // A beat aligned out of sync is numbered as if both offsets were 0, which is
  // the predicted number when the offsets of the next sync are below SPC, so
  // its own sync bit is checked as well.
  wire beat_ok = (entry[OFS_BEAT+:BEAT_W] == out_beat_reg) && entry[OFS_SYNC] && out_sync_reg;

  // apply the decisions
  always @(posedge clk) begin : release_beat
    integer o;
    integer j;
    reg [5:0] decision;
    reg [1:0] turn;
    integer idx;
    for (o = 0; o < 2; o = o + 1) begin
      for (j = 0; j < SPC; j = j + 1) begin
        idx = o * SPC + j;
        decision = dec_rdata[(j/SLOT)*6+:6];
        turn = (entry[OFS_BLIND+idx] && beat_ok) ? (decision[o*3+1+:2] - entry[OFS_TAG+2*idx+:2]) : 2'd0;
        m_data[idx*CPLX_W+:CPLX_W] <= quarter_turn(entry[OFS_DATA+idx*CPLX_W+:CPLX_W], turn);
        m_erase[idx] <= entry[OFS_ERASE+idx] || !beat_ok || decision[o*3];
      end
    end
    m_known <= entry[OFS_KNOWN+:2*SPC];
    m_ref   <= entry[OFS_REF+:4*SPC];
    m_start <= out_pending_reg && entry[OFS_START];
  end

  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= out_pending_reg;
    end
  end

endmodule
