// Vectoring CORDIC: angle and scaled magnitude of a complex value.
// The left half-plane is folded over first, then every stage rotates the
// vector towards the real axis by the next table angle. One clock per stage.
module dvk_ted_cordic #(
    parameter integer IN_W  = 30,
    parameter integer XY_W  = 32,
    parameter integer STEPS = 12
) (
    input  wire            clk,
    input  wire [IN_W-1:0] in_re,
    input  wire [IN_W-1:0] in_im,
    output wire [XY_W-1:0] magnitude,
    output wire [    15:0] angle
);

  localparam [15:0] HALF_TURN = 16'h8000;

  reg signed [XY_W-1:0] x_reg[0:STEPS];
  reg signed [XY_W-1:0] y_reg[0:STEPS];
  reg [15:0] z_reg[0:STEPS];

  wire signed [XY_W-1:0] re_wide = {{(XY_W - IN_W) {in_re[IN_W-1]}}, in_re};
  wire signed [XY_W-1:0] im_wide = {{(XY_W - IN_W) {in_im[IN_W-1]}}, in_im};

  // fold into the right half-plane
  always @(posedge clk) begin
    if (re_wide < 0) begin
      x_reg[0] <= -re_wide;
      y_reg[0] <= -im_wide;
      z_reg[0] <= HALF_TURN;
    end else begin
      x_reg[0] <= re_wide;
      y_reg[0] <= im_wide;
      z_reg[0] <= 16'd0;
    end
  end

  // rotation stages
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire [15:0] table_angle;

      dvk_ted_atan u_atan (
          .step (step[3:0]),
          .angle(table_angle)
      );

      always @(posedge clk) begin
        if (!y_reg[step][XY_W-1]) begin
          x_reg[step+1] <= x_reg[step] + (y_reg[step] >>> step);
          y_reg[step+1] <= y_reg[step] - (x_reg[step] >>> step);
          z_reg[step+1] <= z_reg[step] + table_angle;
        end else begin
          x_reg[step+1] <= x_reg[step] - (y_reg[step] >>> step);
          y_reg[step+1] <= y_reg[step] + (x_reg[step] >>> step);
          z_reg[step+1] <= z_reg[step] - table_angle;
        end
      end
    end
  endgenerate

  assign magnitude = x_reg[STEPS];
  assign angle = z_reg[STEPS];

endmodule
