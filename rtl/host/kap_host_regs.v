// Register block of the host: decode, staging and latch registers, COMMIT,
// counters, interrupts and the read path. A write takes effect in the cycle
// after it is accepted, and a read samples its register in that same cycle, so
// a read and a write of one register accepted together return the old value.
// Reads finish two cycles after their start, while COMMIT and acquisition
// accesses finish when the loop processor or the sequencer answers.
module kap_host_regs #(
    parameter CHANNELS      = 64,
    parameter HAS_GLONASS   = 1,
    parameter HAS_FINE_FREQ = 1
) (
    clk_core,
    rst_core_n,
    wr_start,
    wr_addr,
    wr_data,
    wr_strb_full,
    wr_done,
    wr_err,
    rd_start,
    rd_addr,
    rd_done,
    rd_data,
    rd_err,
    sp_sample_count,
    sp_drop_blocks,
    sp_era,
    sp_overflow_event,
    host_commit_valid,
    host_commit_ch,
    host_commit_kind,
    host_stg,
    loop_commit_done,
    loop_commit_err,
    host_status_rd_ch,
    loop_status_rd_data,
    corr_ch_active,
    corr_ch_loss,
    latch_arm,
    latch_arm_t,
    latch_seq,
    latch_armed,
    latch_done,
    latch_late,
    latch_rd_en,
    latch_rd_ch,
    latch_rd_word,
    latch_rd_data,
    corr_latch_done,
    corr_latch_late,
    meas_level,
    meas_drop,
    corr_evt_dump_drop,
    corr_evt_loop_late,
    corr_evt_start_late,
    loop_evt_lock_change,
    acq_wr_go,
    acq_rd_go,
    acq_wr_done,
    acq_rd_done,
    acqseq_reg_rdata,
    acqseq_reg_err,
    acqseq_evt_done,
    acqseq_evt_result,
    acqseq_evt_sat,
    imf_wr_go,
    imf_rd_go,
    imf_wr_mapped,
    imf_wr_in_range,
    imf_rd_mapped,
    imf_rd_value,
    imf_evt_engage,
    imf_evt_release,
    imf_evt_blank_limit,
    irq
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire wr_start;
  input wire [KAP_ADDR_W-1:0] wr_addr;
  input wire [HOST_DATA_W-1:0] wr_data;
  input wire wr_strb_full;
  output wire wr_done;
  output wire wr_err;
  input wire rd_start;
  input wire [KAP_ADDR_W-1:0] rd_addr;
  output wire rd_done;
  output reg [HOST_DATA_W-1:0] rd_data;
  output wire rd_err;
  input wire [KAP_COUNT_W-1:0] sp_sample_count;
  input wire [HOST_COUNT_W-1:0] sp_drop_blocks;
  input wire [KAP_ERA_W-1:0] sp_era;
  input wire sp_overflow_event;
  output wire host_commit_valid;
  output wire [KAP_CH_W-1:0] host_commit_ch;
  output wire [KAP_KIND_W-1:0] host_commit_kind;
  output reg [STG_W-1:0] host_stg;
  input wire loop_commit_done;
  input wire loop_commit_err;
  output wire [KAP_CH_W-1:0] host_status_rd_ch;
  input wire [CHSTAT_W-1:0] loop_status_rd_data;
  input wire [CHANNELS-1:0] corr_ch_active;
  input wire [CHANNELS-1:0] corr_ch_loss;
  output wire latch_arm;
  output wire [KAP_COUNT_W-1:0] latch_arm_t;
  input wire [KAP_SEQ_W-1:0] latch_seq;
  input wire latch_armed;
  input wire latch_done;
  input wire latch_late;
  output wire latch_rd_en;
  output wire [KAP_CH_W-1:0] latch_rd_ch;
  output wire [HOST_LR_WORD_W-1:0] latch_rd_word;
  input wire [HOST_DATA_W-1:0] latch_rd_data;
  input wire corr_latch_done;
  input wire corr_latch_late;
  input wire [HOST_MEAS_LEVEL_W-1:0] meas_level;
  input wire meas_drop;
  input wire corr_evt_dump_drop;
  input wire corr_evt_loop_late;
  input wire corr_evt_start_late;
  input wire loop_evt_lock_change;
  output wire acq_wr_go;
  output wire acq_rd_go;
  input wire acq_wr_done;
  input wire acq_rd_done;
  input wire [HOST_DATA_W-1:0] acqseq_reg_rdata;
  input wire acqseq_reg_err;
  input wire acqseq_evt_done;
  input wire acqseq_evt_result;
  input wire acqseq_evt_sat;
  output wire imf_wr_go;
  output wire imf_rd_go;
  input wire imf_wr_mapped;
  input wire imf_wr_in_range;
  input wire imf_rd_mapped;
  input wire [HOST_DATA_W-1:0] imf_rd_value;
  input wire imf_evt_engage;
  input wire imf_evt_release;
  input wire imf_evt_blank_limit;
  output wire irq;

  localparam [KAP_CH_W:0] CHANNEL_LIMIT = CHANNELS[KAP_CH_W:0];
  localparam [HOST_DATA_W-1:0] BUILD_GLONASS = HAS_GLONASS ? 1 : 0;
  localparam [HOST_DATA_W-1:0] BUILD_FINE_FREQ = HAS_FINE_FREQ ? 1 : 0;
  localparam [HOST_DATA_W-1:0] BUILD_CHANNELS = CHANNELS;
  localparam [HOST_DATA_W-1:0] BUILD_VERSION = {{(HOST_DATA_W - HOST_HI_W) {1'b0}}, KAP_VERSION};
  localparam [HOST_DATA_W-1:0] BUILD_WORD = (BUILD_GLONASS << BUILD_HAS_GLONASS_BIT) |
      (BUILD_FINE_FREQ << BUILD_HAS_FINE_FREQ_BIT) | (BUILD_CHANNELS << BUILD_CHANNELS_LSB) |
      (BUILD_VERSION << BUILD_VERSION_LSB);

  // Listed registers of the first page
  function base_mapped;
    input [KAP_ADDR_W-1:0] word_addr;
    begin
      case (word_addr)
        REG_ID, REG_BUILD, REG_STATUS, REG_SAMPLE_COUNT_LO, REG_SAMPLE_COUNT_HI,
        REG_SAMPLE_DROPS, REG_DUMP_DROPS, REG_MEAS_DROPS, REG_MEAS_LEVEL, REG_IRQ_STATUS,
        REG_IRQ_ENABLE, REG_STG_CODE_MODE, REG_STG_POLY, REG_STG_INIT, REG_STG_MASK,
        REG_STG_NZ_MASK, REG_STG_CARR_IF, REG_STG_CARR_DOPP, REG_STG_CODE_RATE,
        REG_STG_CODE_RATIO, REG_STG_CODE_CHIP, REG_STG_CODE_FRAC, REG_STG_LOOP0,
        REG_STG_LOOP1, REG_STG_T_START_LO, REG_STG_T_START_HI, REG_STG_HO_CHIP,
        REG_STG_HO_FRAC, REG_STG_HO_TS_LO, REG_STG_HO_TS_HI, REG_STG_HO_ERA, REG_COMMIT,
        REG_LATCH_T_LO, REG_LATCH_T_HI, REG_LATCH_ARM, REG_LATCH_STATUS:
        base_mapped = 1'b1;
        default: base_mapped = 1'b0;
      endcase
    end
  endfunction

  // Staging registers
  reg stg_mode_q;
  reg [KAP_LFSR_W-1:0] stg_g1_poly_q;
  reg [KAP_LFSR_W-1:0] stg_g2_poly_q;
  reg [KAP_LFSR_W-1:0] stg_g1_init_q;
  reg [KAP_LFSR_W-1:0] stg_g2_init_q;
  reg [KAP_LFSR_W-1:0] stg_g1_mask_q;
  reg [KAP_LFSR_W-1:0] stg_g2_mask_q;
  reg [KAP_LFSR_W-1:0] stg_nz_g1_mask_q;
  reg [KAP_LFSR_W-1:0] stg_nz_g2_mask_q;
  reg [HOST_DATA_W-1:0] stg_carr_if_q;
  reg [HOST_DATA_W-1:0] stg_carr_dopp_q;
  reg [HOST_DATA_W-1:0] stg_code_rate_q;
  reg [HOST_DATA_W-1:0] stg_code_ratio_q;
  reg [KAP_CHIP_W-1:0] stg_chip_q;
  reg stg_jump_q;
  reg [HOST_DATA_W-1:0] stg_frac_q;
  reg [HOST_DATA_W-1:0] stg_loop0_q;
  reg [HOST_DATA_W-1:0] stg_loop1_q;
  reg [HOST_DATA_W-1:0] stg_t_start_lo_q;
  reg [HOST_HI_W-1:0] stg_t_start_hi_q;
  reg [KAP_CHIP_W-1:0] stg_ho_chip_q;
  reg [HOST_DATA_W-1:0] stg_ho_frac_q;
  reg [HOST_DATA_W-1:0] stg_ho_ts_lo_q;
  reg [HOST_HI_W-1:0] stg_ho_ts_hi_q;
  reg [KAP_ERA_W-1:0] stg_ho_era_q;

  // Latch time, sample count high word, counters, interrupts
  reg [HOST_DATA_W-1:0] latch_t_lo_q;
  reg [HOST_HI_W-1:0] latch_t_hi_q;
  reg [HOST_HI_W-1:0] count_hi_q;
  reg [HOST_COUNT_W-1:0] dump_drops_q;
  reg [HOST_COUNT_W-1:0] meas_drops_q;
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg irq_q;

  // Commit
  reg commit_valid_q;
  reg [KAP_CH_W-1:0] commit_ch_q;
  reg [KAP_KIND_W-1:0] commit_kind_q;
  reg commit_wait_q;

  // Write decode. The AXI front end clears address bits [1:0].
  wire [KAP_ADDR_W-1:0] wr_word = wr_addr;
  wire wr_acq_page = (wr_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_ACQ);
  wire wr_imf_page = (wr_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_IMF);
  wire wr_cs = (wr_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_CH_STATUS) &&
      (wr_word[HOST_CS_TOP_LSB+:HOST_CS_TOP_W] == {HOST_CS_TOP_W{1'b0}}) &&
      ({1'b0, wr_word[HOST_CS_CH_LSB+:KAP_CH_W]} < CHANNEL_LIMIT);
  wire wr_latch = (wr_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_LATCH) &&
      !wr_word[HOST_LR_TOP_BIT] && ({1'b0, wr_word[HOST_LR_CH_LSB+:KAP_CH_W]} < CHANNEL_LIMIT) &&
      (wr_word[HOST_LR_WORD_LSB+:HOST_LR_WORD_W] < HOST_LATCH_WORDS);
  wire wr_imf = wr_imf_page && imf_wr_mapped;
  wire wr_mapped = base_mapped(wr_word) || wr_cs || wr_latch || wr_acq_page || wr_imf;
  wire wr_bad = !wr_strb_full || !wr_mapped || (wr_imf && !imf_wr_in_range);
  wire wr_ok = wr_start && !wr_bad;
  wire commit_go = wr_ok && (wr_word == REG_COMMIT);

  // Staging, latch time and enable writes
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      stg_mode_q <= 1'b0;
      stg_g1_poly_q <= {KAP_LFSR_W{1'b0}};
      stg_g2_poly_q <= {KAP_LFSR_W{1'b0}};
      stg_g1_init_q <= {KAP_LFSR_W{1'b0}};
      stg_g2_init_q <= {KAP_LFSR_W{1'b0}};
      stg_g1_mask_q <= {KAP_LFSR_W{1'b0}};
      stg_g2_mask_q <= {KAP_LFSR_W{1'b0}};
      stg_nz_g1_mask_q <= {KAP_LFSR_W{1'b0}};
      stg_nz_g2_mask_q <= {KAP_LFSR_W{1'b0}};
      stg_carr_if_q <= {HOST_DATA_W{1'b0}};
      stg_carr_dopp_q <= {HOST_DATA_W{1'b0}};
      stg_code_rate_q <= {HOST_DATA_W{1'b0}};
      stg_code_ratio_q <= {HOST_DATA_W{1'b0}};
      stg_chip_q <= {KAP_CHIP_W{1'b0}};
      stg_jump_q <= 1'b0;
      stg_frac_q <= {HOST_DATA_W{1'b0}};
      stg_loop0_q <= {HOST_DATA_W{1'b0}};
      stg_loop1_q <= {HOST_DATA_W{1'b0}};
      stg_t_start_lo_q <= {HOST_DATA_W{1'b0}};
      stg_t_start_hi_q <= {HOST_HI_W{1'b0}};
      stg_ho_chip_q <= {KAP_CHIP_W{1'b0}};
      stg_ho_frac_q <= {HOST_DATA_W{1'b0}};
      stg_ho_ts_lo_q <= {HOST_DATA_W{1'b0}};
      stg_ho_ts_hi_q <= {HOST_HI_W{1'b0}};
      stg_ho_era_q <= {KAP_ERA_W{1'b0}};
      latch_t_lo_q <= {HOST_DATA_W{1'b0}};
      latch_t_hi_q <= {HOST_HI_W{1'b0}};
      irq_enable_q <= HOST_IRQ_NONE;
    end else if (wr_ok) begin
      case (wr_word)
        REG_STG_CODE_MODE: stg_mode_q <= wr_data[0];
        REG_STG_POLY: begin
          stg_g1_poly_q <= wr_data[STG_G1_LSB+:KAP_LFSR_W];
          stg_g2_poly_q <= wr_data[STG_G2_LSB+:KAP_LFSR_W];
        end
        REG_STG_INIT: begin
          stg_g1_init_q <= wr_data[STG_G1_LSB+:KAP_LFSR_W];
          stg_g2_init_q <= wr_data[STG_G2_LSB+:KAP_LFSR_W];
        end
        REG_STG_MASK: begin
          stg_g1_mask_q <= wr_data[STG_G1_LSB+:KAP_LFSR_W];
          stg_g2_mask_q <= wr_data[STG_G2_LSB+:KAP_LFSR_W];
        end
        REG_STG_NZ_MASK: begin
          stg_nz_g1_mask_q <= wr_data[STG_G1_LSB+:KAP_LFSR_W];
          stg_nz_g2_mask_q <= wr_data[STG_G2_LSB+:KAP_LFSR_W];
        end
        REG_STG_CARR_IF: stg_carr_if_q <= wr_data;
        REG_STG_CARR_DOPP: stg_carr_dopp_q <= wr_data;
        REG_STG_CODE_RATE: stg_code_rate_q <= wr_data;
        REG_STG_CODE_RATIO: stg_code_ratio_q <= wr_data;
        REG_STG_CODE_CHIP: begin
          stg_chip_q <= wr_data[STG_CHIP_LSB+:KAP_CHIP_W];
          stg_jump_q <= wr_data[STG_JUMP_BIT];
        end
        REG_STG_CODE_FRAC: stg_frac_q <= wr_data;
        REG_STG_LOOP0: stg_loop0_q <= wr_data;
        REG_STG_LOOP1: stg_loop1_q <= wr_data;
        REG_STG_T_START_LO: stg_t_start_lo_q <= wr_data;
        REG_STG_T_START_HI: stg_t_start_hi_q <= wr_data[HOST_HI_W-1:0];
        REG_STG_HO_CHIP: stg_ho_chip_q <= wr_data[KAP_CHIP_W-1:0];
        REG_STG_HO_FRAC: stg_ho_frac_q <= wr_data;
        REG_STG_HO_TS_LO: stg_ho_ts_lo_q <= wr_data;
        REG_STG_HO_TS_HI: stg_ho_ts_hi_q <= wr_data[HOST_HI_W-1:0];
        REG_STG_HO_ERA: stg_ho_era_q <= wr_data[KAP_ERA_W-1:0];
        REG_LATCH_T_LO: latch_t_lo_q <= wr_data;
        REG_LATCH_T_HI: latch_t_hi_q <= wr_data[HOST_HI_W-1:0];
        REG_IRQ_ENABLE: irq_enable_q <= wr_data[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // Staged configuration for the commit scheduler
  always @(*) begin
    host_stg = {STG_W{1'b0}};
    host_stg[ST_MODE_BIT] = stg_mode_q;
    host_stg[ST_G1_POLY_LSB+:KAP_LFSR_W] = stg_g1_poly_q;
    host_stg[ST_G2_POLY_LSB+:KAP_LFSR_W] = stg_g2_poly_q;
    host_stg[ST_G1_INIT_LSB+:KAP_LFSR_W] = stg_g1_init_q;
    host_stg[ST_G2_INIT_LSB+:KAP_LFSR_W] = stg_g2_init_q;
    host_stg[ST_G1_MASK_LSB+:KAP_LFSR_W] = stg_g1_mask_q;
    host_stg[ST_G2_MASK_LSB+:KAP_LFSR_W] = stg_g2_mask_q;
    host_stg[ST_NZ_G1_MASK_LSB+:KAP_LFSR_W] = stg_nz_g1_mask_q;
    host_stg[ST_NZ_G2_MASK_LSB+:KAP_LFSR_W] = stg_nz_g2_mask_q;
    host_stg[ST_CARR_IF_LSB+:HOST_DATA_W] = stg_carr_if_q;
    host_stg[ST_CARR_DOPP_LSB+:HOST_DATA_W] = stg_carr_dopp_q;
    host_stg[ST_CODE_RATE_LSB+:HOST_DATA_W] = stg_code_rate_q;
    host_stg[ST_CODE_RATIO_LSB+:HOST_DATA_W] = stg_code_ratio_q;
    host_stg[ST_CHIP_LSB+:KAP_CHIP_W] = stg_chip_q;
    host_stg[ST_JUMP_BIT] = stg_jump_q;
    host_stg[ST_FRAC_LSB+:HOST_DATA_W] = stg_frac_q;
    host_stg[ST_LOOP_LSB+:KAP_LOOP_PARAM_W] = {stg_loop1_q, stg_loop0_q};
    host_stg[ST_T_START_LSB+:KAP_COUNT_W] = {stg_t_start_hi_q, stg_t_start_lo_q};
    host_stg[ST_HO_CHIP_LSB+:KAP_CHIP_W] = stg_ho_chip_q;
    host_stg[ST_HO_FRAC_LSB+:HOST_DATA_W] = stg_ho_frac_q;
    host_stg[ST_HO_TS_LSB+:KAP_COUNT_W] = {stg_ho_ts_hi_q, stg_ho_ts_lo_q};
    host_stg[ST_HO_ERA_LSB+:KAP_ERA_W] = stg_ho_era_q;
  end

  // COMMIT. The staging registers cannot change until the B response, since
  // only one write is outstanding, so host_stg needs no copy.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      commit_valid_q <= 1'b0;
      commit_ch_q <= {KAP_CH_W{1'b0}};
      commit_kind_q <= {KAP_KIND_W{1'b0}};
      commit_wait_q <= 1'b0;
    end else begin
      commit_valid_q <= commit_go;
      if (commit_go) begin
        commit_ch_q   <= wr_data[COMMIT_CH_LSB+:KAP_CH_W];
        commit_kind_q <= wr_data[COMMIT_KIND_LSB+:KAP_KIND_W];
        commit_wait_q <= 1'b1;
      end else if (loop_commit_done) begin
        commit_wait_q <= 1'b0;
      end
    end
  end

  // Latch arm
  assign latch_arm   = wr_ok && (wr_word == REG_LATCH_ARM);
  assign latch_arm_t = {latch_t_hi_q, latch_t_lo_q};

  // Acquisition range
  assign acq_wr_go   = wr_ok && wr_acq_page;

  // Interference mitigation page
  assign imf_wr_go   = wr_ok && wr_imf;

  // Write completion
  wire wr_done_here = wr_start && !commit_go && !acq_wr_go;
  wire commit_answer = commit_wait_q && loop_commit_done;

  assign wr_done = wr_done_here || commit_answer || acq_wr_done;
  assign wr_err = (wr_done_here && wr_bad) || (commit_answer && loop_commit_err) ||
      (acq_wr_done && acqseq_reg_err);

  // Drop counters
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      dump_drops_q <= {HOST_COUNT_W{1'b0}};
      meas_drops_q <= {HOST_COUNT_W{1'b0}};
    end else begin
      if (corr_evt_dump_drop && !(&dump_drops_q)) begin
        dump_drops_q <= dump_drops_q + 1'b1;
      end
      if (meas_drop && !(&meas_drops_q)) begin
        meas_drops_q <= meas_drops_q + 1'b1;
      end
    end
  end

  // Interrupts
  reg [IRQ_W-1:0] irq_events;
  always @(*) begin
    irq_events = HOST_IRQ_NONE;
    irq_events[IRQ_SAMPLE_OVERFLOW] = sp_overflow_event;
    irq_events[IRQ_DUMP_DROP] = corr_evt_dump_drop;
    irq_events[IRQ_MEAS_DROP] = meas_drop;
    irq_events[IRQ_LOOP_LATE] = corr_evt_loop_late;
    irq_events[IRQ_START_LATE] = corr_evt_start_late;
    irq_events[IRQ_LATCH_DONE] = corr_latch_done;
    irq_events[IRQ_LATCH_LATE] = corr_latch_late;
    irq_events[IRQ_LOCK_CHANGE] = loop_evt_lock_change;
    irq_events[IRQ_ACQ_DONE] = acqseq_evt_done;
    irq_events[IRQ_ACQ_RESULT] = acqseq_evt_result;
    irq_events[IRQ_FFT_SAT] = acqseq_evt_sat;
    irq_events[IRQ_IMF_ENGAGE] = imf_evt_engage;
    irq_events[IRQ_IMF_RELEASE] = imf_evt_release;
    irq_events[IRQ_IMF_BLANK_LIMIT] = imf_evt_blank_limit;
  end

  wire [IRQ_W-1:0] irq_clear = (wr_ok && (wr_word == REG_IRQ_STATUS)) ? wr_data[IRQ_W-1:0] :
      HOST_IRQ_NONE;
  wire [IRQ_W-1:0] irq_status_d = (irq_status_q & ~irq_clear) | irq_events;
  wire [IRQ_W-1:0] irq_enable_d = (wr_ok && (wr_word == REG_IRQ_ENABLE)) ? wr_data[IRQ_W-1:0] :
      irq_enable_q;

  // The output is registered from the next status and enable, so it changes
  // in the same cycle as the registers it is made of.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      irq_status_q <= HOST_IRQ_NONE;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  // Read decode
  wire [KAP_ADDR_W-1:0] rd_word = rd_addr;
  wire rd_acq_page = (rd_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_ACQ);
  wire rd_imf_page = (rd_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_IMF);
  wire [KAP_CH_W-1:0] rd_cs_ch = rd_word[HOST_CS_CH_LSB+:KAP_CH_W];
  wire [KAP_CH_W-1:0] rd_lr_ch = rd_word[HOST_LR_CH_LSB+:KAP_CH_W];
  wire rd_cs = (rd_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_CH_STATUS) &&
      (rd_word[HOST_CS_TOP_LSB+:HOST_CS_TOP_W] == {HOST_CS_TOP_W{1'b0}}) &&
      ({1'b0, rd_cs_ch} < CHANNEL_LIMIT);
  wire rd_latch = (rd_word[HOST_PAGE_LSB+:HOST_PAGE_W] == HOST_PAGE_LATCH) &&
      !rd_word[HOST_LR_TOP_BIT] && ({1'b0, rd_lr_ch} < CHANNEL_LIMIT) &&
      (rd_word[HOST_LR_WORD_LSB+:HOST_LR_WORD_W] < HOST_LATCH_WORDS);

  reg [HOST_DATA_W-1:0] reg_value;
  always @(*) begin
    reg_value = {HOST_DATA_W{1'b0}};
    case (rd_word)
      REG_ID: reg_value = KAP_ID_VALUE;
      REG_BUILD: reg_value = BUILD_WORD;
      REG_STATUS: reg_value[STATUS_ERA_LSB+:KAP_ERA_W] = sp_era;
      REG_SAMPLE_COUNT_LO: reg_value = sp_sample_count[HOST_DATA_W-1:0];
      REG_SAMPLE_COUNT_HI: reg_value[HOST_HI_W-1:0] = count_hi_q;
      REG_SAMPLE_DROPS: reg_value = sp_drop_blocks;
      REG_DUMP_DROPS: reg_value = dump_drops_q;
      REG_MEAS_DROPS: reg_value = meas_drops_q;
      REG_MEAS_LEVEL: reg_value[HOST_MEAS_LEVEL_W-1:0] = meas_level;
      REG_IRQ_STATUS: reg_value[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE: reg_value[IRQ_W-1:0] = irq_enable_q;
      REG_STG_CODE_MODE: reg_value[0] = stg_mode_q;
      REG_STG_POLY: begin
        reg_value[STG_G1_LSB+:KAP_LFSR_W] = stg_g1_poly_q;
        reg_value[STG_G2_LSB+:KAP_LFSR_W] = stg_g2_poly_q;
      end
      REG_STG_INIT: begin
        reg_value[STG_G1_LSB+:KAP_LFSR_W] = stg_g1_init_q;
        reg_value[STG_G2_LSB+:KAP_LFSR_W] = stg_g2_init_q;
      end
      REG_STG_MASK: begin
        reg_value[STG_G1_LSB+:KAP_LFSR_W] = stg_g1_mask_q;
        reg_value[STG_G2_LSB+:KAP_LFSR_W] = stg_g2_mask_q;
      end
      REG_STG_NZ_MASK: begin
        reg_value[STG_G1_LSB+:KAP_LFSR_W] = stg_nz_g1_mask_q;
        reg_value[STG_G2_LSB+:KAP_LFSR_W] = stg_nz_g2_mask_q;
      end
      REG_STG_CARR_IF: reg_value = stg_carr_if_q;
      REG_STG_CARR_DOPP: reg_value = stg_carr_dopp_q;
      REG_STG_CODE_RATE: reg_value = stg_code_rate_q;
      REG_STG_CODE_RATIO: reg_value = stg_code_ratio_q;
      REG_STG_CODE_CHIP: begin
        reg_value[STG_CHIP_LSB+:KAP_CHIP_W] = stg_chip_q;
        reg_value[STG_JUMP_BIT] = stg_jump_q;
      end
      REG_STG_CODE_FRAC: reg_value = stg_frac_q;
      REG_STG_LOOP0: reg_value = stg_loop0_q;
      REG_STG_LOOP1: reg_value = stg_loop1_q;
      REG_STG_T_START_LO: reg_value = stg_t_start_lo_q;
      REG_STG_T_START_HI: reg_value[HOST_HI_W-1:0] = stg_t_start_hi_q;
      REG_STG_HO_CHIP: reg_value[KAP_CHIP_W-1:0] = stg_ho_chip_q;
      REG_STG_HO_FRAC: reg_value = stg_ho_frac_q;
      REG_STG_HO_TS_LO: reg_value = stg_ho_ts_lo_q;
      REG_STG_HO_TS_HI: reg_value[HOST_HI_W-1:0] = stg_ho_ts_hi_q;
      REG_STG_HO_ERA: reg_value[KAP_ERA_W-1:0] = stg_ho_era_q;
      REG_LATCH_T_LO: reg_value = latch_t_lo_q;
      REG_LATCH_T_HI: reg_value[HOST_HI_W-1:0] = latch_t_hi_q;
      REG_LATCH_STATUS: begin
        reg_value[LS_SEQ_LSB+:KAP_SEQ_W] = latch_seq;
        reg_value[LS_ARMED_BIT] = latch_armed;
        reg_value[LS_DONE_BIT] = latch_done;
        reg_value[LS_LATE_BIT] = latch_late;
      end
      default: begin
        if (rd_imf_page) begin
          reg_value = imf_rd_value;
        end
      end
    endcase
  end

  // Channel flags, padded to the full channel field
  wire [KAP_MAX_CHANNELS-1:0] active_all;
  wire [KAP_MAX_CHANNELS-1:0] loss_all;
  generate
    if (CHANNELS < KAP_MAX_CHANNELS) begin : g_pad
      assign active_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, corr_ch_active};
      assign loss_all   = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, corr_ch_loss};
    end else begin : g_full
      assign active_all = corr_ch_active;
      assign loss_all   = corr_ch_loss;
    end
  endgenerate

  // First read stage
  reg rd_s2_q;
  reg [HOST_RD_KIND_W-1:0] rd_kind_s2;
  reg [HOST_DATA_W-1:0] reg_value_s2;
  reg active_s2;
  reg loss_s2;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rd_s2_q <= 1'b0;
      rd_kind_s2 <= HOST_RD_REG;
      reg_value_s2 <= {HOST_DATA_W{1'b0}};
      active_s2 <= 1'b0;
      loss_s2 <= 1'b0;
      count_hi_q <= {HOST_HI_W{1'b0}};
    end else begin
      rd_s2_q <= rd_start && !rd_acq_page;
      if (rd_start) begin
        reg_value_s2 <= reg_value;
        active_s2 <= active_all[rd_cs_ch];
        loss_s2 <= loss_all[rd_cs_ch];
        if (base_mapped(rd_word)) begin
          rd_kind_s2 <= HOST_RD_REG;
        end else if (rd_cs) begin
          rd_kind_s2 <= HOST_RD_CH_STATUS;
        end else if (rd_latch) begin
          rd_kind_s2 <= HOST_RD_LATCH;
        end else if (rd_imf_page && imf_rd_mapped) begin
          rd_kind_s2 <= HOST_RD_REG;
        end else begin
          rd_kind_s2 <= HOST_RD_ERR;
        end
        if (rd_word == REG_SAMPLE_COUNT_LO) begin
          count_hi_q <= sp_sample_count[KAP_COUNT_W-1:HOST_DATA_W];
        end
      end
    end
  end

  assign host_status_rd_ch = rd_cs_ch;
  assign latch_rd_en = rd_start && rd_latch;
  assign latch_rd_ch = rd_lr_ch;
  assign latch_rd_word = rd_word[HOST_LR_WORD_LSB+:HOST_LR_WORD_W];
  assign acq_rd_go = rd_start && rd_acq_page;
  assign imf_rd_go = rd_start && rd_imf_page;

  // Second read stage
  reg [HOST_DATA_W-1:0] ch_status_word;
  always @(*) begin
    ch_status_word = {HOST_DATA_W{1'b0}};
    ch_status_word[CS_ACTIVE_BIT] = active_s2;
    ch_status_word[CS_PENDING_BIT] = loop_status_rd_data[SS_PENDING_BIT];
    ch_status_word[CS_KIND_LSB+:KAP_KIND_W] = loop_status_rd_data[SS_KIND_LSB+:KAP_KIND_W];
    ch_status_word[CS_LOSS_BIT] = loss_s2;
    ch_status_word[CS_CARR_LOCK_BIT] = loop_status_rd_data[SS_CARR_LOCK_BIT];
    ch_status_word[CS_CODE_LOCK_BIT] = loop_status_rd_data[SS_CODE_LOCK_BIT];
    ch_status_word[CS_BIT_SYNC_BIT] = loop_status_rd_data[SS_BIT_SYNC_BIT];
    ch_status_word[CS_SEQ_LSB+:CH_STATUS_SEQ_W] = loop_status_rd_data[SS_SEQ_LSB+:CH_STATUS_SEQ_W];
  end

  always @(*) begin
    if (acq_rd_done) begin
      rd_data = acqseq_reg_rdata;
    end else begin
      case (rd_kind_s2)
        HOST_RD_CH_STATUS: rd_data = ch_status_word;
        HOST_RD_LATCH: rd_data = latch_rd_data;
        HOST_RD_REG: rd_data = reg_value_s2;
        default: rd_data = {HOST_DATA_W{1'b0}};
      endcase
    end
  end

  assign rd_done = rd_s2_q || acq_rd_done;
  assign rd_err = (rd_s2_q && (rd_kind_s2 == HOST_RD_ERR)) || (acq_rd_done && acqseq_reg_err);

  assign host_commit_valid = commit_valid_q;
  assign host_commit_ch = commit_ch_q;
  assign host_commit_kind = commit_kind_q;
  assign irq = irq_q;

endmodule
