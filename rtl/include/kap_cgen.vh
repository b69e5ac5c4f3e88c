// Code generator definitions

// Register and window sizes
localparam KAP_CGEN_REG_W = 10;
localparam KAP_CGEN_CHIP_W = 10;
localparam KAP_CGEN_WIN_W = 4;
localparam KAP_CGEN_NWIN_W = 3;

// Code modes
localparam KAP_CGEN_MODE_GOLD = 1'b0;
localparam KAP_CGEN_MODE_GLONASS = 1'b1;

// Code lengths, and the last chip index
localparam [KAP_CGEN_CHIP_W-1:0] KAP_CGEN_LEN_GOLD = 10'd1023;
localparam [KAP_CGEN_CHIP_W-1:0] KAP_CGEN_LEN_GLONASS = 10'd511;
localparam [KAP_CGEN_CHIP_W-1:0] KAP_CGEN_LAST_GOLD = 10'd1022;
localparam [KAP_CGEN_CHIP_W-1:0] KAP_CGEN_LAST_GLONASS = 10'd510;

// Seek engine
localparam KAP_CGEN_JUMP_STEPS = 8;
localparam KAP_CGEN_JUMP_W = 3;
localparam KAP_CGEN_JUMPS_W = KAP_CGEN_CHIP_W - KAP_CGEN_JUMP_W;
localparam KAP_CGEN_MATRIX_W = KAP_CGEN_REG_W * KAP_CGEN_REG_W;
localparam KAP_CGEN_COUNT_W = 3;
localparam [KAP_CGEN_COUNT_W-1:0] KAP_CGEN_SETUP_LAST = 3'd7;
localparam [KAP_CGEN_COUNT_W-1:0] KAP_CGEN_WINDOW_LAST = 3'd3;

// Start to done, in cycles, for the farthest chip (127 jumps). The budget is 160.
localparam KAP_CGEN_SEEK_LATENCY_MAX = 140;

// Seek states
localparam KAP_CGEN_SEEK_STATE_W = 2;
localparam [KAP_CGEN_SEEK_STATE_W-1:0] KAP_CGEN_SEEK_IDLE = 2'd0;
localparam [KAP_CGEN_SEEK_STATE_W-1:0] KAP_CGEN_SEEK_SETUP = 2'd1;
localparam [KAP_CGEN_SEEK_STATE_W-1:0] KAP_CGEN_SEEK_JUMP = 2'd2;
localparam [KAP_CGEN_SEEK_STATE_W-1:0] KAP_CGEN_SEEK_WINDOW = 2'd3;

// Acquisition replica, 2,048 samples per code period
localparam KAP_CGEN_SAMPLE_W = 11;
localparam KAP_CGEN_PRODUCT_W = KAP_CGEN_SAMPLE_W + KAP_CGEN_CHIP_W;
localparam KAP_CGEN_REP_WIN_W = 3;

// Replica states
localparam KAP_CGEN_REP_STATE_W = 3;
localparam [KAP_CGEN_REP_STATE_W-1:0] KAP_CGEN_REP_IDLE = 3'd0;
localparam [KAP_CGEN_REP_STATE_W-1:0] KAP_CGEN_REP_PRODUCT = 3'd1;
localparam [KAP_CGEN_REP_STATE_W-1:0] KAP_CGEN_REP_REQUEST = 3'd2;
localparam [KAP_CGEN_REP_STATE_W-1:0] KAP_CGEN_REP_WAIT = 3'd3;
localparam [KAP_CGEN_REP_STATE_W-1:0] KAP_CGEN_REP_RUN = 3'd4;
