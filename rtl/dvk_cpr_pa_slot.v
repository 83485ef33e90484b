// Slot phasors of one CPR output for the pilot-aided mode. Every lane gets
// its superframe position, the known symbols are multiplied by the conjugate
// of their expected point, and the products are summed per slot with one
// masked adder tree for each slot that a beat can touch. A slot that began
// in an earlier beat is completed from the carried sum.
module dvk_cpr_pa_slot #(
    parameter integer SPC   = 8,
    parameter integer SYM_W = 10,
    parameter integer SLOTS = (SPC >= 32) ? SPC / 32 : 1,
    parameter integer PH_W  = 12
) (
    input  wire                    clk,
    input  wire                    init,
    // beat at the first stage
    input  wire                    valid,
    input  wire [ 2*SPC*SYM_W-1:0] sym,
    // frame position of lane 0, one stage later
    input  wire [            12:0] pos0,
    input  wire                    xseq,
    input  wire                    conj,
    output wire                    slot_valid,
    output wire [SLOTS*2*PH_W-1:0] slot_phasor,
    output wire [     SLOTS*5-1:0] slot_num
);

  localparam integer SEGMENTS = SLOTS + 1;
  localparam integer LOG_P = $clog2(SPC);
  localparam integer TREE_LAT = (LOG_P + 1) / 2;
  localparam integer SYM2_W = 2 * SYM_W;
  localparam integer U_W = SYM_W + 2;
  localparam integer ACC_W = U_W + 5;

  // sequences, pilot table indexed by slot
  wire [127:0] train_x;
  wire [127:0] train_y;
  wire [507:0] pilot_x;
  wire [507:0] pilot_y;

  dvk_frm_seq u_seq (
      .train_x(train_x),
      .train_y(train_y),
      .pilot_x(pilot_x),
      .pilot_y(pilot_y)
  );

  wire [511:0] slot_x = {pilot_x, 4'd0};
  wire [511:0] slot_y = {pilot_y, 4'd0};

  // side channels
  wire valid_u;
  wire valid_ph;
  wire xseq_pos;
  wire conj_sign;
  wire [2*SPC*SYM_W-1:0] sym_u;
  wire [4:0] first_u;
  wire [12:0] pos0_ph;

  dvk_cpr_vpipe #(
      .DEPTH(5)
  ) u_valid_u (
      .clk (clk),
      .init(init),
      .din (valid),
      .dout(valid_u)
  );

  dvk_cpr_vpipe #(
      .DEPTH(TREE_LAT)
  ) u_valid_ph (
      .clk (clk),
      .init(init),
      .din (valid_u),
      .dout(valid_ph)
  );

  dvk_delay #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_xseq_delay (
      .clk (clk),
      .din (xseq),
      .dout(xseq_pos)
  );

  dvk_delay #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_conj_delay (
      .clk (clk),
      .din (conj),
      .dout(conj_sign)
  );

  // Plain registers rather than a delay line: the flow would read a line
  // this wide as an inferred memory.
  reg [2*SPC*SYM_W-1:0] sym_1_reg;
  reg [2*SPC*SYM_W-1:0] sym_2_reg;
  reg [2*SPC*SYM_W-1:0] sym_3_reg;
  reg [2*SPC*SYM_W-1:0] sym_4_reg;

  always @(posedge clk) begin
    sym_1_reg <= sym;
    sym_2_reg <= sym_1_reg;
    sym_3_reg <= sym_2_reg;
    sym_4_reg <= sym_3_reg;
  end

  assign sym_u = sym_4_reg;

  dvk_delay #(
      .WIDTH(5),
      .DEPTH(3)
  ) u_first_delay (
      .clk (clk),
      .din (pos0[4:0]),
      .dout(first_u)
  );

  dvk_delay #(
      .WIDTH(13),
      .DEPTH(4 + TREE_LAT)
  ) u_pos0_delay (
      .clk (clk),
      .din (pos0),
      .dout(pos0_ph)
  );

  wire [127:0] train_seq = xseq_pos ? train_x : train_y;
  wire [511:0] pilot_seq = xseq_pos ? slot_x : slot_y;

  // known-symbol products per lane
  wire [SEGMENTS*SPC*U_W-1:0] leaf_re;
  wire [SEGMENTS*SPC*U_W-1:0] leaf_im;

  genvar lane;
  genvar seg;
  generate
    for (lane = 0; lane < SPC; lane = lane + 1) begin : g_lane
      localparam [12:0] LANE_POS = lane;
      localparam [6:0] LANE_OFS = lane;

      // position
      reg [12:0] pos_reg;
      always @(posedge clk) begin
        pos_reg <= pos0 + LANE_POS;
      end

      // sequence groups of 16 symbols
      reg [31:0] train_group_reg;
      reg [31:0] pilot_group_reg;
      reg [3:0] train_sel_reg;
      reg [3:0] pilot_sel_reg;
      reg known_pos_reg;
      reg train_pos_reg;
      always @(posedge clk) begin
        train_group_reg <= train_seq[pos_reg[5:4]*32+:32];
        pilot_group_reg <= pilot_seq[pos_reg[12:9]*32+:32];
        train_sel_reg   <= pos_reg[3:0];
        pilot_sel_reg   <= pos_reg[8:5];
        train_pos_reg   <= (pos_reg[12:6] == 7'd0);
        known_pos_reg   <= (pos_reg[12:6] == 7'd0) || (pos_reg[4:0] == 5'd0);
      end

      // expected signs
      wire [1:0] seq_bits = train_pos_reg ? train_group_reg[train_sel_reg*2+:2] :
          pilot_group_reg[pilot_sel_reg*2+:2];
      reg neg_i_reg;
      reg neg_q_reg;
      reg known_reg;
      always @(posedge clk) begin
        neg_i_reg <= !seq_bits[0];
        neg_q_reg <= !seq_bits[1] ^ conj_sign;
        known_reg <= known_pos_reg;
      end

      // u = y times the conjugate of the expected point
      wire signed [U_W-1:0] y_i = {{2{sym_u[lane*SYM2_W+SYM_W-1]}}, sym_u[lane*SYM2_W+:SYM_W]};
      wire signed [U_W-1:0] y_q = {
        {2{sym_u[lane*SYM2_W+SYM2_W-1]}}, sym_u[lane*SYM2_W+SYM_W+:SYM_W]
      };
      wire flip = neg_i_reg ^ neg_q_reg;
      wire signed [U_W-1:0] part_re = flip ? (y_i - y_q) : (y_i + y_q);
      wire signed [U_W-1:0] part_im = flip ? (y_q + y_i) : (y_q - y_i);
      reg signed [U_W-1:0] u_re_reg;
      reg signed [U_W-1:0] u_im_reg;
      reg [SEGMENTS-1:0] seg_reg;
      // only the slot part of the sum is used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [6:0] slot_ofs = {2'd0, first_u} + LANE_OFS;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        if (!known_reg) begin
          u_re_reg <= {U_W{1'b0}};
          u_im_reg <= {U_W{1'b0}};
        end else if (neg_i_reg) begin
          u_re_reg <= -part_re;
          u_im_reg <= -part_im;
        end else begin
          u_re_reg <= part_re;
          u_im_reg <= part_im;
        end
      end

      for (seg = 0; seg < SEGMENTS; seg = seg + 1) begin : g_mask
        localparam [1:0] SEG_ID = seg;
        always @(posedge clk) begin
          seg_reg[seg] <= (slot_ofs[6:5] == SEG_ID);
        end
        assign leaf_re[(seg*SPC+lane)*U_W+:U_W] = seg_reg[seg] ? u_re_reg : {U_W{1'b0}};
        assign leaf_im[(seg*SPC+lane)*U_W+:U_W] = seg_reg[seg] ? u_im_reg : {U_W{1'b0}};
      end
    end
  endgenerate

  // sums per segment
  wire [SEGMENTS*ACC_W-1:0] seg_re;
  wire [SEGMENTS*ACC_W-1:0] seg_im;

  generate
    for (seg = 0; seg < SEGMENTS; seg = seg + 1) begin : g_seg
      dvk_cpr_pa_sum #(
          .LANES(SPC),
          .IN_W (U_W),
          .OUT_W(ACC_W)
      ) u_sum_re (
          .clk(clk),
          .din(leaf_re[seg*SPC*U_W+:SPC*U_W]),
          .sum(seg_re[seg*ACC_W+:ACC_W])
      );

      dvk_cpr_pa_sum #(
          .LANES(SPC),
          .IN_W (U_W),
          .OUT_W(ACC_W)
      ) u_sum_im (
          .clk(clk),
          .din(leaf_im[seg*SPC*U_W+:SPC*U_W]),
          .sum(seg_im[seg*ACC_W+:ACC_W])
      );
    end
  endgenerate

  // carried sum and slot phasors
  localparam integer LAST = SEGMENTS - 1;
  localparam integer OPEN_MIN = 32 - SPC;
  reg [ACC_W-1:0] acc_re_reg;
  reg [ACC_W-1:0] acc_im_reg;
  wire [4:0] first_ph = pos0_ph[4:0];
  wire carry_in = (first_ph != 5'd0);
  wire [ACC_W-1:0] head_re = (carry_in ? acc_re_reg : {ACC_W{1'b0}}) + seg_re[0+:ACC_W];
  wire [ACC_W-1:0] head_im = (carry_in ? acc_im_reg : {ACC_W{1'b0}}) + seg_im[0+:ACC_W];
  wire slot_end;

  generate
    if (SPC >= 32) begin : g_wide
      assign slot_end = 1'b1;
    end else begin : g_narrow
      localparam [5:0] OPEN_MIN_V = OPEN_MIN[5:0];
      assign slot_end = ({1'b0, first_ph} >= OPEN_MIN_V);
    end
  endgenerate

  always @(posedge clk) begin
    if (init) begin
      acc_re_reg <= {ACC_W{1'b0}};
      acc_im_reg <= {ACC_W{1'b0}};
    end else if (valid_ph) begin
      if (slot_end) begin
        acc_re_reg <= seg_re[LAST*ACC_W+:ACC_W];
        acc_im_reg <= seg_im[LAST*ACC_W+:ACC_W];
      end else begin
        acc_re_reg <= head_re;
        acc_im_reg <= head_im;
      end
    end
  end

  reg out_valid_reg;
  reg [SLOTS*2*PH_W-1:0] out_phasor_reg;
  reg [SLOTS*5-1:0] out_num_reg;

  always @(posedge clk) begin
    if (init) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_ph && slot_end;
    end
  end

  generate
    for (seg = 0; seg < SLOTS; seg = seg + 1) begin : g_out
      localparam [7:0] SEG_NUM = seg;
      wire [ACC_W-1:0] sum_re = (seg == 0) ? head_re : seg_re[seg*ACC_W+:ACC_W];
      wire [ACC_W-1:0] sum_im = (seg == 0) ? head_im : seg_im[seg*ACC_W+:ACC_W];
      wire [7:0] num = pos0_ph[12:5] + SEG_NUM;
      wire training = (num[7:1] == 7'd0);
      always @(posedge clk) begin
        out_num_reg[seg*5+:5] <= num[4:0];
        if (training) begin
          out_phasor_reg[seg*2*PH_W+:2*PH_W] <= {sum_im[ACC_W-1:5], sum_re[ACC_W-1:5]};
        end else begin
          out_phasor_reg[seg*2*PH_W+:2*PH_W] <= {sum_im[PH_W-1:0], sum_re[PH_W-1:0]};
        end
      end
    end
  endgenerate

  assign slot_valid  = out_valid_reg;
  assign slot_phasor = out_phasor_reg;
  assign slot_num    = out_num_reg;

endmodule
