// FFT butterfly as a stage drives it, from registers and with a constant
// twiddle. We take the twiddle of the 256-point table with the most one bits
// (two's complement, both parts), because each one bit is a partial product
// left after the constant is folded. Synthesize it flat, so that it folds.
module dvk_cdc_bfly_context #(
    parameter integer DATA_W  = 15,
    parameter integer TW_W    = 16,
    parameter integer TW_FRAC = 14,
    parameter integer SCALE   = 0
) (
    input  wire                clk,
    input  wire [2*DATA_W-1:0] s_a,
    input  wire [2*DATA_W-1:0] s_b,
    output wire [2*DATA_W-1:0] m_a,
    output wire [2*DATA_W-1:0] m_b
);

  `include "dvk_cdc_twiddle.vh"

  function integer ones;
    input integer value;
    integer i;
    begin
      ones = 0;
      for (i = 0; i < TW_W; i = i + 1) begin
        ones = ones + ((value >> i) & 1);
      end
    end
  endfunction

  function integer densest;
    input integer size;
    integer i;
    integer count;
    integer best;
    begin
      densest = 0;
      best = -1;
      for (i = 0; i < size; i = i + 1) begin
        count = ones(cdc_twiddle_re(i)) + ones(cdc_twiddle_im(i));
        if (count > best) begin
          best = count;
          densest = i;
        end
      end
    end
  endfunction

  localparam integer TW_INDEX = densest(128);
  localparam integer TW_RE = cdc_twiddle_re(TW_INDEX);
  localparam integer TW_IM = cdc_twiddle_im(TW_INDEX);
  localparam [2*TW_W-1:0] TWIDDLE = {TW_IM[TW_W-1:0], TW_RE[TW_W-1:0]};

  reg [2*DATA_W-1:0] a_reg;
  reg [2*DATA_W-1:0] b_reg;

  always @(posedge clk) begin
    a_reg <= s_a;
    b_reg <= s_b;
  end

  dvk_cdc_bfly #(
      .DATA_W (DATA_W),
      .TW_W   (TW_W),
      .TW_FRAC(TW_FRAC),
      .SCALE  (SCALE)
  ) u_bfly (
      .clk    (clk),
      .s_a    (a_reg),
      .s_b    (b_reg),
      .twiddle(TWIDDLE),
      .m_a    (m_a),
      .m_b    (m_b)
  );

endmodule
