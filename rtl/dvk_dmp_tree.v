// Pipelined sum (or maximum, with MAX = 1) of N unsigned words, with a register after every LEVELS tree
// levels counted from the inputs. When the depth is not a multiple of LEVELS, the levels next to the
// output are left unregistered.
module dvk_dmp_tree #(
    parameter integer N      = 8,
    parameter integer IN_W   = 20,
    parameter integer OUT_W  = 24,
    parameter integer MAX    = 0,
    parameter integer LEVELS = 1
) (
    input  wire              clk,
    input  wire [N*IN_W-1:0] din,
    output wire [ OUT_W-1:0] sum
);

  localparam integer DEPTH = $clog2(N);

  // node i adds nodes 2i and 2i+1; nodes N to 2N-1 are the inputs
  wire [OUT_W-1:0] node[1:2*N-1];

  genvar i;
  generate
    for (i = N; i < 2 * N; i = i + 1) begin : g_leaf
      assign node[i] = {{(OUT_W - IN_W) {1'b0}}, din[(i-N)*IN_W+:IN_W]};
    end

    for (i = 1; i < N; i = i + 1) begin : g_node
      localparam integer HEIGHT = DEPTH - ($clog2(i + 1) - 1);
      wire [OUT_W-1:0] value;

      if (MAX != 0) begin : g_max
        assign value = (node[2*i] > node[2*i+1]) ? node[2*i] : node[2*i+1];
      end else begin : g_sum
        assign value = node[2*i] + node[2*i+1];
      end

      if (HEIGHT % LEVELS == 0) begin : g_reg
        reg [OUT_W-1:0] sum_reg;

        always @(posedge clk) begin
          sum_reg <= value;
        end

        assign node[i] = sum_reg;
      end else begin : g_comb
        assign node[i] = value;
      end
    end
  endgenerate

  assign sum = node[1];

endmodule
