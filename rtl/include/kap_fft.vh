// FFT engine definitions

// Words and frames
localparam FFT_W = 20;
localparam FFT_RAW_W = FFT_W + 1;
localparam FFT_STAGES = 11;
localparam FFT_STAGES_SHORT = 8;
localparam FFT_EXP_W = 8;
localparam FFT_IDX_W = 11;
localparam FFT_N = 2048;
localparam FFT_N_SHORT = 256;
localparam [FFT_IDX_W-1:0] FFT_LAST_LONG = 11'd2047;
localparam [FFT_IDX_W-1:0] FFT_LAST_SHORT = 11'd255;

// Twiddles, cos and sin of 2*pi*k/2048 for k = 0..511 with 1.0 = 2^14
localparam FFT_TW_W = 16;
localparam FFT_TW_FRAC = 14;
localparam FFT_TW_MAG_W = 15;
localparam FFT_TW_ADDR_W = 9;
localparam FFT_TW_INDEX_W = 11;
localparam FFT_PROD_W = FFT_W + FFT_TW_W;
localparam FFT_SUM_W = FFT_PROD_W + 1;

// Delay lines of this length and longer sit in RAM. A line address has
// FFT_LINE_W bits, enough for the longest line of FFT_N / 2 words.
localparam FFT_RAM_DELAY_MIN = 64;
localparam FFT_LINE_W = FFT_IDX_W - 1;

// Lines of this length and longer keep FFT_ROW_WORDS complex words in each
// row of a single-port RAM, 252 of its 256 bits
localparam FFT_ROWS_DELAY_MIN = 128;
localparam FFT_ROW_WORDS = 6;

// Frame descriptors. A descriptor lives from the frame's first input sample to
// its first output sample, so at most 9 are in use with back-to-back 256-point
// frames. Time stamps wrap after 4,096 cycles, well past the latency.
localparam FFT_DESC_DEPTH = 16;
localparam FFT_DESC_AW = 4;
localparam FFT_TIME_W = 12;

// Pipeline latencies in cycles
localparam FFT_IN_LAT = 1;
localparam FFT_BF_LAT = 1;
localparam FFT_SCALE_LAT = 1;
localparam FFT_ROT_LAT = 1;
localparam FFT_TW_LAT = 7;
localparam FFT_TW_UNITS = 5;
localparam FFT_ROT_UNITS = 5;

// Cycles from a frame's fft_in_first to its fft_out_first: 2,110 for 2,048-
// and 256-point frames alike, in both engines. A 256-point frame runs through
// the stages it does not use as plain delay, so sizes mix with no gap.
localparam FFT_LATENCY = FFT_IN_LAT + (FFT_N - 1) + FFT_STAGES * (FFT_BF_LAT + FFT_SCALE_LAT) +
    FFT_TW_UNITS * FFT_TW_LAT + FFT_ROT_UNITS * FFT_ROT_LAT;

// Shift schedule rule
//
// The level of a frame is ceil(log2(mean(re^2 + im^2))) over its input words.
// We start with excess = level - target, then for each stage s from 0 add 1
// (white data gains 3 dB per radix-2 stage), and if excess > 0 we set shift
// bit s and subtract 2. Acquisition samples enter the forward engine as the
// 8-bit sample shifted up by FFT_ACQ_SAMPLE_LSB. Products for the inverse
// engine are shifted down, with rounding, until their level is at most
// FFT_LEVEL_INV. That target is lower than the forward one to leave room for
// a correlation peak up to 24 dB above the noise floor.
//
// Examples for the forward engine: 8-bit noise of 1 LSB rms comes to level
// 24 once rounded, which gives shift bit 9 alone at 2,048 points and no shift
// at 256 points. Full-scale uniform 8-bit samples (level 36) give bits 0-3, 5,
// 7 and 9 at 2,048 points and bits 0-3, 5 and 7 at 256 points.
//
// The acquisition sequencer knows how often each frame must halve (h times in
// S stages) from its exponents rather than from a level, and places those
// halvings with this rule by taking level - target = 2h - S.
localparam FFT_ACQ_SAMPLE_LSB = 11;
localparam FFT_LEVEL_FWD = 33;
localparam FFT_LEVEL_INV = 31;
