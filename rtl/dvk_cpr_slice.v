// Hard decision and error of one dimension at the constellation scale
module dvk_cpr_slice #(
    parameter integer ROT_W = 12
) (
    input  wire             use_64,
    input  wire             use_16,
    input  wire [ROT_W-1:0] rot,
    output reg  [      2:0] level,
    output reg  [ROT_W-1:0] err
);

  localparam integer D_QPSK = 128;
  localparam integer D_16QAM = 57;
  localparam integer D_64QAM = 28;
  localparam integer LEVELS_64 = 8;
  localparam integer LEVELS_16 = 4;

  wire signed [ROT_W-1:0] r = rot;
  wire [LEVELS_64-2:0] above_64;
  wire [LEVELS_16-2:0] above_16;
  wire [ROT_W-1:0] value_64[0:LEVELS_64-1];
  wire [ROT_W-1:0] value_16[0:LEVELS_16-1];

  // thresholds at the even multiples of D, and the levels L*D
  genvar k;
  generate
    for (k = 1; k < LEVELS_64; k = k + 1) begin : g_thr_64
      localparam integer THR = (k - LEVELS_64 / 2) * 2 * D_64QAM;
      localparam [ROT_W-1:0] THR_V = THR[ROT_W-1:0];
      assign above_64[k-1] = (r >= $signed(THR_V));
    end
    for (k = 1; k < LEVELS_16; k = k + 1) begin : g_thr_16
      localparam integer THR = (k - LEVELS_16 / 2) * 2 * D_16QAM;
      localparam [ROT_W-1:0] THR_V = THR[ROT_W-1:0];
      assign above_16[k-1] = (r >= $signed(THR_V));
    end
    for (k = 0; k < LEVELS_64; k = k + 1) begin : g_val_64
      localparam integer VAL = (2 * k - (LEVELS_64 - 1)) * D_64QAM;
      assign value_64[k] = VAL[ROT_W-1:0];
    end
    for (k = 0; k < LEVELS_16; k = k + 1) begin : g_val_16
      localparam integer VAL = (2 * k - (LEVELS_16 - 1)) * D_16QAM;
      assign value_16[k] = VAL[ROT_W-1:0];
    end
  endgenerate

  localparam integer QPSK_POS = D_QPSK;
  localparam integer QPSK_NEG = -D_QPSK;
  localparam [ROT_W-1:0] VALUE_POS = QPSK_POS[ROT_W-1:0];
  localparam [ROT_W-1:0] VALUE_NEG = QPSK_NEG[ROT_W-1:0];

  // level index by counting the thresholds passed
  wire [2:0] count_64 = {2'd0, above_64[0]} + {2'd0, above_64[1]} + {2'd0, above_64[2]} +
      {2'd0, above_64[3]} + {2'd0, above_64[4]} + {2'd0, above_64[5]} + {2'd0, above_64[6]};
  wire [1:0] count_16 = {1'd0, above_16[0]} + {1'd0, above_16[1]} + {1'd0, above_16[2]};

  always @(*) begin
    if (use_64) begin
      level = count_64;
      err   = rot - value_64[count_64];
    end else if (use_16) begin
      level = {1'b0, count_16};
      err   = rot - value_16[count_16];
    end else begin
      level = {2'b0, !r[ROT_W-1]};
      err   = rot - (r[ROT_W-1] ? VALUE_NEG : VALUE_POS);
    end
  end

endmodule
