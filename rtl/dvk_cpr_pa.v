// Pilot-aided main output of the CPR. The known symbols of each output give
// slot phasors on the frame timebase, the phasors give an angle per slot, and
// every symbol is rotated by the angle interpolated between its slot and the
// next. The beats wait K_PA beats in a RAM for the estimate to complete, and
// blind beats, stored as the blind path left them, leave through the same
// delay so that the latency does not depend on the mode tag.
module dvk_cpr_pa #(
    parameter integer SPC = 8,
    parameter integer SYM_W = 10,
    parameter integer BEAT_W = 13,
    parameter integer SF_W = 13
) (
    input  wire                     clk,
    input  wire                     init,
    input  wire                     pilots,
    input  wire [              3:0] pa_len,
    // input beat and timebase, registered once
    input  wire                     in_valid,
    input  wire [2*SPC*2*SYM_W-1:0] in_data,
    input  wire [       BEAT_W-1:0] in_beat,
    input  wire                     in_suspect,
    input  wire [       2*SF_W-1:0] in_offset,
    input  wire                     in_swap,
    input  wire [              1:0] in_conj,
    input  wire [              1:0] in_sync,
    // blind main output
    input  wire                     blind_valid,
    input  wire [2*SPC*2*SYM_W-1:0] blind_data,
    input  wire [       BEAT_W-1:0] blind_beat,
    input  wire                     blind_suspect,
    input  wire [              3:0] blind_turn,
    input  wire [        2*SPC-1:0] blind_jump,
    output wire                     m_valid,
    output wire [2*SPC*2*SYM_W-1:0] m_data,
    output wire [       BEAT_W-1:0] m_beat,
    output wire                     m_suspect,
    output wire                     m_mode,
    output wire [              3:0] m_turn,
    output wire [        2*SPC-1:0] m_jump
);

  localparam integer LOG_P = $clog2(SPC);
  localparam integer SLOTS = (SPC >= 32) ? SPC / 32 : 1;
  localparam integer PH_W = 12;
  localparam integer SYM2_W = 2 * SYM_W;
  localparam integer POL_W = SPC * SYM2_W;
  localparam integer TREE_LAT = (LOG_P + 1) / 2;

  // stages, counted from the clock in which the beat is presented
  localparam integer ST_THETA = 25 + TREE_LAT;
  localparam integer ST_ADDR = ST_THETA + 6;
  localparam integer ST_OUT = ST_ADDR + 4;

  // delay in beats and the window of the mode tag
  localparam integer AHEAD = (319 + SPC - 1) / SPC;
  localparam integer SYNC_RUN = (640 + SPC - 1) / SPC + 2 * AHEAD;
  localparam integer SUSPECT_SPAN = 2 * AHEAD;
  localparam integer ADDR_W = $clog2(AHEAD + ST_OUT + 2);
  localparam integer RUN_W = $clog2(SYNC_RUN + 1);
  localparam integer SINCE_W = $clog2(SUSPECT_SPAN + 2);
  localparam integer COUNT_W = $clog2(AHEAD + 1);
  localparam integer SINCE_NONE_I = SUSPECT_SPAN + 1;
  localparam [RUN_W-1:0] RUN_FULL = SYNC_RUN[RUN_W-1:0];
  localparam [SINCE_W-1:0] SINCE_NONE = SINCE_NONE_I[SINCE_W-1:0];
  localparam [SINCE_W-1:0] SINCE_SPAN = SUSPECT_SPAN[SINCE_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = AHEAD[COUNT_W-1:0];
  localparam [ADDR_W-1:0] AHEAD_ADDR = AHEAD[ADDR_W-1:0];
  localparam integer SIDE_W = ADDR_W + 2;

  // beat counters and the mode tag, at stage 1
  reg [ADDR_W-1:0] write_addr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [RUN_W-1:0] run_reg;
  reg [SINCE_W-1:0] since_reg;
  wire [RUN_W-1:0] run_next = (in_sync == 2'b11) ?
      ((run_reg == RUN_FULL) ? RUN_FULL : run_reg + 1'b1) : {RUN_W{1'b0}};
  wire [SINCE_W-1:0] since_next = in_suspect ? {SINCE_W{1'b0}} :
      ((since_reg == SINCE_NONE) ? SINCE_NONE : since_reg + 1'b1);

  always @(posedge clk) begin
    if (init) begin
      write_addr_reg <= {ADDR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      run_reg <= {RUN_W{1'b0}};
      since_reg <= SINCE_NONE;
    end else if (in_valid) begin
      write_addr_reg <= write_addr_reg + 1'b1;
      if (count_reg != COUNT_FULL) begin
        count_reg <= count_reg + 1'b1;
      end
      run_reg   <= run_next;
      since_reg <= since_next;
    end
  end

  wire out_start = in_valid && (count_reg == COUNT_FULL);
  wire [SIDE_W-1:0] side_start = {
    pilots && (run_next == RUN_FULL), (since_next <= SINCE_SPAN), write_addr_reg - AHEAD_ADDR
  };

  // frame position of lane 0 per output, at stage 2
  reg valid_pos_reg;
  reg [ADDR_W-1:0] addr_pos_reg;
  reg [12:0] pos0_reg[0:1];
  reg [1:0] xseq_reg;
  reg [1:0] conj_reg;
  wire [12:0] beat_pos = {in_beat[12-LOG_P:0], {LOG_P{1'b0}}};

  // the beat number stays below 8192/P, so its top bits are zero
  wire unused_beat = ^in_beat[BEAT_W-1:13-LOG_P];

  always @(posedge clk) begin
    if (init) begin
      valid_pos_reg <= 1'b0;
    end else begin
      valid_pos_reg <= in_valid;
    end
    addr_pos_reg <= write_addr_reg;
    pos0_reg[0] <= beat_pos - in_offset[0+:SF_W];
    pos0_reg[1] <= beat_pos - in_offset[SF_W+:SF_W];
    xseq_reg <= {in_swap, !in_swap};
    conj_reg <= in_conj;
  end

  // per output: slot phasors, angles and phases
  wire slot_valid[0:1];
  wire [SLOTS*2*PH_W-1:0] slot_phasor[0:1];
  wire [SLOTS*5-1:0] slot_num[0:1];
  wire [SLOTS-1:0] theta_valid[0:1];
  wire [SLOTS*16-1:0] theta[0:1];
  wire [SLOTS*5-1:0] theta_slot[0:1];
  wire [2*10-1:0] pos0_read;
  wire [2*SPC*10-1:0] address;

  genvar pol;
  genvar lane;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      dvk_cpr_pa_slot #(
          .SPC  (SPC),
          .SYM_W(SYM_W)
      ) u_slot (
          .clk        (clk),
          .init       (init),
          .valid      (in_valid),
          .sym        (in_data[pol*POL_W+:POL_W]),
          .pos0       (pos0_reg[pol]),
          .xseq       (xseq_reg[pol]),
          .conj       (conj_reg[pol]),
          .slot_valid (slot_valid[pol]),
          .slot_phasor(slot_phasor[pol]),
          .slot_num   (slot_num[pol])
      );

      dvk_cpr_pa_angle #(
          .SLOTS(SLOTS),
          .PH_W (PH_W)
      ) u_angle (
          .clk        (clk),
          .init       (init),
          .pa_len     (pa_len),
          .slot_valid (slot_valid[pol]),
          .slot_phasor(slot_phasor[pol]),
          .slot_num   (slot_num[pol]),
          .theta_valid(theta_valid[pol]),
          .theta      (theta[pol]),
          .theta_slot (theta_slot[pol])
      );

      dvk_cpr_pa_interp #(
          .SPC(SPC)
      ) u_interp (
          .clk        (clk),
          .theta_valid(theta_valid[pol]),
          .theta      (theta[pol]),
          .theta_slot (theta_slot[pol]),
          .pos0       (pos0_read[pol*10+:10]),
          .address    (address[pol*SPC*10+:SPC*10])
      );
    end
  endgenerate

  // output schedule of the beat AHEAD beats back
  wire [  ST_OUT:1] start_pipe;
  wire [SIDE_W-1:0] side_pipe  [1:ST_OUT];
  assign start_pipe[1] = out_start;
  assign side_pipe[1]  = side_start;

  genvar stage;
  generate
    for (stage = 2; stage <= ST_OUT; stage = stage + 1) begin : g_stage
      reg start_reg;
      reg [SIDE_W-1:0] side_reg;
      always @(posedge clk) begin
        if (init) begin
          start_reg <= 1'b0;
        end else begin
          start_reg <= start_pipe[stage-1];
        end
        side_reg <= side_pipe[stage-1];
      end
      assign start_pipe[stage] = start_reg;
      assign side_pipe[stage]  = side_reg;
    end
  endgenerate

  // frame positions of the stored beats
  dvk_ram_1r1w #(
      .ADDR_W(ADDR_W),
      .DATA_W(2 * 10)
  ) u_pos_ram (
      .clk  (clk),
      .we   (valid_pos_reg && pilots),
      .waddr(addr_pos_reg),
      .wdata({pos0_reg[1][9:0], pos0_reg[0][9:0]}),
      .re   (start_pipe[ST_THETA]),
      .raddr(side_pipe[ST_THETA][ADDR_W-1:0]),
      .rdata(pos0_read)
  );

  // input symbols, read for the rotation
  wire [2*POL_W-1:0] sym_read;

  dvk_ram_1r1w #(
      .ADDR_W(ADDR_W),
      .DATA_W(2 * POL_W)
  ) u_sym_ram (
      .clk  (clk),
      .we   (in_valid && pilots),
      .waddr(write_addr_reg),
      .wdata(in_data),
      .re   (start_pipe[ST_ADDR-1]),
      .raddr(side_pipe[ST_ADDR-1][ADDR_W-1:0]),
      .rdata(sym_read)
  );

  // blind output beats
  localparam integer BLIND_W = 2 * SPC + 2 * POL_W + BEAT_W + 1 + 4;
  reg  [ ADDR_W-1:0] blind_addr_reg;
  wire [BLIND_W-1:0] blind_read;

  always @(posedge clk) begin
    if (init) begin
      blind_addr_reg <= {ADDR_W{1'b0}};
    end else if (blind_valid) begin
      blind_addr_reg <= blind_addr_reg + 1'b1;
    end
  end

  dvk_ram_1r1w #(
      .ADDR_W(ADDR_W),
      .DATA_W(BLIND_W)
  ) u_blind_ram (
      .clk  (clk),
      .we   (blind_valid && pilots),
      .waddr(blind_addr_reg),
      .wdata({blind_jump, blind_turn, blind_suspect, blind_beat, blind_data}),
      .re   (start_pipe[ST_OUT-2]),
      .raddr(side_pipe[ST_OUT-2][ADDR_W-1:0]),
      .rdata(blind_read)
  );

  // rotation, blind beats pass through
  wire mode_last = side_pipe[ST_OUT-1][SIDE_W-1];

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_rpol
      for (lane = 0; lane < SPC; lane = lane + 1) begin : g_rlane
        localparam integer IDX = pol * SPC + lane;
        wire [SYM_W-1:0] read_i = sym_read[IDX*SYM2_W+:SYM_W];
        wire [SYM_W-1:0] read_q = sym_read[IDX*SYM2_W+SYM_W+:SYM_W];

        dvk_cpr_product #(
            .SYM_W(SYM_W)
        ) u_rot (
            .clk    (clk),
            .sym_in ({read_q[SYM_W-1], read_q, read_i[SYM_W-1], read_i}),
            .address(address[IDX*10+:10]),
            .pass   (!mode_last),
            .pass_in(blind_read[IDX*SYM2_W+:SYM2_W]),
            .sym_out(m_data[IDX*SYM2_W+:SYM2_W])
        );
      end
    end
  endgenerate

  // side channels
  reg [BEAT_W-1:0] beat_out_reg;
  reg suspect_out_reg;
  reg [3:0] turn_out_reg;
  reg [2*SPC-1:0] jump_out_reg;

  always @(posedge clk) begin
    beat_out_reg <= blind_read[2*POL_W+:BEAT_W];
    suspect_out_reg <= mode_last ? side_pipe[ST_OUT-1][SIDE_W-2] : blind_read[2*POL_W+BEAT_W];
    turn_out_reg <= blind_read[2*POL_W+BEAT_W+1+:4];
    jump_out_reg <= mode_last ? {(2 * SPC) {1'b0}} : blind_read[BLIND_W-1-:2*SPC];
  end

  assign m_valid   = start_pipe[ST_OUT];
  assign m_beat    = beat_out_reg;
  assign m_suspect = suspect_out_reg;
  assign m_mode    = side_pipe[ST_OUT][SIDE_W-1];
  assign m_turn    = turn_out_reg;
  assign m_jump    = jump_out_reg;

endmodule
