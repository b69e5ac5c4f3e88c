// Sample port sizes and FIFO entry fields

localparam SP_SAMPLE_W = 4;
localparam SP_LANES = 8;
localparam SP_LANE_W = 3;
localparam SP_PAIR_W = 2 * SP_SAMPLE_W;
localparam [SP_LANE_W-1:0] SP_LAST_LANE = {SP_LANE_W{1'b1}};
localparam SP_BLK_W = SP_LANES * SP_PAIR_W;
localparam SP_COUNT_W = 48;
localparam SP_ERA_W = 4;
localparam SP_DROP_W = 16;
localparam SP_DROP_TOTAL_W = 32;

// Count step of one block with its drop count: (drop + 1) * 8
localparam SP_STEP_W = SP_DROP_W + 1 + SP_LANE_W;

// Tag counts in stage 1: a low part as wide as a step, the rest above it
localparam SP_COUNT_LOW_W = SP_STEP_W;
localparam SP_COUNT_HIGH_W = SP_COUNT_W - SP_COUNT_LOW_W;

// Sample FIFO
localparam SP_FIFO_DEPTH = 8;
localparam SP_FIFO_ADDR_W = 3;

// FIFO entry: block in the low bits, drop count above it
localparam SP_ENTRY_BLK_LSB = 0;
localparam SP_ENTRY_DROP_LSB = SP_BLK_W;
localparam SP_ENTRY_W = SP_BLK_W + SP_DROP_W;

// A saturated drop count marks a gap of unknown length. The sample side
// resets its drop counter to this value, so the first block after any reset
// carries it.
localparam [SP_DROP_W-1:0] SP_DROP_UNKNOWN = {SP_DROP_W{1'b1}};
