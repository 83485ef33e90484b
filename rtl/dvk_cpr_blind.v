// Blind output of both polarizations. The symbols wait at the window stage
// for their window to fill, the winning indices are unwrapped by quadrant
// across the lanes, and each symbol is rotated by its own. The residual phase
// of lane 0 of X and the flags of the unwrap leave with the rotated beat.
module dvk_cpr_blind #(
    parameter integer SPC = 8,
    parameter integer TESTS = 32,
    parameter integer IDX_W = 5,
    parameter integer SYM_W = 10,
    parameter integer BEAT_W = 13,
    parameter integer RES_W = 16,
    parameter integer AHEAD = 2,
    parameter integer MIN_LAT = 3,
    parameter integer UNWRAP_LAT = 3,
    parameter integer ROT_LAT = 4
) (
    clk,
    init,
    valid,
    hist_valid,
    sym_win,
    beat_win,
    suspect_win,
    best_index,
    turn_valid,
    turn_pol,
    turn,
    jump_en,
    jump_thr,
    m_valid,
    m_data,
    m_beat,
    m_suspect,
    m_turn,
    m_jump,
    m_res_phase
);

  localparam integer SYM2_W = 2 * SYM_W;
  localparam integer MAIN_TAIL = MIN_LAT + UNWRAP_LAT;
  localparam integer OUT_LAT = MAIN_TAIL + ROT_LAT;
  localparam integer RES_SHIFT = RES_W - IDX_W - 2;
  localparam integer RES_MID_I = TESTS / 2;
  localparam [IDX_W+1:0] RES_MID = RES_MID_I[IDX_W+1:0];

  input wire clk;
  input wire init;
  input wire valid;
  input wire [2*AHEAD-1:0] hist_valid;
  input wire [2*SPC*SYM2_W-1:0] sym_win;
  input wire [BEAT_W-1:0] beat_win;
  input wire suspect_win;
  input wire [2*SPC*IDX_W-1:0] best_index;
  input wire turn_valid;
  input wire turn_pol;
  input wire [2-1:0] turn;
  input wire jump_en;
  input wire [5-1:0] jump_thr;
  output wire m_valid;
  output wire [2*SPC*SYM2_W-1:0] m_data;
  output wire [BEAT_W-1:0] m_beat;
  output wire m_suspect;
  output wire [2*2-1:0] m_turn;
  output wire [2*SPC-1:0] m_jump;
  output wire [RES_W-1:0] m_res_phase;

  // payload histories at the window stage
  wire [2*SPC*SYM2_W-1:0] sym_hist;
  wire [BEAT_W-1:0] beat_hist;
  reg [2*AHEAD-1:0] suspect_hist;

  dvk_cpr_hist #(
      .WIDTH(2 * SPC * SYM2_W),
      .DEPTH(AHEAD)
  ) u_sym_hist (
      .clk(clk),
      .valid(valid),
      .din(sym_win),
      .oldest(sym_hist)
  );

  dvk_cpr_hist #(
      .WIDTH(BEAT_W),
      .DEPTH(AHEAD)
  ) u_beat_hist (
      .clk(clk),
      .valid(valid),
      .din(beat_win),
      .oldest(beat_hist)
  );

  always @(posedge clk) begin
    if (valid) begin
      suspect_hist <= {suspect_hist[2*AHEAD-2:0], suspect_win};
    end
  end

  // window stage registers
  reg main_valid_reg;
  reg [2*SPC*SYM2_W-1:0] main_sym_reg;
  reg [BEAT_W-1:0] main_beat_reg;
  reg main_suspect_reg;
  wire suspect_any = suspect_win | (|(suspect_hist & hist_valid));

  always @(posedge clk) begin
    if (init) begin
      main_valid_reg <= 1'b0;
    end else begin
      main_valid_reg <= valid && hist_valid[AHEAD-1];
    end
  end

  always @(posedge clk) begin
    main_sym_reg <= sym_hist;
    main_beat_reg <= beat_hist;
    main_suspect_reg <= suspect_any;
  end

  // unwrap per polarization
  wire main_valid_min;
  wire [2*SPC*IDX_W-1:0] unwrap_index;
  wire [2*SPC*2-1:0] unwrap_quad;
  wire [2*SPC-1:0] unwrap_jump;
  wire [2*2-1:0] unwrap_tag;

  dvk_cpr_vpipe #(
      .DEPTH(MIN_LAT)
  ) u_main_valid_pipe (
      .clk (clk),
      .init(init),
      .din (main_valid_reg),
      .dout(main_valid_min)
  );

  genvar lane;
  genvar pol;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_upol
      dvk_cpr_unwrap #(
          .LANES(SPC),
          .IDX_W(IDX_W)
      ) u_unwrap (
          .clk       (clk),
          .init      (init),
          .valid     (main_valid_min),
          .index_in  (best_index[pol*SPC*IDX_W+:SPC*IDX_W]),
          .turn_valid(turn_valid && (turn_pol == (pol != 0))),
          .turn      (turn),
          .jump_en   (jump_en),
          .jump_thr  (jump_thr),
          .index_out (unwrap_index[pol*SPC*IDX_W+:SPC*IDX_W]),
          .quad_out  (unwrap_quad[pol*SPC*2+:SPC*2]),
          .jump_out  (unwrap_jump[pol*SPC+:SPC]),
          .tag_out   (unwrap_tag[pol*2+:2])
      );
    end
  endgenerate

  // output rotation
  wire [2*SPC*SYM2_W-1:0] sym_rot_in;

  dvk_delay #(
      .WIDTH(2 * SPC * SYM2_W),
      .DEPTH(MAIN_TAIL)
  ) u_sym_delay (
      .clk (clk),
      .din (main_sym_reg),
      .dout(sym_rot_in)
  );

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_rpol
      for (lane = 0; lane < SPC; lane = lane + 1) begin : g_rlane
        localparam integer IDX = pol * SPC + lane;
        dvk_cpr_rot #(
            .SYM_W(SYM_W),
            .IDX_W(IDX_W)
        ) u_rot (
            .clk    (clk),
            .sym_in (sym_rot_in[IDX*SYM2_W+:SYM2_W]),
            .index  (unwrap_index[IDX*IDX_W+:IDX_W]),
            .quad   (unwrap_quad[IDX*2+:2]),
            .sym_out(m_data[IDX*SYM2_W+:SYM2_W])
        );
      end
    end
  endgenerate

  // residual phase of polarization X lane 0
  wire [IDX_W+1:0] turn_index = {unwrap_quad[1:0], unwrap_index[IDX_W-1:0]} - RES_MID;
  wire [RES_W-1:0] res_phase = {turn_index, {RES_SHIFT{1'b0}}};

  dvk_delay #(
      .WIDTH(2 * SPC + RES_W + 2 * 2),
      .DEPTH(ROT_LAT)
  ) u_res_delay (
      .clk (clk),
      .din ({unwrap_jump, unwrap_tag, res_phase}),
      .dout({m_jump, m_turn, m_res_phase})
  );

  // side channels to the output
  dvk_cpr_vpipe #(
      .DEPTH(OUT_LAT)
  ) u_out_valid_pipe (
      .clk (clk),
      .init(init),
      .din (main_valid_reg),
      .dout(m_valid)
  );

  dvk_delay #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(OUT_LAT)
  ) u_out_side_delay (
      .clk (clk),
      .din ({main_suspect_reg, main_beat_reg}),
      .dout({m_suspect, m_beat})
  );

endmodule
