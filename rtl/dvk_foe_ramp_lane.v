// Phase ramp of one lane: lane offset, lane phase and derotation phasor
module dvk_foe_ramp_lane #(
    parameter integer LANE = 0,
    parameter integer PHASE_W = 20,
    parameter integer PHS_W = 12,
    parameter integer PHS_ONE = 1024
) (
    input  wire               clk,
    input  wire               init,
    input  wire               advance,
    input  wire [PHASE_W-1:0] nco_freq,
    input  wire [PHASE_W-1:0] ramp_base,
    output wire [2*PHS_W-1:0] phasor
);

  localparam [PHASE_W-1:0] LANE_K = LANE[PHASE_W-1:0];
  localparam integer TBL_W = 11;

  reg [PHASE_W-1:0] step_reg;
  // The low phase bits only round the ramp, the table takes the top ten.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PHASE_W-1:0] phase_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*PHS_W-1:0] phasor_reg;

  wire [1:0] quadrant = phase_reg[PHASE_W-1:PHASE_W-2];
  wire [7:0] index = phase_reg[PHASE_W-3:PHASE_W-10];
  wire [TBL_W-1:0] tbl_cos;
  wire [TBL_W-1:0] tbl_sin;
  wire signed [PHS_W-1:0] pos_cos = {1'b0, tbl_cos};
  wire signed [PHS_W-1:0] pos_sin = {1'b0, tbl_sin};
  wire signed [PHS_W-1:0] neg_cos = -pos_cos;
  wire signed [PHS_W-1:0] neg_sin = -pos_sin;
  reg signed [PHS_W-1:0] rot_c;
  reg signed [PHS_W-1:0] rot_s;

  dvk_foe_sincos u_table (
      .index  (index),
      .cos_val(tbl_cos),
      .sin_val(tbl_sin)
  );

  // derotation phasor (cos, -sin) per quadrant
  always @(*) begin
    case (quadrant)
      2'd0: begin
        rot_c = pos_cos;
        rot_s = neg_sin;
      end
      2'd1: begin
        rot_c = neg_sin;
        rot_s = neg_cos;
      end
      2'd2: begin
        rot_c = neg_cos;
        rot_s = pos_sin;
      end
      default: begin
        rot_c = pos_sin;
        rot_s = pos_cos;
      end
    endcase
  end

  // lane offset, lane phase, table
  always @(posedge clk) begin
    if (init) begin
      step_reg   <= {PHASE_W{1'b0}};
      phase_reg  <= {PHASE_W{1'b0}};
      phasor_reg <= {{PHS_W{1'b0}}, PHS_ONE[PHS_W-1:0]};
    end else if (advance) begin
      step_reg   <= nco_freq * LANE_K;
      phase_reg  <= ramp_base + step_reg;
      phasor_reg <= {rot_s, rot_c};
    end
  end

  assign phasor = phasor_reg;

endmodule
