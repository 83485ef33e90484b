// Phase of every symbol of a beat for the pilot-aided mode. The slot angles
// are kept in a small table by slot number; a beat reads the angles of the
// slots it touches and of the slot after them, and each symbol gets its
// slot's angle plus its share of the step to the next slot.
module dvk_cpr_pa_interp #(
    parameter integer SPC   = 8,
    parameter integer SLOTS = (SPC >= 32) ? SPC / 32 : 1
) (
    input  wire                clk,
    input  wire [   SLOTS-1:0] theta_valid,
    input  wire [SLOTS*16-1:0] theta,
    input  wire [ SLOTS*5-1:0] theta_slot,
    // frame position of lane 0 of the beat to rotate
    input  wire [         9:0] pos0,
    output wire [  SPC*10-1:0] address
);

  localparam integer READS = SLOTS + 2;
  localparam integer STEPS = SLOTS + 1;
  localparam integer SEL_W = $clog2(STEPS);

  // angle per slot number
  reg [15:0] angle_reg[0:31];
  integer w;
  always @(posedge clk) begin
    for (w = 0; w < SLOTS; w = w + 1) begin
      if (theta_valid[w]) begin
        angle_reg[theta_slot[w*5+:5]] <= theta[w*16+:16];
      end
    end
  end

  // angles of the slots of the beat
  reg [15:0] read_reg[0:READS-1];
  reg [4:0] first_read_reg;
  integer r;
  always @(posedge clk) begin
    for (r = 0; r < READS; r = r + 1) begin
      read_reg[r] <= angle_reg[pos0[9:5]+r[4:0]];
    end
    first_read_reg <= pos0[4:0];
  end

  // step to the next slot, and the base with the table's rounding
  localparam [15:0] ROUND = 16'd32;
  reg [15:0] step_reg[0:STEPS-1];
  reg [15:0] base_reg[0:STEPS-1];
  reg [4:0] first_reg;
  integer k;
  always @(posedge clk) begin
    for (k = 0; k < STEPS; k = k + 1) begin
      step_reg[k] <= read_reg[k+1] - read_reg[k];
      base_reg[k] <= read_reg[k] + ROUND;
    end
    first_reg <= first_read_reg;
  end

  genvar lane;
  generate
    for (lane = 0; lane < SPC; lane = lane + 1) begin : g_lane
      localparam [6:0] LANE_OFS = lane;
      localparam [5+SEL_W-1:0] LANE_AT = LANE_OFS[5+SEL_W-1:0];
      wire [5+SEL_W-1:0] offset = {{SEL_W{1'b0}}, first_reg} + LANE_AT;

      // slot of the lane and index within it
      reg signed [15:0] step_sel_reg;
      reg [15:0] base_sel_reg;
      reg [4:0] index_reg;
      always @(posedge clk) begin
        step_sel_reg <= step_reg[offset[5+:SEL_W]];
        base_sel_reg <= base_reg[offset[5+:SEL_W]];
        index_reg <= offset[4:0];
      end

      // (i * d) >>> 5, which always fits in 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [21:0] product = $signed({1'b0, index_reg}) * step_sel_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [15:0] share_reg;
      reg [15:0] base_prod_reg;
      always @(posedge clk) begin
        share_reg <= product[20:5];
        base_prod_reg <= base_sel_reg;
      end

      // phase and table address
      /* verilator lint_off UNUSEDSIGNAL */
      wire [15:0] phase = base_prod_reg + share_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [ 9:0] address_reg;
      always @(posedge clk) begin
        address_reg <= phase[15:6];
      end
      assign address[lane*10+:10] = address_reg;
    end
  endgenerate

endmodule
