// Kapuas-BBP shared definitions

// Sizes
localparam KAP_CH_W = 6;
localparam KAP_MAX_CHANNELS = 64;
localparam KAP_COUNT_W = 48;
localparam KAP_ERA_W = 4;
localparam KAP_BLK_W = 64;
localparam KAP_LANES = 8;
localparam KAP_SAMPLE_W = 4;
localparam KAP_ACC_W = 24;
localparam KAP_CHIP_W = 10;
localparam KAP_LFSR_W = 10;
localparam KAP_GEN_W = 8;
localparam KAP_SEQ_W = 8;
localparam KAP_RUN_W = 8;
localparam KAP_EPOCH_CNT_W = 16;
localparam KAP_CYCLES_W = 16;
localparam KAP_LOOP_PARAM_W = 64;
localparam KAP_KIND_W = 3;

// Code lengths
localparam [KAP_CHIP_W-1:0] KAP_LEN_GOLD = 10'd1023;
localparam [KAP_CHIP_W-1:0] KAP_LEN_GLO = 10'd511;

// Code NCO increment limits
localparam [31:0] KAP_CODE_INC_MIN = 32'h0100_0000;
localparam [31:0] KAP_CODE_INC_LIMIT = 32'h2000_0000;

// Commit kinds
localparam [KAP_KIND_W-1:0] KAP_KIND_RECONF = 3'd0;
localparam [KAP_KIND_W-1:0] KAP_KIND_RETUNE = 3'd1;
localparam [KAP_KIND_W-1:0] KAP_KIND_START = 3'd2;
localparam [KAP_KIND_W-1:0] KAP_KIND_START_HO = 3'd3;
localparam [KAP_KIND_W-1:0] KAP_KIND_STOP = 3'd4;

// Correlator slots in flight: a channel number in any of these stages may not be
// decided on by the commit scheduler nor written by a loop update.
localparam KAP_INFLIGHT = 8;

// Shadow entry, written by the commit scheduler, read by the correlator
localparam SH_KIND_LSB = 0;
localparam SH_SEQ_LSB = 3;
localparam SH_MODE_BIT = 11;
localparam SH_G1_POLY_LSB = 12;
localparam SH_G2_POLY_LSB = 22;
localparam SH_G1_MASK_LSB = 32;
localparam SH_G2_MASK_LSB = 42;
localparam SH_NZ_G1_MASK_LSB = 52;
localparam SH_NZ_G2_MASK_LSB = 62;
localparam SH_G1_STATE_LSB = 72;
localparam SH_G2_STATE_LSB = 82;
localparam SH_WIN_LSB = 92;
localparam SH_NWIN_LSB = 96;
localparam SH_CHIP_LSB = 99;
localparam SH_FRAC_LSB = 109;
localparam SH_JUMP_BIT = 141;
localparam SH_CARR_FREQ_LSB = 142;
localparam SH_CODE_INC_LSB = 174;
localparam SH_LOOP_LSB = 206;
localparam SH_T_START_LSB = 270;
localparam SH_ERA_LSB = 318;
localparam SHADOW_W = 322;

// Dump, written by the correlator into the dump queue
localparam DP_CH_LSB = 0;
localparam DP_FIRST_BIT = 6;
localparam DP_PARTIAL_BIT = 7;
localparam DP_LOSS_BIT = 8;
localparam DP_STOP_BIT = 9;
localparam DP_GEN_LSB = 10;
localparam DP_SEQ_LSB = 18;
localparam DP_RUN_LSB = 26;
localparam DP_EPOCH_CNT_LSB = 34;
localparam DP_EPOCH_COUNT_LSB = 50;
localparam DP_CARR_CYCLES_LSB = 98;
localparam DP_CARR_FRAC_LSB = 114;
localparam DP_CARR_FREQ_LSB = 146;
localparam DP_CODE_INC_LSB = 178;
localparam DP_LOOP_LSB = 210;
localparam DP_P_I_LSB = 274;
localparam DP_P_Q_LSB = 298;
localparam DP_E_I_LSB = 322;
localparam DP_E_Q_LSB = 346;
localparam DP_L_I_LSB = 370;
localparam DP_L_Q_LSB = 394;
localparam DP_N_I_LSB = 418;
localparam DP_N_Q_LSB = 442;
localparam DUMP_W = 466;

// Loop update, written by the loop processor into the correlator's update slot
localparam LU_CARR_FREQ_LSB = 0;
localparam LU_CODE_INC_LSB = 32;
localparam LU_RUN_LSB = 64;
localparam LUPD_W = 72;

// Latch entry, written by the correlator into the host's latch results
localparam LT_SEQ_LSB = 0;
localparam LT_VALID_BIT = 8;
localparam LT_IDLE_BIT = 9;
localparam LT_PENDING_BIT = 10;
localparam LT_LOSS_BIT = 11;
localparam LT_WAITING_BIT = 12;
localparam LT_GEN_LSB = 16;
localparam LT_EPOCH_CNT_LSB = 32;
localparam LT_CHIP_LSB = 48;
localparam LT_CODE_FRAC_LSB = 64;
localparam LT_CARR_CYCLES_LSB = 96;
localparam LT_CARR_FRAC_LSB = 128;
localparam LATCH_W = 160;

// Measurement record: eight 64-bit beats, tlast on the last
localparam REC_BEATS = 8;
localparam [7:0] REC_TYPE_DUMP = 8'h01;
// beat 0
localparam R0_EPOCH_CNT_LSB = 0;
localparam R0_RUN_LSB = 16;
localparam R0_SEQ_LSB = 24;
localparam R0_GEN_LSB = 32;
localparam R0_NAV_BIT = 41;
localparam R0_NAV_VALID_BIT = 42;
localparam R0_BIT_SYNC_BIT = 43;
localparam R0_CODE_LOCK_BIT = 44;
localparam R0_CARR_LOCK_BIT = 45;
localparam R0_STOP_BIT = 46;
localparam R0_LOSS_BIT = 47;
localparam R0_PARTIAL_BIT = 48;
localparam R0_FIRST_BIT = 49;
localparam R0_CH_LSB = 50;
localparam R0_TYPE_LSB = 56;
// beat 1: [47:0] epoch sample count, [63:48] carrier cycles at the epoch
// beat 2: [31:0] carrier phase fraction at the epoch, [63:32] carrier frequency word in effect
// beat 3: [31:0] code increment in effect, [47:32] C/N0 in dB-Hz (unsigned Q8.8)
// beats 4 to 7: prompt, early, late, noise; I in [23:0], Q in [47:24]

// Interrupt bits
localparam IRQ_SAMPLE_OVERFLOW = 0;
localparam IRQ_DUMP_DROP = 1;
localparam IRQ_MEAS_DROP = 2;
localparam IRQ_LOOP_LATE = 3;
localparam IRQ_START_LATE = 4;
localparam IRQ_LATCH_DONE = 5;
localparam IRQ_LATCH_LATE = 6;
localparam IRQ_LOCK_CHANGE = 7;
localparam IRQ_ACQ_DONE = 8;
localparam IRQ_ACQ_RESULT = 9;
localparam IRQ_FFT_SAT = 10;
localparam IRQ_IMF_ENGAGE = 11;
localparam IRQ_IMF_RELEASE = 12;
localparam IRQ_IMF_BLANK_LIMIT = 13;
localparam IRQ_W = 14;

// Register map (byte addresses)
localparam KAP_ADDR_W = 16;
localparam [15:0] REG_ID = 16'h0000;
localparam [15:0] REG_BUILD = 16'h0004;
localparam [15:0] REG_STATUS = 16'h0008;
localparam [15:0] REG_SAMPLE_COUNT_LO = 16'h0010;
localparam [15:0] REG_SAMPLE_COUNT_HI = 16'h0014;
localparam [15:0] REG_SAMPLE_DROPS = 16'h0018;
localparam [15:0] REG_DUMP_DROPS = 16'h001C;
localparam [15:0] REG_MEAS_DROPS = 16'h0020;
localparam [15:0] REG_MEAS_LEVEL = 16'h0024;
localparam [15:0] REG_IRQ_STATUS = 16'h0030;
localparam [15:0] REG_IRQ_ENABLE = 16'h0034;
localparam [15:0] REG_STG_CODE_MODE = 16'h0100;
localparam [15:0] REG_STG_POLY = 16'h0104;
localparam [15:0] REG_STG_INIT = 16'h0108;
localparam [15:0] REG_STG_MASK = 16'h010C;
localparam [15:0] REG_STG_NZ_MASK = 16'h0110;
localparam [15:0] REG_STG_CARR_IF = 16'h0114;
localparam [15:0] REG_STG_CARR_DOPP = 16'h0118;
localparam [15:0] REG_STG_CODE_RATE = 16'h011C;
localparam [15:0] REG_STG_CODE_RATIO = 16'h0120;
localparam [15:0] REG_STG_CODE_CHIP = 16'h0124;
localparam [15:0] REG_STG_CODE_FRAC = 16'h0128;
localparam [15:0] REG_STG_LOOP0 = 16'h012C;
localparam [15:0] REG_STG_LOOP1 = 16'h0130;
localparam [15:0] REG_STG_T_START_LO = 16'h0134;
localparam [15:0] REG_STG_T_START_HI = 16'h0138;
localparam [15:0] REG_STG_HO_CHIP = 16'h013C;
localparam [15:0] REG_STG_HO_FRAC = 16'h0140;
localparam [15:0] REG_STG_HO_TS_LO = 16'h0144;
localparam [15:0] REG_STG_HO_TS_HI = 16'h0148;
localparam [15:0] REG_STG_HO_ERA = 16'h014C;
localparam [15:0] REG_COMMIT = 16'h0150;
localparam [15:0] REG_LATCH_T_LO = 16'h0180;
localparam [15:0] REG_LATCH_T_HI = 16'h0184;
localparam [15:0] REG_LATCH_ARM = 16'h0188;
localparam [15:0] REG_LATCH_STATUS = 16'h018C;
localparam [15:0] REG_CH_STATUS_BASE = 16'h1000;
localparam [15:0] REG_LATCH_RES_BASE = 16'h2000;
localparam LATCH_RES_STRIDE_LOG2 = 5;
localparam [15:0] REG_ACQ_BASE = 16'h3000;
localparam [15:0] REG_ACQ_END = 16'h3FFF;
localparam [15:0] REG_IMF_BASE = 16'h4000;
localparam [15:0] REG_IMF_END = 16'h40FF;

localparam [31:0] KAP_ID_VALUE = 32'h4B41_5042;
localparam [15:0] KAP_VERSION = 16'h0100;

// STG_CODE_CHIP fields
localparam STG_JUMP_BIT = 31;
// COMMIT fields
localparam COMMIT_CH_LSB = 0;
localparam COMMIT_KIND_LSB = 8;
// CH_STATUS fields
localparam CS_ACTIVE_BIT = 0;
localparam CS_PENDING_BIT = 1;
localparam CS_KIND_LSB = 2;
localparam CS_LOSS_BIT = 5;
localparam CS_CARR_LOCK_BIT = 8;
localparam CS_CODE_LOCK_BIT = 9;
localparam CS_BIT_SYNC_BIT = 10;
localparam CS_SEQ_LSB = 16;
// LATCH_STATUS fields
localparam LS_SEQ_LSB = 0;
localparam LS_ARMED_BIT = 8;
localparam LS_DONE_BIT = 9;
localparam LS_LATE_BIT = 10;

// AXI responses
localparam [1:0] AXI_OKAY = 2'b00;
localparam [1:0] AXI_SLVERR = 2'b10;

// Staged configuration, passed from the host to the commit scheduler with a COMMIT
localparam ST_MODE_BIT = 0;
localparam ST_G1_POLY_LSB = 1;
localparam ST_G2_POLY_LSB = 11;
localparam ST_G1_INIT_LSB = 21;
localparam ST_G2_INIT_LSB = 31;
localparam ST_G1_MASK_LSB = 41;
localparam ST_G2_MASK_LSB = 51;
localparam ST_NZ_G1_MASK_LSB = 61;
localparam ST_NZ_G2_MASK_LSB = 71;
localparam ST_CARR_IF_LSB = 81;
localparam ST_CARR_DOPP_LSB = 113;
localparam ST_CODE_RATE_LSB = 145;
localparam ST_CODE_RATIO_LSB = 177;
localparam ST_CHIP_LSB = 209;
localparam ST_JUMP_BIT = 219;
localparam ST_FRAC_LSB = 220;
localparam ST_LOOP_LSB = 252;
localparam ST_T_START_LSB = 316;
localparam ST_HO_CHIP_LSB = 364;
localparam ST_HO_FRAC_LSB = 374;
localparam ST_HO_TS_LSB = 406;
localparam ST_HO_ERA_LSB = 454;
localparam STG_W = 458;

// Channel status word returned by the scheduler for CH_STATUS reads
localparam SS_PENDING_BIT = 0;
localparam SS_KIND_LSB = 1;
localparam SS_CARR_LOCK_BIT = 4;
localparam SS_CODE_LOCK_BIT = 5;
localparam SS_BIT_SYNC_BIT = 6;
localparam SS_SEQ_LSB = 8;
localparam CHSTAT_W = 16;
