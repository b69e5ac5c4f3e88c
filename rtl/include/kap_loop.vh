// Loop processor definitions

// Commit arithmetic: shift-add accumulator and its chunked carry resolve
localparam KAP_LOOP_ACC_W = 78;
localparam KAP_LOOP_CPA_W = 26;
localparam KAP_LOOP_CPA_CHUNKS = 3;
localparam KAP_LOOP_MPLIER_W = 32;
localparam KAP_LOOP_ELAPSED_W = 48;
localparam KAP_LOOP_CHUNK_W = 16;
localparam KAP_LOOP_CODE_PHASE_W = 42;

// Radix-4 steps: 32 ratio bits for the code increment, 29 increment bits for
// the handoff
localparam KAP_LOOP_INC_STEPS = 16;
localparam KAP_LOOP_HO_STEPS = 15;
localparam KAP_LOOP_STEP_W = 5;

// Chip reduction modulo 2^n - 1, one n-bit chunk of the 46-bit chip count a
// cycle
localparam KAP_LOOP_CHIP_COUNT_W = 46;
localparam KAP_LOOP_FOLD_STEPS = 6;
localparam [KAP_CHIP_W-1:0] KAP_LOOP_LAST_GOLD = 10'd1022;
localparam [KAP_CHIP_W-1:0] KAP_LOOP_LAST_GLO = 10'd510;

// Derived code increment field of the resolved sum: bits [61+] must be zero
// and bits [60:56] not all zero for 0x0100_0000 <= inc < 0x2000_0000
localparam KAP_LOOP_INC_LSB = 32;
localparam KAP_LOOP_INC_W = 29;
localparam KAP_LOOP_INC_MIN_LSB = 56;

// Commit latency budget, host_commit_valid to loop_commit_done, for a start
// with handoff (the longest path), with the seek at its budget and one full
// in-flight window of the channel to wait out
localparam KAP_LOOP_SEEK_BUDGET = 160;
localparam KAP_LOOP_COMMIT_CYCLES_MAX = 1 + KAP_LOOP_INC_STEPS + KAP_LOOP_CPA_CHUNKS + 1 +
    KAP_LOOP_HO_STEPS + KAP_LOOP_CPA_CHUNKS + KAP_LOOP_FOLD_STEPS + 1 +
    KAP_LOOP_SEEK_BUDGET + 1 + KAP_INFLIGHT + 1;
localparam KAP_LOOP_COMMIT_CYCLES_LIMIT = 250;

// Scheduler states
localparam KAP_LOOP_SCHED_STATE_W = 4;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_IDLE = 4'd0;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_PRODUCT = 4'd1;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_INC_SUM = 4'd2;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_CHECK = 4'd3;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_PROPAGATE = 4'd4;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_PHASE_SUM = 4'd5;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_FOLD = 4'd6;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_WRAP = 4'd7;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_SEEK = 4'd8;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_SEEK_WAIT = 4'd9;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_DECIDE = 4'd10;
localparam [KAP_LOOP_SCHED_STATE_W-1:0] KAP_LOOP_SCHED_REFUSE = 4'd11;

// Dump queue
localparam KAP_LOOP_DQ_DEPTH = 128;
localparam KAP_LOOP_DQ_ADDR_W = 7;

// Record writer
localparam KAP_LOOP_BEAT_W = 3;
localparam KAP_LOOP_CN0_W = 16;

// Loop parameter fields
localparam LP_PLL_K1_LSB = 0;
localparam LP_PLL_K2_LSB = 5;
localparam LP_FLL_KF_LSB = 10;
localparam LP_SHIFT_W = 5;
localparam LP_DLL_KD_LSB = 15;
localparam LP_DLL_KD_W = 4;
localparam LP_EST_LOG_LSB = 19;
localparam LP_EST_LOG_W = 3;
localparam LP_CARR_ON_LSB = 22;
localparam LP_CARR_OFF_LSB = 26;
localparam LP_CARR_THR_W = 4;
localparam LP_PLD_LOG_LSB = 30;
localparam LP_PLD_LOG_W = 2;
localparam LP_AID_RATIO_LSB = 32;
localparam LP_AID_RATIO_W = 16;
localparam LP_CODE_ON_LSB = 48;
localparam LP_CODE_ON_W = 6;
localparam LP_BIT_LEN_BIT = 54;
localparam LP_BS_K_LSB = 55;
localparam LP_BS_K_W = 4;
localparam LP_FLL_WIDE_BIT = 59;

// Loop arithmetic widths
localparam KAP_LOOP_SUM_W = 24;
localparam KAP_LOOP_RED_W = 16;
localparam KAP_LOOP_MUL_W = 18;
localparam KAP_LOOP_MUL_LOW_W = 9;
localparam KAP_LOOP_PART_W = 2 * KAP_LOOP_MUL_W - KAP_LOOP_MUL_LOW_W;
localparam KAP_LOOP_PROD_W = 36;
localparam KAP_LOOP_ANGLE_W = 16;
localparam KAP_LOOP_CORDIC_W = 36;
localparam KAP_LOOP_CORDIC_STEPS = 14;
localparam KAP_LOOP_MAG_W = 26;
localparam KAP_LOOP_DIV_W = 40;
localparam KAP_LOOP_DIV_LOW_W = 21;
localparam KAP_LOOP_QUOT_W = 16;
localparam KAP_LOOP_LOG_IN_W = 39;
localparam KAP_LOOP_LOG_W = 16;
localparam KAP_LOOP_NU_W = 48;
localparam KAP_LOOP_NU_HALF_W = 24;
localparam KAP_LOOP_NU_FRAC_W = 16;
localparam KAP_LOOP_AID_W = 18;
localparam KAP_LOOP_HIST_BINS = 20;
localparam KAP_LOOP_HIST_W = 4;
localparam KAP_LOOP_BIT_PHASE_W = 5;
localparam KAP_LOOP_COUNT_W = 8;
localparam KAP_LOOP_ACC_SUM_W = 39;
localparam KAP_LOOP_DACC_W = 40;
localparam KAP_LOOP_GROUP_W = 31;
localparam KAP_LOOP_NAV_W = 29;
localparam KAP_LOOP_STEP_CNT_W = 4;

// C/N0: 10 log10(2) in Q0.10 of log2 units, and 30 dB for the 1 ms period, both for Q8.8
localparam [9:0] KAP_LOOP_DB_PER_LOG2 = 10'd771;
localparam [KAP_LOOP_CN0_W-1:0] KAP_LOOP_CN0_OFFSET = 16'd7680;
localparam KAP_LOOP_CARR_THR_SHIFT = 12;
localparam [KAP_LOOP_BIT_PHASE_W-1:0] KAP_LOOP_BIT_LONG = 5'd20;
localparam [KAP_LOOP_BIT_PHASE_W-1:0] KAP_LOOP_BIT_SHORT = 5'd10;
localparam [KAP_LOOP_HIST_W-1:0] KAP_LOOP_HIST_MAX = 4'd15;

// Loop state word
localparam LS_RUN_LSB = 0;
localparam LS_EPOCH_LSB = LS_RUN_LSB + KAP_RUN_W;
localparam LS_F0_LSB = LS_EPOCH_LSB + KAP_EPOCH_CNT_W;
localparam LS_INC0_LSB = LS_F0_LSB + 32;
localparam LS_NU_LSB = LS_INC0_LSB + 32;
localparam LS_PREV_I_LSB = LS_NU_LSB + KAP_LOOP_NU_W;
localparam LS_PREV_Q_LSB = LS_PREV_I_LSB + KAP_LOOP_RED_W;
localparam LS_PREV_OK_BIT = LS_PREV_Q_LSB + KAP_LOOP_RED_W;
localparam LS_COUNT_LSB = LS_PREV_OK_BIT + 1;
localparam LS_P_ACC_LSB = LS_COUNT_LSB + KAP_LOOP_COUNT_W;
localparam LS_N_ACC_LSB = LS_P_ACC_LSB + KAP_LOOP_ACC_SUM_W;
localparam LS_GI_LSB = LS_N_ACC_LSB + KAP_LOOP_ACC_SUM_W;
localparam LS_GQ_LSB = LS_GI_LSB + KAP_LOOP_GROUP_W;
localparam LS_D_ACC_LSB = LS_GQ_LSB + KAP_LOOP_GROUP_W;
localparam LS_C_ACC_LSB = LS_D_ACC_LSB + KAP_LOOP_DACC_W;
localparam LS_CN0_LSB = LS_C_ACC_LSB + KAP_LOOP_ACC_SUM_W;
localparam LS_HIST_LSB = LS_CN0_LSB + KAP_LOOP_CN0_W;
localparam LS_PHASE_LSB = LS_HIST_LSB + KAP_LOOP_HIST_BINS * KAP_LOOP_HIST_W;
localparam LS_BIT_START_LSB = LS_PHASE_LSB + KAP_LOOP_BIT_PHASE_W;
localparam LS_NAV_ACC_LSB = LS_BIT_START_LSB + KAP_LOOP_BIT_PHASE_W;
localparam LOOP_STATE_W = LS_NAV_ACC_LSB + KAP_LOOP_NAV_W;

// Loop processor states
localparam KAP_LOOP_PROC_STATE_W = 4;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_IDLE = 4'd0;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_FETCH = 4'd1;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_LOAD = 4'd2;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_POWER = 4'd3;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_EST = 4'd4;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_PLL = 4'd5;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_FLL = 4'd6;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_EARLY = 4'd7;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_LATE = 4'd8;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_DLL = 4'd9;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_BITSYNC = 4'd10;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_CARRIER = 4'd11;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_CODE = 4'd12;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_UPDATE = 4'd13;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_WRITE = 4'd14;
localparam [KAP_LOOP_PROC_STATE_W-1:0] KAP_LOOP_PROC_RECORD = 4'd15;

// Cycles a dump may take, record included
localparam KAP_LOOP_DUMP_CYCLES_MAX = 300;
