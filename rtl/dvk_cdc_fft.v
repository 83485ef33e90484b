// Fully parallel radix-2 FFT or IFFT of NFFT points, one frame per clock.
// The L stages of N/2 butterflies run decimation in frequency from
// natural-order input, and the bit-reversed result is rewired to natural
// order. Stage s halves its output when s is odd, so the transform scales by
// 2^-floor(L/2).
module dvk_cdc_fft #(
    parameter integer NFFT    = 32,
    parameter integer INVERSE = 0,
    parameter integer DATA_W  = 15
) (
    input  wire                     clk,
    input  wire [NFFT*2*DATA_W-1:0] s_data,
    output wire [NFFT*2*DATA_W-1:0] m_data
);

  localparam integer WORD_W = 2 * DATA_W;
  localparam integer LOG_N = $clog2(NFFT);
  localparam integer TW_W = 16;

  `include "dvk_cdc_twiddle.vh"

  function integer bit_reverse;
    input integer value;
    input integer bits;
    integer i;
    begin
      bit_reverse = 0;
      for (i = 0; i < bits; i = i + 1) begin
        bit_reverse = (bit_reverse << 1) | ((value >> i) & 1);
      end
    end
  endfunction

  wire [WORD_W-1:0] chain[0:LOG_N][0:NFFT-1];

  genvar s;
  genvar n;
  generate
    for (n = 0; n < NFFT; n = n + 1) begin : g_in
      assign chain[0][n] = s_data[n*WORD_W+:WORD_W];
    end

    for (s = 0; s < LOG_N; s = s + 1) begin : g_stage
      localparam integer HALF = NFFT >> (s + 1);

      for (n = 0; n < NFFT / 2; n = n + 1) begin : g_bfly
        localparam integer POS = n % HALF;
        localparam integer TOP = (n / HALF) * 2 * HALF + POS;
        localparam integer BOT = TOP + HALF;
        localparam integer TW_NUM = (POS << s) << (8 - LOG_N);
        localparam integer TW_RE = cdc_twiddle_re(TW_NUM);
        localparam integer TW_IM_FWD = cdc_twiddle_im(TW_NUM);
        localparam integer TW_IM = (INVERSE != 0) ? -TW_IM_FWD : TW_IM_FWD;
        wire [2*TW_W-1:0] twiddle = {TW_IM[TW_W-1:0], TW_RE[TW_W-1:0]};

        dvk_cdc_bfly #(
            .DATA_W (DATA_W),
            .TW_W   (TW_W),
            .TW_FRAC(14),
            .SCALE  (s % 2)
        ) u_bfly (
            .clk    (clk),
            .s_a    (chain[s][TOP]),
            .s_b    (chain[s][BOT]),
            .twiddle(twiddle),
            .m_a    (chain[s+1][TOP]),
            .m_b    (chain[s+1][BOT])
        );
      end
    end

    // bit-reversed to natural order
    for (n = 0; n < NFFT; n = n + 1) begin : g_order
      localparam integer SRC = bit_reverse(n, LOG_N);
      assign m_data[n*WORD_W+:WORD_W] = chain[LOG_N][SRC];
    end
  endgenerate

endmodule
