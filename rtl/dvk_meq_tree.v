// Pipelined 3:2 carry-save tree with a single carry-propagate add.
// Bit l of CUT_MASK places a register after level l+1. A cut asked for past
// the last level lands on the last level, so short trees keep their depth.
module dvk_meq_tree #(
    parameter integer N = 60,
    parameter integer W = 28,
    parameter integer CUT_MASK = 0
) (
    input  wire           clk,
    input  wire [N*W-1:0] din,
    output wire [  W-1:0] dout
);

  function integer level_count(input integer terms, input integer levels);
    integer i;
    integer count;
    begin
      count = terms;
      for (i = 0; i < levels; i = i + 1) begin
        count = 2 * (count / 3) + (count % 3);
      end
      level_count = count;
    end
  endfunction

  function integer tree_levels(input integer terms);
    integer count;
    integer levels;
    begin
      count  = terms;
      levels = 0;
      while (count > 2) begin
        count  = 2 * (count / 3) + (count % 3);
        levels = levels + 1;
      end
      tree_levels = levels;
    end
  endfunction

  localparam integer LEVELS = tree_levels(N);
  localparam integer LAST_N = level_count(N, LEVELS);

  wire [W-1:0] last_terms[0:LAST_N-1];

  genvar l;
  genvar g;
  generate
    if (LEVELS == 0) begin : g_flat
      for (g = 0; g < LAST_N; g = g + 1) begin : g_term
        assign last_terms[g] = din[g*W+:W];
      end
    end else begin : g_tree
      for (l = 0; l < LEVELS; l = l + 1) begin : g_level
        localparam integer NI = level_count(N, l);
        localparam integer NG = NI / 3;
        localparam integer NO = level_count(N, l + 1);
        localparam integer CUT = ((CUT_MASK >> l) & 1) | (((l == LEVELS - 1) && ((CUT_MASK >> l) != 0)) ? 1 : 0);

        wire [W-1:0] in_terms [0:NI-1];
        wire [W-1:0] out_comb [0:NO-1];
        wire [W-1:0] out_terms[0:NO-1];

        for (g = 0; g < NI; g = g + 1) begin : g_in
          if (l == 0) begin : g_first
            assign in_terms[g] = din[g*W+:W];
          end else begin : g_next
            assign in_terms[g] = g_level[l-1].out_terms[g];
          end
        end

        // full adders across the word
        for (g = 0; g < NG; g = g + 1) begin : g_csa
          wire [W-1:0] a = in_terms[3*g];
          wire [W-1:0] b = in_terms[3*g+1];
          wire [W-1:0] c = in_terms[3*g+2];
          wire [W-2:0] major = (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]);
          assign out_comb[2*g]   = a ^ b ^ c;
          assign out_comb[2*g+1] = {major, 1'b0};
        end

        // leftover terms pass through
        for (g = 3 * NG; g < NI; g = g + 1) begin : g_pass
          assign out_comb[g-NG] = in_terms[g];
        end

        for (g = 0; g < NO; g = g + 1) begin : g_out
          if (CUT != 0) begin : g_cut
            reg [W-1:0] cut_reg;
            always @(posedge clk) begin
              cut_reg <= out_comb[g];
            end
            assign out_terms[g] = cut_reg;
          end else begin : g_wire
            assign out_terms[g] = out_comb[g];
          end
        end
      end
      for (g = 0; g < LAST_N; g = g + 1) begin : g_last
        assign last_terms[g] = g_level[LEVELS-1].out_terms[g];
      end
    end
  endgenerate

  // carry-propagate add
  reg [W-1:0] sum_reg;
  generate
    if (LAST_N == 1) begin : g_one
      always @(posedge clk) begin
        sum_reg <= last_terms[0];
      end
    end else begin : g_two
      always @(posedge clk) begin
        sum_reg <= last_terms[0] + last_terms[1];
      end
    end
  endgenerate

  assign dout = sum_reg;

endmodule
