// Ones count of a 64-bit word, two adder levels per register stage
module dvk_frm_popcount (
    input  wire        clk,
    input  wire [63:0] bits,
    output wire [ 6:0] count
);

  localparam integer N4 = 16;
  localparam integer N16 = 4;

  // stage 1: groups of four
  reg [2:0] group4_reg[0:N4-1];

  always @(posedge clk) begin : level_a
    integer g;
    for (g = 0; g < N4; g = g + 1) begin
      group4_reg[g] <= ({2'b00, bits[4*g]} + {2'b00, bits[4*g+1]}) + ({2'b00, bits[4*g+2]} + {2'b00, bits[4*g+3]});
    end
  end

  // stage 2: groups of sixteen
  reg [4:0] group16_reg[0:N16-1];

  always @(posedge clk) begin : level_b
    integer g;
    for (g = 0; g < N16; g = g + 1) begin
      group16_reg[g] <= ({2'b00, group4_reg[4*g]} + {2'b00, group4_reg[4*g+1]}) +
          ({2'b00, group4_reg[4*g+2]} + {2'b00, group4_reg[4*g+3]});
    end
  end

  // stage 3: total
  reg [6:0] total_reg;

  always @(posedge clk) begin
    total_reg <= ({2'b00, group16_reg[0]} + {2'b00, group16_reg[1]}) + ({2'b00, group16_reg[2]} + {2'b00, group16_reg[3]});
  end

  assign count = total_reg;

endmodule
