// Dannevirke-DSP shared widths, fields and encodings (included in module bodies)

// Each unit uses only part of this set.
/* verilator lint_off UNUSEDPARAM */

// sample and symbol words
localparam integer DVK_ADC_W = 8;
localparam integer DVK_SMP_W = 10;
localparam integer DVK_SYM_W = 10;
localparam integer DVK_BIN_W = 12;
localparam integer DVK_TAP_W = 12;
localparam integer DVK_NTAP = 15;
localparam integer DVK_PHS_W = 12;
localparam integer DVK_PHS_ONE = 1024;
localparam integer DVK_LLR_W = 5;
localparam integer DVK_LLR_MAX = 15;
localparam integer DVK_LLR_SLOTS = 6;

// superframe and beat numbering
localparam integer DVK_SF_LEN = 8192;
localparam integer DVK_SF_W = 13;
localparam integer DVK_BEAT_W = 13;
localparam integer DVK_TRAIN_LEN = 64;
localparam integer DVK_PILOT_GAP = 32;

// gradient lanes of the equalizer update (S = min(SPC, DVK_GRAD_MAX))
localparam integer DVK_GRAD_MAX = 16;

// spectral offset, fraction of the sample rate (f = ofs * Fs / 2^16)
localparam integer DVK_OFS_W = 16;

// timing word from the TED to the resampler
localparam integer DVK_MU_W = 16;
localparam integer DVK_STEP_W = 16;

// residual phase per beat, 2*pi / 2^16 per LSB
localparam integer DVK_RES_W = 16;

// clock-tone metric
localparam integer DVK_TONE_W = 16;

// dispersion span, signed, 1/8 symbol per LSB
localparam integer DVK_CD_W = 12;
localparam integer DVK_CD_RANGE_W = 8;

// frequency word of the FOE, cycles per symbol times 2^20, signed
localparam integer DVK_FO_W = 20;

// skew per tributary, signed samples
localparam integer DVK_SKEW_W = 5;

// APB address
localparam integer DVK_APB_AW = 12;

// monitor words
localparam integer DVK_CNT_W = 32;
localparam integer DVK_POW_W = 16;

// decision-quality measure of the MUP, 4096 per D^2
localparam integer DVK_DQ_W = 16;

// gain of the CPR's input scale, 1.0 = DVK_SCALE_ONE, one measure per 2^14 symbols
localparam integer DVK_SCALE_W = 14;
localparam integer DVK_SCALE_ONE = 4096;
localparam integer DVK_SCALE_MAX = 16383;
localparam integer DVK_SCALE_BLOCK_LOG2 = 14;

// modulation
localparam [1:0] DVK_MOD_QPSK = 2'd0;
localparam [1:0] DVK_MOD_16QAM = 2'd1;
localparam [1:0] DVK_MOD_64QAM = 2'd2;

// constellation grid step and corner amplitude per modulation
localparam integer DVK_GRID_QPSK = 128;
localparam integer DVK_GRID_16QAM = 57;
localparam integer DVK_GRID_64QAM = 28;
localparam integer DVK_CORNER_QPSK = 128;
localparam integer DVK_CORNER_16QAM = 171;
localparam integer DVK_CORNER_64QAM = 196;

// dispersion setting source
localparam [1:0] DVK_CD_MANUAL = 2'd0;
localparam [1:0] DVK_CD_HELD = 2'd1;
localparam [1:0] DVK_CD_SCAN = 2'd2;

// sequencer states
localparam integer DVK_ST_W = 4;
localparam [3:0] DVK_ST_IDLE = 4'd0;
localparam [3:0] DVK_ST_SIGNAL = 4'd1;
localparam [3:0] DVK_ST_CD_SCAN = 4'd2;
localparam [3:0] DVK_ST_TIMING = 4'd3;
localparam [3:0] DVK_ST_EQ_CMA = 4'd4;
localparam [3:0] DVK_ST_FO_COARSE = 4'd5;
localparam [3:0] DVK_ST_EQ_RDE = 4'd6;
localparam [3:0] DVK_ST_FRAME = 4'd7;
localparam [3:0] DVK_ST_EQ_DD = 4'd8;
localparam [3:0] DVK_ST_LOCKED = 4'd9;

// fall-back causes
localparam integer DVK_CAUSE_W = 4;
localparam [3:0] DVK_CAUSE_NONE = 4'd0;
localparam [3:0] DVK_CAUSE_TIMEOUT = 4'd1;
localparam [3:0] DVK_CAUSE_LOS = 4'd2;
localparam [3:0] DVK_CAUSE_TIMING = 4'd3;
localparam [3:0] DVK_CAUSE_OVERFLOW = 4'd4;
localparam [3:0] DVK_CAUSE_FRAME = 4'd5;
localparam [3:0] DVK_CAUSE_CD_FAIL = 4'd6;
localparam [3:0] DVK_CAUSE_STOP = 4'd7;
localparam [3:0] DVK_CAUSE_QUALITY = 4'd8;

// equalizer update algorithm
localparam [1:0] DVK_EQ_HOLD = 2'd0;
localparam [1:0] DVK_EQ_CMA = 2'd1;
localparam [1:0] DVK_EQ_RDE = 2'd2;
localparam [1:0] DVK_EQ_DD = 2'd3;

// CPR beat mode tag
localparam DVK_CPR_BLIND = 1'b0;
localparam DVK_CPR_PILOT = 1'b1;

/* verilator lint_on UNUSEDPARAM */
