// Interference mitigation sizes, register fields and bundle layouts

// Pipeline
localparam IMF_SAMPLE_W = 4;
localparam IMF_DELAY = 16;
localparam IMF_LATENCY = IMF_DELAY + 3;
localparam IMF_HIST_W = 16;

// Chain words: 12-bit parts with four fractional bits
localparam IMF_X_W = 12;
localparam IMF_X_FRAC = 4;
localparam IMF_Y_W = 22;
localparam IMF_Z_W = 16;
localparam IMF_Z_FRAC = 14;
localparam IMF_ZA_W = 24;
localparam IMF_ZA_FRAC = 22;
localparam IMF_POW_SUM_W = 40;
localparam IMF_POW_W = 24;
localparam IMF_PEXP_W = 5;
localparam [IMF_PEXP_W-1:0] IMF_PEXP_INIT = 5'd15;

// Blanker
localparam IMF_MAG_W = 5;
localparam IMF_THR_W = 12;
localparam [IMF_THR_W-1:0] IMF_THR_MAX = 12'hFFF;
localparam IMF_CLIP_SUM_W = IMF_THR_W + 16;
localparam IMF_BCOUNT_W = 17;
localparam IMF_TOTAL_W = 32;

// Gain
localparam IMF_G_W = 6;
localparam [IMF_G_W-1:0] IMF_G_UNITY = 6'd32;
localparam IMF_A_SUM_W = 21;
localparam IMF_A16_W = 16;

// Windows
localparam IMF_WIN_W = 5;
localparam IMF_WIN_MIN = 6;
localparam IMF_WIN_MAX = 16;
localparam IMF_WCOUNT_W = 32;
localparam IMF_SKIP_W = 8;
localparam IMF_SEQ_W = 4;

// Stage modes
localparam IMF_MODE_W = 2;
localparam [IMF_MODE_W-1:0] IMF_MODE_OFF = 2'd0;
localparam [IMF_MODE_W-1:0] IMF_MODE_MONITOR = 2'd1;
localparam [IMF_MODE_W-1:0] IMF_MODE_AUTO = 2'd2;
localparam [IMF_MODE_W-1:0] IMF_MODE_FORCED = 2'd3;

// Register offsets in the IMF page (byte address [7:0])
localparam IMF_REG_W = 32;
localparam [7:0] IMF_ADDR_CTRL = 8'h00;
localparam [7:0] IMF_ADDR_BLANK = 8'h04;
localparam [7:0] IMF_ADDR_BLANK_THR = 8'h08;
localparam [7:0] IMF_ADDR_BLANK_LIMIT = 8'h0C;
localparam [7:0] IMF_ADDR_N1_CFG = 8'h10;
localparam [7:0] IMF_ADDR_N1_Z = 8'h14;
localparam [7:0] IMF_ADDR_N2_CFG = 8'h18;
localparam [7:0] IMF_ADDR_N2_Z = 8'h1C;
localparam [7:0] IMF_ADDR_GAIN = 8'h20;
localparam [7:0] IMF_ADDR_APPLY = 8'h30;
localparam [7:0] IMF_ADDR_APPLY_STATUS = 8'h34;
localparam [7:0] IMF_ADDR_STAT_WINDOW = 8'h40;
localparam [7:0] IMF_ADDR_STAT_APPLY = 8'h44;
localparam [7:0] IMF_ADDR_STAT_APPLY_COUNT = 8'h48;
localparam [7:0] IMF_ADDR_STAT_N1_Z = 8'h4C;
localparam [7:0] IMF_ADDR_STAT_N1_PIN = 8'h50;
localparam [7:0] IMF_ADDR_STAT_N1_POUT = 8'h54;
localparam [7:0] IMF_ADDR_STAT_N2_Z = 8'h58;
localparam [7:0] IMF_ADDR_STAT_N2_PIN = 8'h5C;
localparam [7:0] IMF_ADDR_STAT_N2_POUT = 8'h60;
localparam [7:0] IMF_ADDR_STAT_GAIN = 8'h64;
localparam [7:0] IMF_ADDR_STAT_THR = 8'h68;
localparam [7:0] IMF_ADDR_STAT_BLANKED = 8'h6C;
localparam [7:0] IMF_ADDR_STAT_PULSES = 8'h70;
localparam [7:0] IMF_ADDR_STAT_BLANKED_TOTAL = 8'h74;
localparam [7:0] IMF_ADDR_STAT_PULSES_TOTAL = 8'h78;
localparam [7:0] IMF_ADDR_STAT_FLAGS = 8'h7C;

// Register reset values
localparam [IMF_REG_W-1:0] IMF_RESET_CTRL = 32'h0000_0A00;
localparam [IMF_REG_W-1:0] IMF_RESET_BLANK = 32'h1004_0408;
localparam [IMF_REG_W-1:0] IMF_RESET_BLANK_THR = 32'h0018_0100;
localparam [IMF_REG_W-1:0] IMF_RESET_BLANK_LIMIT = 32'h0000_0020;
localparam [IMF_REG_W-1:0] IMF_RESET_N_CFG = 32'h1830_0426;
localparam [IMF_REG_W-1:0] IMF_RESET_N_Z = 32'h0000_4000;
localparam [IMF_REG_W-1:0] IMF_RESET_GAIN = 32'h0050_3820;

// IMF_CTRL fields
localparam IMF_CTRL_BLANK_EN_BIT = 0;
localparam IMF_CTRL_BLANK_ADAPT_BIT = 1;
localparam IMF_CTRL_MODE1_LSB = 2;
localparam IMF_CTRL_MODE2_LSB = 4;
localparam IMF_CTRL_GAIN_AUTO_BIT = 6;
localparam IMF_CTRL_WIN_LSB = 8;
localparam IMF_CTRL_CLEAR_FLAGS_BIT = 31;

// IMF_BLANK fields
localparam IMF_BLANK_W_LSB = 0;
localparam IMF_BLANK_N_LSB = 8;
localparam IMF_BLANK_PRE_LSB = 16;
localparam IMF_BLANK_POST_LSB = 24;
localparam IMF_BLANK_WN_W = 5;
localparam IMF_BLANK_PRE_W = 4;
localparam IMF_BLANK_POST_W = 8;

// IMF_BLANK_THR and IMF_BLANK_LIMIT fields
localparam IMF_THR_LSB = 0;
localparam IMF_K_LSB = 16;
localparam IMF_K_W = 6;
localparam IMF_K_MIN = 9;
localparam IMF_LIMIT_LSB = 0;
localparam IMF_LIMIT_W = 8;

// IMF_N*_CFG fields
localparam IMF_NCFG_M_LSB = 0;
localparam IMF_NCFG_MU_LSB = 4;
localparam IMF_NCFG_H_LSB = 8;
localparam IMF_NCFG_RON_LSB = 16;
localparam IMF_NCFG_ROFF_LSB = 24;
localparam IMF_NCFG_M_W = 4;
localparam IMF_NCFG_MU_W = 4;
localparam IMF_NCFG_H_W = 4;
localparam IMF_RATIO_W = 8;
localparam IMF_M_MIN = 2;
localparam IMF_M_MAX = 9;
localparam [IMF_RATIO_W-1:0] IMF_RATIO_MIN = 8'h10;

// IMF_GAIN fields
localparam IMF_GAIN_G_LSB = 0;
localparam IMF_GAIN_LOW_LSB = 8;
localparam IMF_GAIN_HIGH_LSB = 16;
localparam IMF_BAND_W = 8;

// Configuration bundle: the nine configuration registers in address order, then
// the sequence number
localparam IMF_CFG_WORDS = 9;
localparam IMF_CFG_REGS_W = IMF_CFG_WORDS * IMF_REG_W;
localparam IMF_CFG_W = IMF_CFG_REGS_W + IMF_SEQ_W;
localparam IMF_CFG_CTRL_LSB = 0 * IMF_REG_W;
localparam IMF_CFG_BLANK_LSB = 1 * IMF_REG_W;
localparam IMF_CFG_BLANK_THR_LSB = 2 * IMF_REG_W;
localparam IMF_CFG_BLANK_LIMIT_LSB = 3 * IMF_REG_W;
localparam IMF_CFG_N1_CFG_LSB = 4 * IMF_REG_W;
localparam IMF_CFG_N1_Z_LSB = 5 * IMF_REG_W;
localparam IMF_CFG_N2_CFG_LSB = 6 * IMF_REG_W;
localparam IMF_CFG_N2_Z_LSB = 7 * IMF_REG_W;
localparam IMF_CFG_GAIN_LSB = 8 * IMF_REG_W;
localparam IMF_CFG_SEQ_LSB = IMF_CFG_REGS_W;
localparam [IMF_CFG_W-1:0] IMF_CFG_RESET = {
  {IMF_SEQ_W{1'b0}},
  IMF_RESET_GAIN,
  IMF_RESET_N_Z,
  IMF_RESET_N_CFG,
  IMF_RESET_N_Z,
  IMF_RESET_N_CFG,
  IMF_RESET_BLANK_LIMIT,
  IMF_RESET_BLANK_THR,
  IMF_RESET_BLANK,
  IMF_RESET_CTRL
};

// Status bundle: one 32-bit word per status register from IMF_STAT_WINDOW to
// IMF_STAT_FLAGS in address order, then the events
localparam IMF_STAT_WORDS = 16;
localparam IMF_STAT_REGS_W = IMF_STAT_WORDS * IMF_REG_W;
localparam IMF_EVENT_W = 5;
localparam IMF_EVENT_ENGAGE1 = 0;
localparam IMF_EVENT_ENGAGE2 = 1;
localparam IMF_EVENT_RELEASE1 = 2;
localparam IMF_EVENT_RELEASE2 = 3;
localparam IMF_EVENT_BLANK_LIMIT = 4;
localparam IMF_STAT_W = IMF_STAT_REGS_W + IMF_EVENT_W;
localparam IMF_STAT_EVENT_LSB = IMF_STAT_REGS_W;

// Sticky flags in IMF_STAT_FLAGS
localparam IMF_FLAG_W = 7;
localparam IMF_FLAG_Z1 = 0;
localparam IMF_FLAG_Y1 = 1;
localparam IMF_FLAG_E1 = 2;
localparam IMF_FLAG_Z2 = 3;
localparam IMF_FLAG_Y2 = 4;
localparam IMF_FLAG_E2 = 5;
localparam IMF_FLAG_REQUANT = 6;
