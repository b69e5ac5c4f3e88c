// Host unit definitions

// Register port
localparam HOST_DATA_W = 32;
localparam HOST_STRB_W = 4;
localparam HOST_RESP_W = 2;
localparam HOST_ACQ_ADDR_W = 12;
localparam [HOST_STRB_W-1:0] HOST_STRB_FULL = 4'hF;

// Address decode: the page in [15:12], then the fields of each page
localparam HOST_PAGE_LSB = 12;
localparam HOST_PAGE_W = 4;
localparam [HOST_PAGE_W-1:0] HOST_PAGE_CH_STATUS = 4'h1;
localparam [HOST_PAGE_W-1:0] HOST_PAGE_LATCH = 4'h2;
localparam [HOST_PAGE_W-1:0] HOST_PAGE_ACQ = 4'h3;
localparam [HOST_PAGE_W-1:0] HOST_PAGE_IMF = 4'h4;
localparam HOST_WORD_LSB = 2;
localparam HOST_CS_CH_LSB = 2;
localparam HOST_CS_TOP_LSB = 8;
localparam HOST_CS_TOP_W = 4;
localparam HOST_LR_WORD_LSB = 2;
localparam HOST_LR_WORD_W = 3;
localparam HOST_LR_CH_LSB = 5;
localparam HOST_LR_TOP_BIT = 11;
localparam HOST_LATCH_WORDS = 5;
localparam HOST_PAGE_OFFSET_W = 12;
localparam HOST_IMF_TOP_LSB = 8;
localparam HOST_IMF_TOP_W = 4;
localparam HOST_IMF_STAT_WORD_LSB = 2;
localparam HOST_IMF_STAT_WORD_W = 4;

// Interference mitigation registers: defined bits of each configuration
// register, and the register fields that need a range check
localparam [HOST_DATA_W-1:0] HOST_IMF_MASK_CTRL = 32'h8000_1F7F;
localparam [HOST_DATA_W-1:0] HOST_IMF_MASK_BLANK = 32'hFF0F_1F1F;
localparam [HOST_DATA_W-1:0] HOST_IMF_MASK_BLANK_THR = 32'h003F_0FFF;
localparam [HOST_DATA_W-1:0] HOST_IMF_MASK_BLANK_LIMIT = 32'h0000_00FF;
localparam [HOST_DATA_W-1:0] HOST_IMF_MASK_N_CFG = 32'hFFFF_0FFF;
localparam [HOST_DATA_W-1:0] HOST_IMF_MASK_N_Z = 32'hFFFF_FFFF;
localparam [HOST_DATA_W-1:0] HOST_IMF_MASK_GAIN = 32'h00FF_FF3F;
localparam HOST_IMF_APPLY_BUSY_BIT = 4;

// BUILD and STATUS fields
localparam BUILD_HAS_GLONASS_BIT = 0;
localparam BUILD_HAS_FINE_FREQ_BIT = 1;
localparam BUILD_CHANNELS_LSB = 8;
localparam BUILD_VERSION_LSB = 16;
localparam STATUS_ERA_LSB = 0;

// Staging, high word and channel status fields
localparam STG_G1_LSB = 0;
localparam STG_G2_LSB = 16;
localparam STG_CHIP_LSB = 0;
localparam HOST_HI_W = 16;
localparam CH_STATUS_SEQ_W = 8;

// Interrupt status and enable
localparam [IRQ_W-1:0] HOST_IRQ_NONE = {IRQ_W{1'b0}};

// Counters
localparam HOST_COUNT_W = 32;

// Measurement FIFO. A record is taken only if all its beats fit, so the
// level never passes the depth. The output stage holds the head beat and two
// spares, enough to stream a beat per cycle without tready reaching the RAM
// read enable.
localparam HOST_MEAS_DEPTH = 512;
localparam HOST_MEAS_ADDR_W = 9;
localparam HOST_MEAS_LEVEL_W = 10;
localparam HOST_MEAS_BEAT_W = 64;
localparam [HOST_MEAS_LEVEL_W-1:0] HOST_MEAS_FIT_MAX = HOST_MEAS_DEPTH - REC_BEATS;
localparam HOST_OUT_SLOTS = 3;
localparam HOST_OUT_CNT_W = 2;

// Acquisition port owners
localparam HOST_ACQ_OWNER_WRITE = 1'b0;
localparam HOST_ACQ_OWNER_READ = 1'b1;

// Read kinds, decided in the first read stage
localparam HOST_RD_KIND_W = 2;
localparam [HOST_RD_KIND_W-1:0] HOST_RD_REG = 2'd0;
localparam [HOST_RD_KIND_W-1:0] HOST_RD_CH_STATUS = 2'd1;
localparam [HOST_RD_KIND_W-1:0] HOST_RD_LATCH = 2'd2;
localparam [HOST_RD_KIND_W-1:0] HOST_RD_ERR = 2'd3;
