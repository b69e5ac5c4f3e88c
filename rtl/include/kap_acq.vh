// Acquisition definitions

// Frames and samples
localparam ACQ_N = 2048;
localparam ACQ_IDX_W = 11;

// Non-coherent sums and the code spectrum sit in single-port RAMs of 8 words
// per row
localparam ACQ_ROW_WORDS = 8;
localparam ACQ_ROW_WORD_W = 3;
localparam ACQ_ROWS = ACQ_N / ACQ_ROW_WORDS;
localparam ACQ_ROW_W = ACQ_IDX_W - ACQ_ROW_WORD_W;
localparam ACQ_N_SHORT = 256;
localparam ACQ_SMP_W = 8;
localparam ACQ_IQ_W = 2 * ACQ_SMP_W;
localparam ACQ_LANE_W = 4;
localparam ACQ_PHASE_W = 32;
localparam ACQ_TAB_W = 8;
localparam ACQ_TAB_IDX_W = 8;
localparam ACQ_QTAB_IDX_W = 6;

// Snapshot ring: four samples per 64-bit word, 40 segments of 512 samples
localparam ACQ_RING_SAMPLES = 20480;
localparam ACQ_WORD_W = 64;
localparam ACQ_WORD_SAMPLES = 4;
localparam ACQ_RING_WORDS = 5120;
localparam ACQ_RING_AW = 13;
localparam ACQ_MS_WORDS = 512;
localparam ACQ_SEG_WORDS = 128;
localparam ACQ_SEG_WORD_W = 7;
localparam ACQ_SEGS = 40;
localparam ACQ_SEG_AW = 6;
localparam ACQ_MS_W = 4;
localparam ACQ_MS_MAX = 10;

// Front end
localparam ACQ_IN_W = 4;
localparam ACQ_LANE_STRIDE = 8;
localparam ACQ_ACC_W = 18;
localparam ACQ_SH_W = 4;
localparam ACQ_SQ_W = 16;
localparam ACQ_SEG_POWER_W = 24;
localparam ACQ_POWER_W = 30;
localparam ACQ_COUNT_W = 48;
localparam ACQ_ERA_W = 4;
localparam ACQ_MARK_W = ACQ_COUNT_W + ACQ_SEG_POWER_W;
localparam [31:0] ACQ_RATE_MIN = 32'h0400_0000;

// Rotator: inputs of IN bits, outputs of IN + 9 bits, three register stages
localparam ACQ_ROT_LAT = 3;
localparam ACQ_ROT_W = ACQ_SMP_W + 9;

// Correlation datapath
localparam ACQ_FFT_W = 20;
localparam ACQ_SPEC_W = 16;
localparam ACQ_MAG_W = 32;
localparam ACQ_EXP_W = 5;
localparam ACQ_STAGES = 11;
localparam ACQ_GAIN_W = 3;
localparam ACQ_MAG_SHIFT = 8;
localparam signed [ACQ_EXP_W-1:0] ACQ_EF_MIN = -5'sd4;
localparam signed [ACQ_EXP_W-1:0] ACQ_EF_MAX = 5'sd11;
localparam ACQ_EF_BIAS = 19;
localparam ACQ_CODE_AMP = 131072;
localparam ACQ_SPEC_SHIFT = 2;

// Shift schedules. Every frame takes the FFT engine's schedule rule with
// level - target = 2h - S for h halvings in S stages. The halvings then come
// late, where the words are large, so their rounding adds little gain. The
// code frame halves 11 times, the inverse of a correlation frame 6 times and
// the fine frame 6 times in its 8 stages.
localparam [ACQ_STAGES-1:0] ACQ_SHIFT_CODE = 11'b111_1111_1111;
localparam [ACQ_STAGES-1:0] ACQ_SHIFT_INV = 11'b010_1010_1011;
localparam [ACQ_STAGES-1:0] ACQ_SHIFT_FINE = 11'b000_0101_1111;

// A correlation frame's forward schedule for E_f halvings, entry E_f from
// the right. Entries 12 to 15 only pad the table to a power of two.
localparam [16*ACQ_STAGES-1:0] ACQ_SHIFT_FWD = {
    11'b111_1111_1111,
    11'b111_1111_1111,
    11'b111_1111_1111,
    11'b111_1111_1111,
    11'b111_1111_1111,
    11'b011_1111_1111,
    11'b010_1111_1111,
    11'b010_1011_1111,
    11'b010_1010_1111,
    11'b010_1010_1011,
    11'b010_1010_1010,
    11'b010_1010_1000,
    11'b010_1010_0000,
    11'b010_1000_0000,
    11'b010_0000_0000,
    11'b000_0000_0000
};

// Cycles from acqseq_cf_go to the first rotated sample, which every source of
// the forward engine's input matches
localparam ACQ_SRC_LAT = 4;

// Cycles between the last frame of a bin and the first of the next, so the
// non-coherent buffer roles settle, and after a code FFT that the same code's
// frames follow, so its exponent is known
localparam ACQ_BIN_GAP = 10;
localparam ACQ_CODE_GAP = 8;

// Coarse frame reader word buffer
localparam ACQ_CF_DEPTH = 8;
localparam ACQ_CF_AW = 3;

// Fine stage
localparam ACQ_DUMP_LEN = 256;
localparam ACQ_DUMPS = 80;
localparam ACQ_DUMP_AW = 7;
localparam ACQ_DUMP_W = 24;
localparam ACQ_FE_W = 16;
localparam ACQ_FINE_SHIFT_BIAS = 7;
localparam ACQ_FINE_BIN_W = 8;
localparam ACQ_FINE_STEP_LSB = 15;
localparam ACQ_FINE_DEPTH = 4;
localparam ACQ_FINE_AW = 2;

// Requests, codes and results
localparam ACQ_CODES = 32;
localparam ACQ_CODE_W = 5;
localparam ACQ_BIN_W = 6;
localparam ACQ_BINS_MAX = 32;
localparam ACQ_THR_W = 16;
localparam ACQ_TAG_W = 8;
localparam ACQ_REQ_DEPTH = 4;
localparam ACQ_REQ_AW = 2;
localparam ACQ_RES_DEPTH = 32;
localparam ACQ_RES_AW = 5;
localparam ACQ_USE_W = 3;
localparam ACQ_REG_AW = 12;
localparam ACQ_CYCLE_W = 32;
localparam ACQ_NC_BUFS = 3;
localparam ACQ_BUF_W = 2;

// Code table entry
localparam TB_MODE_BIT = 0;
localparam TB_G1_POLY_LSB = 1;
localparam TB_G2_POLY_LSB = 11;
localparam TB_G1_INIT_LSB = 21;
localparam TB_G2_INIT_LSB = 31;
localparam TB_G1_MASK_LSB = 41;
localparam TB_G2_MASK_LSB = 51;
localparam ACQ_TBL_W = 61;
localparam ACQ_LFSR_W = 10;

// Request entry
localparam RQ_IF_LSB = 0;
localparam RQ_RATE_LSB = 32;
localparam RQ_SH_LSB = 64;
localparam RQ_BIN_START_LSB = 68;
localparam RQ_BIN_STEP_LSB = 100;
localparam RQ_BINS_LSB = 132;
localparam RQ_CODES_LSB = 138;
localparam RQ_NONCOH_LSB = 170;
localparam RQ_THR_LSB = 174;
localparam RQ_FINE_BIT = 190;
localparam RQ_REUSE_BIT = 191;
localparam RQ_TAG_LSB = 192;
localparam ACQ_REQ_W = 200;
localparam ACQ_CFG_W = 68;

// Result entry, as stored
localparam RS_DETECT_BIT = 0;
localparam RS_FINE_BIT = 1;
localparam RS_ERA_LSB = 2;
localparam RS_CODE_LSB = 6;
localparam RS_BIN_LSB = 11;
localparam RS_TAG_LSB = 16;
localparam RS_TS_LSB = 24;
localparam RS_CHIP_LSB = 72;
localparam RS_FRAC_LSB = 82;
localparam RS_DOPP_LSB = 93;
localparam RS_PEAK_LSB = 125;
localparam RS_SECOND_LSB = 157;
localparam RS_TAU_LSB = 189;
localparam RS_EC_LSB = 200;
localparam RS_KF_LSB = 205;
localparam RS_EF_LSB = 213;
localparam ACQ_RES_W = 218;
localparam ACQ_FRAC_KEEP = 11;
localparam ACQ_FRAC_PAD = 21;

// Frame tag from issue to the non-coherent stage
localparam FT_FIRST_BIT = 0;
localparam FT_LAST_BIT = 1;
localparam FT_LAST_BIN_BIT = 2;
localparam FT_BIN_LSB = 3;
localparam FT_WORD_LSB = 8;
localparam FT_CODE_LSB = 40;
localparam ACQ_FT_W = 45;

// Forward output tag: kind and spectrum buffer, then the frame tag
localparam FW_CODE_BIT = 0;
localparam FW_BUF_BIT = 1;
localparam FW_TAG_LSB = 2;
localparam ACQ_FW_W = ACQ_FT_W + 2;
// Inverse output tag: frame tag and the code exponent
localparam IV_TAG_LSB = 0;
localparam IV_EC_LSB = ACQ_FT_W;
localparam ACQ_IV_W = ACQ_FT_W + ACQ_EXP_W;
localparam ACQ_TAG_DEPTH = 4;
localparam ACQ_TAG_AW = 2;

// Coarse result from the non-coherent stage
localparam CR_BIN_LSB = 0;
localparam CR_WORD_LSB = 5;
localparam CR_CODE_LSB = 37;
localparam CR_PEAK_LSB = 42;
localparam CR_SECOND_LSB = 74;
localparam CR_TAU_LSB = 106;
localparam CR_EC_LSB = 117;
localparam ACQ_CR_W = 122;

// Register offsets within the acquisition range
localparam [ACQ_REG_AW-1:0] ACQ_REG_IF = 12'h000;
localparam [ACQ_REG_AW-1:0] ACQ_REG_RATE = 12'h004;
localparam [ACQ_REG_AW-1:0] ACQ_REG_FE_SHIFT = 12'h008;
localparam [ACQ_REG_AW-1:0] ACQ_REG_BIN_START = 12'h00C;
localparam [ACQ_REG_AW-1:0] ACQ_REG_BIN_STEP = 12'h010;
localparam [ACQ_REG_AW-1:0] ACQ_REG_BIN_COUNT = 12'h014;
localparam [ACQ_REG_AW-1:0] ACQ_REG_CODES = 12'h018;
localparam [ACQ_REG_AW-1:0] ACQ_REG_NONCOH = 12'h01C;
localparam [ACQ_REG_AW-1:0] ACQ_REG_THRESHOLD = 12'h020;
localparam [ACQ_REG_AW-1:0] ACQ_REG_OPTIONS = 12'h024;
localparam [ACQ_REG_AW-1:0] ACQ_REG_PUSH = 12'h040;
localparam [ACQ_REG_AW-1:0] ACQ_REG_ABORT = 12'h044;
localparam [ACQ_REG_AW-1:0] ACQ_REG_SAT_CLEAR = 12'h048;
localparam [ACQ_REG_AW-1:0] ACQ_REG_STATUS = 12'h050;
localparam [ACQ_REG_AW-1:0] ACQ_REG_TAGS = 12'h054;
localparam [ACQ_REG_AW-1:0] ACQ_REG_CYCLES = 12'h058;
localparam [ACQ_REG_AW-1:0] ACQ_REG_RING_WAIT = 12'h05C;
localparam [ACQ_REG_AW-1:0] ACQ_REG_SNAP_TS_LO = 12'h060;
localparam [ACQ_REG_AW-1:0] ACQ_REG_SNAP_TS_HI = 12'h064;
localparam [ACQ_REG_AW-1:0] ACQ_REG_SNAP_START_LO = 12'h068;
localparam [ACQ_REG_AW-1:0] ACQ_REG_SNAP_START_HI = 12'h06C;
localparam [ACQ_REG_AW-1:0] ACQ_REG_SNAP_POWER = 12'h070;
localparam [ACQ_REG_AW-1:0] ACQ_REG_SNAP_INFO = 12'h074;
localparam [ACQ_REG_AW-1:0] ACQ_REG_RES_W0 = 12'h080;
localparam [ACQ_REG_AW-1:0] ACQ_REG_RES_W7 = 12'h09C;
localparam [ACQ_REG_AW-1:0] ACQ_REG_RES_POP = 12'h0A0;
localparam [ACQ_REG_AW-1:0] ACQ_REG_CORR_INDEX = 12'h0B0;
localparam [ACQ_REG_AW-1:0] ACQ_REG_CORR_DATA = 12'h0B4;
localparam [ACQ_REG_AW-1:0] ACQ_REG_CORR_INFO = 12'h0B8;
localparam [ACQ_REG_AW-1:0] ACQ_REG_TBL_BASE = 12'h200;
localparam ACQ_TBL_SEL_LSB = 9;
localparam ACQ_TBL_ENTRY_LSB = 4;
localparam ACQ_TBL_WORD_LSB = 2;

// Register reset values
localparam [31:0] ACQ_RATE_RESET = 32'h20C4_9BA6;
localparam [ACQ_SH_W-1:0] ACQ_SH_RESET = 4'd5;
localparam [31:0] ACQ_BIN_START_RESET = 32'hFF20_0000;
localparam [31:0] ACQ_BIN_STEP_RESET = 32'h0010_0000;
localparam [ACQ_BIN_W-1:0] ACQ_BINS_RESET = 6'd29;
localparam [ACQ_MS_W-1:0] ACQ_NONCOH_RESET = 4'd4;
localparam [ACQ_THR_W-1:0] ACQ_THR_RESET = 16'h01CD;

// ACQ_STATUS fields
localparam ST_BUSY_BIT = 0;
localparam ST_RING_VALID_BIT = 1;
localparam ST_RING_HELD_BIT = 2;
localparam ST_WAIT_RING_BIT = 3;
localparam ST_WAIT_QUEUE_BIT = 4;
localparam ST_ABORTED_BIT = 5;
localparam ST_SAT_BIT = 6;
localparam ST_REQ_LEVEL_LSB = 8;
localparam ST_RES_LEVEL_LSB = 16;

// Request control states
localparam ACQ_CTL_STATE_W = 3;
localparam [ACQ_CTL_STATE_W-1:0] ACQ_CTL_IDLE = 3'd0;
localparam [ACQ_CTL_STATE_W-1:0] ACQ_CTL_RING = 3'd1;
localparam [ACQ_CTL_STATE_W-1:0] ACQ_CTL_SNAP = 3'd2;
localparam [ACQ_CTL_STATE_W-1:0] ACQ_CTL_RUN = 3'd3;
localparam [ACQ_CTL_STATE_W-1:0] ACQ_CTL_DRAIN = 3'd4;
localparam [ACQ_CTL_STATE_W-1:0] ACQ_CTL_DONE = 3'd5;

// Frame kinds at the forward engine's input
localparam ACQ_KIND_W = 2;
localparam [ACQ_KIND_W-1:0] ACQ_KIND_CODE = 2'd0;
localparam [ACQ_KIND_W-1:0] ACQ_KIND_CORR = 2'd1;
localparam [ACQ_KIND_W-1:0] ACQ_KIND_FINE = 2'd2;

// Replica control states
localparam ACQ_REP_STATE_W = 2;
localparam [ACQ_REP_STATE_W-1:0] ACQ_REP_IDLE = 2'd0;
localparam [ACQ_REP_STATE_W-1:0] ACQ_REP_TABLE = 2'd1;
localparam [ACQ_REP_STATE_W-1:0] ACQ_REP_READY = 2'd2;
localparam [ACQ_REP_STATE_W-1:0] ACQ_REP_STREAM = 2'd3;

// Result stage states
localparam ACQ_RES_STATE_W = 3;
localparam [ACQ_RES_STATE_W-1:0] ACQ_RES_IDLE = 3'd0;
localparam [ACQ_RES_STATE_W-1:0] ACQ_RES_TABLE = 3'd1;
localparam [ACQ_RES_STATE_W-1:0] ACQ_RES_RATIO = 3'd2;
localparam [ACQ_RES_STATE_W-1:0] ACQ_RES_FINE = 3'd3;
localparam [ACQ_RES_STATE_W-1:0] ACQ_RES_PUSH = 3'd4;

// Fine stage states
localparam ACQ_FINE_STATE_W = 3;
localparam [ACQ_FINE_STATE_W-1:0] ACQ_FINE_IDLE = 3'd0;
localparam [ACQ_FINE_STATE_W-1:0] ACQ_FINE_STRIP = 3'd1;
localparam [ACQ_FINE_STATE_W-1:0] ACQ_FINE_READY = 3'd2;
localparam [ACQ_FINE_STATE_W-1:0] ACQ_FINE_FRAME = 3'd3;
localparam [ACQ_FINE_STATE_W-1:0] ACQ_FINE_PEAK = 3'd4;

// Register port states
localparam ACQ_REGS_STATE_W = 3;
localparam [ACQ_REGS_STATE_W-1:0] ACQ_REGS_IDLE = 3'd0;
localparam [ACQ_REGS_STATE_W-1:0] ACQ_REGS_TABLE = 3'd1;
localparam [ACQ_REGS_STATE_W-1:0] ACQ_REGS_MERGE = 3'd2;
localparam [ACQ_REGS_STATE_W-1:0] ACQ_REGS_CORR = 3'd3;
localparam [ACQ_REGS_STATE_W-1:0] ACQ_REGS_HEAD = 3'd4;
localparam [ACQ_REGS_STATE_W-1:0] ACQ_REGS_ACK = 3'd5;
localparam [ACQ_REGS_STATE_W-1:0] ACQ_REGS_CORR_WAIT = 3'd6;
