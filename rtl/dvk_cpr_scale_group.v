// A group of symbols of one polarization with its own copy of the gain:
// products rounded and saturated, and the power of each input symbol two
// clocks later
module dvk_cpr_scale_group #(
    parameter integer SYMS = 4,
    parameter integer SYM_W = 10,
    parameter integer SCALE_W = 14,
    parameter integer FRAC_W = 12,
    parameter integer SCALE_ONE = 4096
) (
    input  wire                    clk,
    input  wire                    restart,
    input  wire                    apply,
    input  wire [     SCALE_W-1:0] gain_next,
    input  wire [SYMS*2*SYM_W-1:0] sym_in,
    output wire [SYMS*2*SYM_W-1:0] sym_out,
    output reg  [SYMS*2*SYM_W-1:0] power_out
);

  localparam integer PARTS = 2 * SYMS;
  localparam integer PROD_W = SYM_W + SCALE_W;
  localparam integer RND_W = PROD_W - FRAC_W;
  localparam integer POWER_W = 2 * SYM_W;
  localparam integer SQUARE_W = POWER_W - 1;
  localparam signed [PROD_W-1:0] ROUND = 1 <<< (FRAC_W - 1);

  // gain copy
  // Every group multiplies with its own copy, so that no gain bit drives all
  // the multipliers. The copies are kept, because Yosys would merge them back
  // into one. A restart reaches the copy one clock late, and in that clock
  // the multiply takes 1.0 instead, so that the restart, which can come from
  // an input port in the same clock, drives one flop per group.
  reg restart_reg;
  reg [SCALE_W-1:0] gain_reg;

  always @(posedge clk) begin
    restart_reg <= restart;
  end

  (* keep *)
  always @(posedge clk) begin
    if (restart_reg) begin
      gain_reg <= SCALE_ONE[SCALE_W-1:0];
    end else if (apply) begin
      gain_reg <= gain_next;
    end
  end

  // multiply, round and saturate
  // The product register keeps only the bits above the rounding point.
  reg [PARTS*RND_W-1:0] product_reg;
  wire signed [SCALE_W:0] gain = {1'b0, restart_reg ? SCALE_ONE[SCALE_W-1:0] : gain_reg};

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire signed [ SYM_W-1:0] x = sym_in[part*SYM_W+:SYM_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] product = x * gain + ROUND;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        product_reg[part*RND_W+:RND_W] <= product[PROD_W-1:FRAC_W];
      end

      dvk_sat #(
          .IN_W (RND_W),
          .OUT_W(SYM_W)
      ) u_sat (
          .din (product_reg[part*RND_W+:RND_W]),
          .dout(sym_out[part*SYM_W+:SYM_W])
      );
    end
  endgenerate

  // power of each input symbol
  // The two squares are registered before their sum, because the CPR's input
  // port leaves too little of the clock for a square and an add.
  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_power
      wire signed [SYM_W-1:0] re = sym_in[(2*sym)*SYM_W+:SYM_W];
      wire signed [SYM_W-1:0] im = sym_in[(2*sym+1)*SYM_W+:SYM_W];
      reg [SQUARE_W-1:0] square_re_reg;
      reg [SQUARE_W-1:0] square_im_reg;

      always @(posedge clk) begin
        square_re_reg <= re * re;
        square_im_reg <= im * im;
        power_out[sym*POWER_W+:POWER_W] <= {1'b0, square_re_reg} + {1'b0, square_im_reg};
      end
    end
  endgenerate

endmodule
