// Output stage of the frame unit.
// A short delay line of valid beats lets each CPR output be read from its own
// frame offset. Per output polarization we pick the two input beats that hold
// one superframe beat, rotate the lanes so that symbol 0 lands in lane 0, undo
// the quadrant and the conjugation, and add erasure, known-symbol and
// frame-start flags.
module dvk_frm_align #(
    parameter integer SPC    = 8,
    parameter integer LANE_W = 3,
    parameter integer SYM_W  = 10,
    parameter integer BEAT_W = 10,
    parameter integer DEPTH  = 3,
    parameter integer DLY_W  = 2
) (
    input  wire                   clk,
    input  wire                   clear,
    input  wire                   s_valid,
    input  wire [     BEAT_W-1:0] s_beat,
    input  wire [SPC*4*SYM_W-1:0] s_data,
    input  wire                   s_suspect,
    input  wire                   s_mode,
    input  wire [            3:0] s_turn,
    input  wire [      2*SPC-1:0] s_jump,
    input  wire                   cfg_sync,
    input  wire                   cfg_swap,
    input  wire [    2*DLY_W-1:0] cfg_newer,
    input  wire [   2*LANE_W-1:0] cfg_shift,
    input  wire [            3:0] cfg_rot,
    input  wire [            1:0] cfg_conj,
    input  wire [     BEAT_W-1:0] cfg_late,
    input  wire [          127:0] train_x,
    input  wire [          127:0] train_y,
    input  wire [          507:0] pilot_x,
    input  wire [          507:0] pilot_y,
    output reg                    m_valid,
    output reg  [SPC*4*SYM_W-1:0] m_data,
    output reg  [      2*SPC-1:0] m_erase,
    output reg  [      2*SPC-1:0] m_known,
    output reg  [      4*SPC-1:0] m_ref,
    output reg                    m_start,
    output reg  [     BEAT_W-1:0] m_beat,
    output reg                    m_sync,
    output reg  [      2*SPC-1:0] m_blind,
    output reg  [      4*SPC-1:0] m_tag,
    output reg  [      2*SPC-1:0] m_jump,
    output reg                    m_swap,
    output reg  [            1:0] m_conj
);

  localparam integer CPLX_W = 2 * SYM_W;
  localparam integer POL_W = SPC * CPLX_W;
  localparam integer POS_W = 13;

  `include "dvk_frm_turn.vh"

  // delay line of valid beats, newest at 0
  reg [2*POL_W-1:0] line_data_reg[0:DEPTH-1];
  reg line_suspect_reg[0:DEPTH-1];
  reg line_mode_reg[0:DEPTH-1];
  reg [3:0] line_turn_reg[0:DEPTH-1];
  reg [2*SPC-1:0] line_jump_reg[0:DEPTH-1];
  reg [BEAT_W-1:0] line_beat_reg;
  reg [DEPTH-1:0] line_held_reg;
  reg push_reg;

  always @(posedge clk) begin : delay_line
    integer d;
    if (s_valid) begin
      line_data_reg[0] <= s_data;
      line_suspect_reg[0] <= s_suspect;
      line_mode_reg[0] <= s_mode;
      line_turn_reg[0] <= s_turn;
      line_jump_reg[0] <= s_jump;
      for (d = 1; d < DEPTH; d = d + 1) begin
        line_data_reg[d] <= line_data_reg[d-1];
        line_suspect_reg[d] <= line_suspect_reg[d-1];
        line_mode_reg[d] <= line_mode_reg[d-1];
        line_turn_reg[d] <= line_turn_reg[d-1];
        line_jump_reg[d] <= line_jump_reg[d-1];
      end
      line_beat_reg <= s_beat;
    end
  end

  // stage 1: the two source beats of each output polarization
  reg valid1_reg;
  reg [POL_W-1:0] newer1_reg[0:1];
  reg [POL_W-1:0] older1_reg[0:1];
  reg [1:0] newer_flags1_reg[0:1];
  reg [1:0] older_flags1_reg[0:1];
  reg [3:0] turns1_reg[0:1];
  reg [2*SPC-1:0] jumps1_reg[0:1];
  reg [LANE_W-1:0] shift1_reg[0:1];
  reg [1:0] rot1_reg[0:1];
  reg conj1_reg[0:1];
  reg [BEAT_W-1:0] beat1_reg;
  reg sync1_reg;
  reg swap1_reg;

  always @(posedge clk) begin : pick
    integer o;
    reg src;
    reg [DLY_W-1:0] newer;
    for (o = 0; o < 2; o = o + 1) begin
      src   = cfg_swap ^ o[0];
      newer = cfg_newer[src*DLY_W+:DLY_W];
      newer1_reg[o] <= line_data_reg[newer][src*POL_W+:POL_W];
      // The first beat after reset has no older beat in the line, so that
      // half reads as 0 rather than as the unwritten stage.
      older1_reg[o] <= line_held_reg[newer+1'b1] ?
          line_data_reg[newer+1'b1][src*POL_W+:POL_W] : {POL_W{1'b0}};
      newer_flags1_reg[o] <= {line_mode_reg[newer], line_suspect_reg[newer]};
      older_flags1_reg[o] <= {line_mode_reg[newer+1'b1], line_suspect_reg[newer+1'b1]};
      turns1_reg[o] <= {line_turn_reg[newer][src*2+:2], line_turn_reg[newer+1'b1][src*2+:2]};
      jumps1_reg[o] <= {
        line_jump_reg[newer][src*SPC+:SPC], line_jump_reg[newer+1'b1][src*SPC+:SPC]
      };
      shift1_reg[o] <= cfg_shift[src*LANE_W+:LANE_W];
      rot1_reg[o] <= cfg_rot[src*2+:2];
      conj1_reg[o] <= cfg_conj[src];
    end
    beat1_reg <= line_beat_reg - cfg_late - 1'b1;
    sync1_reg <= cfg_sync;
    swap1_reg <= cfg_swap;
  end

  // stage 2: lane rotation
  reg valid2_reg;
  reg [CPLX_W-1:0] sym2_reg[0:1][0:SPC-1];
  reg [2*SPC-1:0] suspect2_reg;
  reg blind2_reg[0:1][0:SPC-1];
  reg [1:0] tag2_reg[0:1][0:SPC-1];
  reg [2*SPC-1:0] jump2_reg;
  reg [1:0] rot2_reg[0:1];
  reg conj2_reg[0:1];
  reg [BEAT_W-1:0] beat2_reg;
  reg sync2_reg;
  reg swap2_reg;

  always @(posedge clk) begin : rotate_lanes
    integer o;
    integer j;
    reg [2*POL_W-1:0] pair;
    reg [3:0] pair_flags;
    reg [LANE_W:0] index;
    for (o = 0; o < 2; o = o + 1) begin
      pair = {newer1_reg[o], older1_reg[o]};
      for (j = 0; j < SPC; j = j + 1) begin
        index = {1'b0, shift1_reg[o]} + j[LANE_W:0];
        pair_flags = {newer_flags1_reg[o], older_flags1_reg[o]};
        sym2_reg[o][j] <= pair[index*CPLX_W+:CPLX_W];
        suspect2_reg[o*SPC+j] <= pair_flags[{index[LANE_W], 1'b0}];
        blind2_reg[o][j] <= (pair_flags[{index[LANE_W], 1'b1}] == 1'b0);
        tag2_reg[o][j] <= turns1_reg[o][{index[LANE_W], 1'b0}+:2];
        jump2_reg[o*SPC+j] <= jumps1_reg[o][index];
      end
      rot2_reg[o]  <= rot1_reg[o];
      conj2_reg[o] <= conj1_reg[o];
    end
    beat2_reg <= beat1_reg;
    sync2_reg <= sync1_reg;
    swap2_reg <= swap1_reg;
  end

  // stage 3: quadrant, conjugation and flags
  always @(posedge clk) begin : correct
    integer o;
    integer j;
    reg [CPLX_W-1:0] turned;
    reg [1:0] rot;
    reg [POS_W-1:0] pos;
    reg is_known;
    reg [1:0] seq_bits;
    reg [7:0] pilot_index;
    for (o = 0; o < 2; o = o + 1) begin
      for (j = 0; j < SPC; j = j + 1) begin
        rot = blind2_reg[o][j] ? rot2_reg[o] : 2'd0;
        turned = quarter_turn(sym2_reg[o][j], rot);
        if (conj2_reg[o]) begin
          turned[CPLX_W-1:SYM_W] = negate(turned[CPLX_W-1:SYM_W]);
        end
        m_data[(o*SPC+j)*CPLX_W+:CPLX_W] <= turned;

        pos = {beat2_reg, j[LANE_W-1:0]};
        pilot_index = pos[POS_W-1:5] - 8'd2;
        is_known = sync2_reg && ((pos < 13'd64) || (pos[4:0] == 5'd0));
        if (pos < 13'd64) begin
          seq_bits = (o == 0) ? train_x[pos[5:0]*2+:2] : train_y[pos[5:0]*2+:2];
        end else begin
          seq_bits = (o == 0) ? pilot_x[pilot_index*2+:2] : pilot_y[pilot_index*2+:2];
        end
        m_known[o*SPC+j] <= is_known;
        m_ref[(o*SPC+j)*2+:2] <= is_known ? ~seq_bits : 2'b00;
        m_erase[o*SPC+j] <= !sync2_reg || suspect2_reg[o*SPC+j];
        m_blind[o*SPC+j] <= blind2_reg[o][j];
        m_jump[o*SPC+j] <= sync2_reg && jump2_reg[o*SPC+j];
        m_tag[(o*SPC+j)*2+:2] <= conj2_reg[o] ? (2'd0 - tag2_reg[o][j]) : tag2_reg[o][j];
      end
    end
    m_start <= valid2_reg && sync2_reg && (beat2_reg == {BEAT_W{1'b0}});
    m_beat  <= beat2_reg;
    m_sync  <= sync2_reg;
    m_swap  <= swap2_reg;
    m_conj  <= {conj2_reg[1], conj2_reg[0]};
  end

  // valid
  always @(posedge clk) begin
    if (clear) begin
      line_held_reg <= {DEPTH{1'b0}};
      push_reg <= 1'b0;
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      m_valid <= 1'b0;
    end else begin
      if (s_valid) begin
        line_held_reg <= {line_held_reg[DEPTH-2:0], 1'b1};
      end
      push_reg <= s_valid;
      valid1_reg <= push_reg;
      valid2_reg <= valid1_reg;
      m_valid <= valid2_reg;
    end
  end

endmodule
