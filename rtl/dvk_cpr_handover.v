// Pilot-aided path and the choice of the main output. With pilots set the
// main output comes from the pilot-aided path, K_PA beats after the blind
// output, and otherwise from the blind path. The mode tag of the last main
// beat is kept for both CPR outputs.
module dvk_cpr_handover #(
    parameter integer SPC = 8,
    parameter integer SYM_W = 10,
    parameter integer BEAT_W = 13,
    parameter integer SF_W = 13
) (
    clk,
    init,
    pilots,
    pa_len,
    in_valid,
    in_data,
    in_beat,
    in_suspect,
    in_offset,
    in_swap,
    in_conj,
    in_sync,
    blind_valid,
    blind_data,
    blind_beat,
    blind_suspect,
    blind_turn,
    blind_jump,
    m_sym_valid,
    m_sym_data,
    m_sym_beat,
    m_sym_suspect,
    m_sym_mode,
    m_sym_turn,
    m_sym_jump,
    pa_mode
);

  `include "dvk_defs.vh"

  localparam integer SYM2_W = 2 * SYM_W;

  input wire clk;
  input wire init;
  input wire pilots;
  input wire [4-1:0] pa_len;
  input wire in_valid;
  input wire [2*SPC*SYM2_W-1:0] in_data;
  input wire [BEAT_W-1:0] in_beat;
  input wire in_suspect;
  input wire [2*SF_W-1:0] in_offset;
  input wire in_swap;
  input wire [2-1:0] in_conj;
  input wire [2-1:0] in_sync;
  input wire blind_valid;
  input wire [2*SPC*SYM2_W-1:0] blind_data;
  input wire [BEAT_W-1:0] blind_beat;
  input wire blind_suspect;
  input wire [2*2-1:0] blind_turn;
  input wire [2*SPC-1:0] blind_jump;
  output wire m_sym_valid;
  output wire [2*SPC*SYM2_W-1:0] m_sym_data;
  output wire [BEAT_W-1:0] m_sym_beat;
  output wire m_sym_suspect;
  output wire m_sym_mode;
  output wire [2*2-1:0] m_sym_turn;
  output wire [2*SPC-1:0] m_sym_jump;
  output wire [2-1:0] pa_mode;

  // pilot-aided path
  wire pa_valid;
  wire [2*SPC*SYM2_W-1:0] pa_data;
  wire [BEAT_W-1:0] pa_beat;
  wire pa_suspect;
  wire pa_tag;
  wire [2*2-1:0] pa_turn;
  wire [2*SPC-1:0] pa_jump;

  dvk_cpr_pa #(
      .SPC   (SPC),
      .SYM_W (SYM_W),
      .BEAT_W(BEAT_W),
      .SF_W  (SF_W)
  ) u_pa (
      .clk          (clk),
      .init         (init),
      .pilots       (pilots),
      .pa_len       (pa_len),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_beat      (in_beat),
      .in_suspect   (in_suspect),
      .in_offset    (in_offset),
      .in_swap      (in_swap),
      .in_conj      (in_conj),
      .in_sync      (in_sync),
      .blind_valid  (blind_valid),
      .blind_data   (blind_data),
      .blind_beat   (blind_beat),
      .blind_suspect(blind_suspect),
      .blind_turn   (blind_turn),
      .blind_jump   (blind_jump),
      .m_valid      (pa_valid),
      .m_data       (pa_data),
      .m_beat       (pa_beat),
      .m_suspect    (pa_suspect),
      .m_mode       (pa_tag),
      .m_turn       (pa_turn),
      .m_jump       (pa_jump)
  );

  // main output by configuration
  assign m_sym_valid = pilots ? pa_valid : blind_valid;
  assign m_sym_data = pilots ? pa_data : blind_data;
  assign m_sym_beat = pilots ? pa_beat : blind_beat;
  assign m_sym_suspect = pilots ? pa_suspect : blind_suspect;
  assign m_sym_mode = pilots ? pa_tag : DVK_CPR_BLIND;
  assign m_sym_turn = pilots ? pa_turn : blind_turn;
  assign m_sym_jump = pilots ? pa_jump : blind_jump;

  // mode tag of the last main beat, the same for both outputs
  reg [1:0] pa_mode_reg;
  always @(posedge clk) begin
    if (init) begin
      pa_mode_reg <= 2'b00;
    end else if (m_sym_valid) begin
      pa_mode_reg <= {2{m_sym_mode}};
    end
  end

  assign pa_mode = pa_mode_reg;

endmodule
