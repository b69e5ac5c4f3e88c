// Correlator bank definitions

// Pipeline stages, counted from the slot issue (stage 0). The last write of a
// channel's own state lands in stage 9, so a pass is never shorter than this.
localparam CORR_PIPE_DEPTH = 10;
localparam CORR_INFLIGHT_STAGES = 4;
localparam CORR_SLOT_W = 7;
localparam CORR_LANE_W = 4;
localparam [CORR_LANE_W-1:0] CORR_NO_LANE = 4'd8;
localparam CORR_POINTS = KAP_LANES + 1;

// Lane arithmetic
localparam CORR_PHASE_W = 34;
localparam CORR_THETA_W = KAP_COUNT_W;
localparam CORR_FRAC_W = 32;
localparam CORR_WORD_W = 32;
localparam CORR_TRIG_W = 5;
localparam CORR_TRIG_INDEX_W = 6;
localparam CORR_TRIG_INDEX_LSB = 26;
localparam CORR_PRODUCT_W = 9;
localparam CORR_WIPE_W = 10;
localparam CORR_PAIR_W = 11;
localparam CORR_TREE_W = 13;
localparam CORR_RAW_W = KAP_ACC_W + 1;

// Parts of the phase sums in stages 1 and 3 (kap_corr_step). The
// carries between the parts are added in the stage after.
localparam CORR_STEP_LOW_W = 16;
localparam CORR_STEP_MID_W = 16;
localparam CORR_PHASE_HIGH_W = CORR_PHASE_W - CORR_STEP_LOW_W - CORR_STEP_MID_W;
localparam CORR_THETA_HIGH_W = CORR_THETA_W - CORR_STEP_LOW_W - CORR_STEP_MID_W;

// Operand picks of a lane step (kap_corr_step). The first term is the step
// shifted left by the index of its one-hot pick, the second the step, twice
// the step or its complement, and the carry completes a complement.
localparam CORR_PICK_FIRST_LSB = 0;
localparam CORR_PICK_SECOND_LSB = 4;
localparam CORR_PICK_NOT_BIT = 6;
localparam CORR_PICK_CARRY_BIT = 7;
localparam CORR_PICK_W = 8;

// Accumulator word: eight sums in the order of the dump fields, prompt, early,
// late and noise, I before Q. Sum s takes replica chip s / 2.
localparam CORR_SUMS = 8;
localparam CORR_SUMS_W = CORR_SUMS * KAP_ACC_W;

// Replica chips of a lane
localparam CORR_CHIP_P = 0;
localparam CORR_CHIP_E = 1;
localparam CORR_CHIP_L = 2;
localparam CORR_CHIP_N = 3;
localparam CORR_CHIPS = 4;

// Channel word. The code block [CW_CODE_W-1:0] has the layout of shadow bits
// [SH_NWIN_LSB+2:SH_MODE_BIT], so a landing copies it whole.
localparam CW_MODE_BIT = 0;
localparam CW_G1_POLY_LSB = 1;
localparam CW_G2_POLY_LSB = 11;
localparam CW_G1_MASK_LSB = 21;
localparam CW_G2_MASK_LSB = 31;
localparam CW_NZ_G1_MASK_LSB = 41;
localparam CW_NZ_G2_MASK_LSB = 51;
localparam CW_G1_STATE_LSB = 61;
localparam CW_G2_STATE_LSB = 71;
localparam CW_WIN_LSB = 81;
localparam CW_NWIN_LSB = 85;
localparam CW_CODE_W = 88;
localparam CW_CHIP_LSB = 88;
localparam CW_FRAC_LSB = 98;
localparam CW_INC_LSB = 130;
localparam CW_FREQ_LSB = 162;
localparam CW_THETA_LSB = 194;
localparam CW_LOOP_LSB = 242;
localparam CW_GEN_LSB = 306;
localparam CW_RUN_LSB = 314;
localparam CW_SEQ_LSB = 322;
localparam CW_EPOCH_CNT_LSB = 330;
localparam CW_PARTIAL_BIT = 346;
localparam CW_W = 347;
