// Commit scheduler. A commit runs through the limit checks, the derived code
// increment, the handoff propagation and the code generator seek, and is then
// decided in one cycle against the channel's pending state and activity, never
// while the correlator has the channel in flight. The shadow bank, the pending
// flags and kinds and the commit sequence numbers live here. We keep the
// committing channel as a one-hot register beside commit_ch and run the merge
// table in every channel on its own flags, so the decision reaches the 64
// channels through one shallow gate instead of a select and a decode.
module kap_loop_sched #(
    parameter CHANNELS    = 64,
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    host_commit_valid,
    host_commit_ch,
    host_commit_kind,
    host_stg,
    loop_commit_done,
    loop_commit_err,
    sp_era,
    loop_seek_start,
    loop_seek_mode,
    loop_seek_g1_poly,
    loop_seek_g2_poly,
    loop_seek_g1_init,
    loop_seek_g2_init,
    loop_seek_g1_mask,
    loop_seek_g2_mask,
    loop_seek_nz_g1_mask,
    loop_seek_nz_g2_mask,
    loop_seek_chip,
    cgen_seek_busy,
    cgen_seek_done,
    cgen_seek_g1_state,
    cgen_seek_g2_state,
    cgen_seek_win,
    cgen_seek_nwin,
    corr_shadow_rd_en,
    corr_shadow_rd_ch,
    loop_shadow_rd_data,
    loop_pending,
    corr_land_valid,
    corr_land_ch,
    corr_land_seq,
    corr_ch_active,
    corr_inflight_valid,
    corr_inflight_ch,
    host_status_rd_ch,
    loop_status_rd_data,
    loop_carr_lock,
    loop_code_lock,
    loop_bit_sync
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire host_commit_valid;
  input wire [KAP_CH_W-1:0] host_commit_ch;
  input wire [KAP_KIND_W-1:0] host_commit_kind;
  input wire [STG_W-1:0] host_stg;
  output wire loop_commit_done;
  output wire loop_commit_err;
  input wire [KAP_ERA_W-1:0] sp_era;
  output wire loop_seek_start;
  output wire loop_seek_mode;
  output wire [KAP_LFSR_W-1:0] loop_seek_g1_poly;
  output wire [KAP_LFSR_W-1:0] loop_seek_g2_poly;
  output wire [KAP_LFSR_W-1:0] loop_seek_g1_init;
  output wire [KAP_LFSR_W-1:0] loop_seek_g2_init;
  output wire [KAP_LFSR_W-1:0] loop_seek_g1_mask;
  output wire [KAP_LFSR_W-1:0] loop_seek_g2_mask;
  output wire [KAP_LFSR_W-1:0] loop_seek_nz_g1_mask;
  output wire [KAP_LFSR_W-1:0] loop_seek_nz_g2_mask;
  output wire [KAP_CHIP_W-1:0] loop_seek_chip;
  input wire cgen_seek_busy;
  input wire cgen_seek_done;
  input wire [KAP_LFSR_W-1:0] cgen_seek_g1_state;
  input wire [KAP_LFSR_W-1:0] cgen_seek_g2_state;
  input wire [3:0] cgen_seek_win;
  input wire [2:0] cgen_seek_nwin;
  input wire corr_shadow_rd_en;
  input wire [KAP_CH_W-1:0] corr_shadow_rd_ch;
  output wire [SHADOW_W-1:0] loop_shadow_rd_data;
  output wire [CHANNELS-1:0] loop_pending;
  input wire corr_land_valid;
  input wire [KAP_CH_W-1:0] corr_land_ch;
  input wire [KAP_SEQ_W-1:0] corr_land_seq;
  input wire [CHANNELS-1:0] corr_ch_active;
  input wire [KAP_INFLIGHT-1:0] corr_inflight_valid;
  input wire [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  input wire [KAP_CH_W-1:0] host_status_rd_ch;
  output wire [CHSTAT_W-1:0] loop_status_rd_data;
  input wire [CHANNELS-1:0] loop_carr_lock;
  input wire [CHANNELS-1:0] loop_code_lock;
  input wire [CHANNELS-1:0] loop_bit_sync;

  localparam integer CHANNEL_LIMIT = CHANNELS;
  localparam [KAP_CH_W:0] CHANNEL_COUNT = CHANNEL_LIMIT[KAP_CH_W:0];
  localparam [CHANNELS-1:0] CHANNEL_ZERO_SEL = 1;

  // Staged fields
  wire stg_mode = host_stg[ST_MODE_BIT];
  wire [31:0] stg_carr_if = host_stg[ST_CARR_IF_LSB+:32];
  wire [31:0] stg_carr_dopp = host_stg[ST_CARR_DOPP_LSB+:32];
  wire [31:0] stg_code_rate = host_stg[ST_CODE_RATE_LSB+:32];
  wire [31:0] stg_code_ratio = host_stg[ST_CODE_RATIO_LSB+:32];
  wire [KAP_CHIP_W-1:0] stg_chip = host_stg[ST_CHIP_LSB+:KAP_CHIP_W];
  wire stg_jump = host_stg[ST_JUMP_BIT];
  wire [31:0] stg_frac = host_stg[ST_FRAC_LSB+:32];
  wire [KAP_LOOP_PARAM_W-1:0] stg_loop = host_stg[ST_LOOP_LSB+:KAP_LOOP_PARAM_W];
  wire [KAP_COUNT_W-1:0] stg_t_start = host_stg[ST_T_START_LSB+:KAP_COUNT_W];
  wire [KAP_CHIP_W-1:0] stg_ho_chip = host_stg[ST_HO_CHIP_LSB+:KAP_CHIP_W];
  wire [31:0] stg_ho_frac = host_stg[ST_HO_FRAC_LSB+:32];
  wire [KAP_COUNT_W-1:0] stg_ho_ts = host_stg[ST_HO_TS_LSB+:KAP_COUNT_W];
  wire [KAP_ERA_W-1:0] stg_ho_era = host_stg[ST_HO_ERA_LSB+:KAP_ERA_W];

  // Per-channel control state
  reg [CHANNELS-1:0] pending;
  reg [CHANNELS*KAP_KIND_W-1:0] pending_kind;
  reg [CHANNELS*KAP_SEQ_W-1:0] seq;

  // Commit in progress
  reg [KAP_LOOP_SCHED_STATE_W-1:0] state;
  reg [KAP_LOOP_STEP_W-1:0] count;
  reg [KAP_CH_W-1:0] commit_ch;
  reg [CHANNELS-1:0] commit_sel;
  reg [KAP_KIND_W-1:0] commit_kind;
  reg new_is_update;
  reg new_is_start;
  reg new_is_stop;
  reg [KAP_SEQ_W-1:0] commit_seq;
  wire [KAP_SEQ_W-1:0] next_seq;
  reg done;
  reg err;

  // Derived words and seek result
  reg [31:0] carr_word;
  reg carr_carry;
  reg [31:0] code_inc;
  reg [31:0] code_frac;
  reg [KAP_CHIP_W-1:0] seek_chip;
  reg [KAP_LOOP_ELAPSED_W-1:0] elapsed;
  reg elapsed_borrow;
  reg ts_late;
  reg [KAP_CHIP_W-1:0] fold_acc;
  reg [KAP_LFSR_W-1:0] seek_g1_state;
  reg [KAP_LFSR_W-1:0] seek_g2_state;
  reg [3:0] seek_win;
  reg [2:0] seek_nwin;
  reg [CHSTAT_W-1:0] status;

  wire [KAP_LOOP_ACC_W-1:0] result;
  reg mac_load;
  reg [KAP_LOOP_ACC_W-1:0] mac_load_acc;
  reg [KAP_LOOP_ACC_W-1:0] mac_load_mcand;
  reg [KAP_LOOP_MPLIER_W-1:0] mac_load_mplier;
  wire mac_step;
  wire mac_resolve;

  wire glonass = (HAS_GLONASS != 0) && stg_mode;
  wire [KAP_CHIP_W-1:0] last_chip = glonass ? KAP_LOOP_LAST_GLO : KAP_LOOP_LAST_GOLD;
  wire [KAP_CHIP_W-1:0] code_len = glonass ? KAP_LEN_GLO : KAP_LEN_GOLD;

  wire commit_ch_valid = ({1'b0, host_commit_ch} < CHANNEL_COUNT);
  wire [CHANNELS-1:0] host_commit_sel;
  wire commit_kind_valid = (host_commit_kind <= KAP_KIND_STOP);
  wire kind_takes_words = (commit_kind == KAP_KIND_RECONF) ||
      (commit_kind == KAP_KIND_START) || (commit_kind == KAP_KIND_START_HO);
  wire host_kind_takes_words = (host_commit_kind == KAP_KIND_RECONF) ||
      (host_commit_kind == KAP_KIND_START) || (host_commit_kind == KAP_KIND_START_HO);
  wire host_is_update = (host_commit_kind == KAP_KIND_RECONF) ||
      (host_commit_kind == KAP_KIND_RETUNE);
  wire host_is_start = (host_commit_kind == KAP_KIND_START) ||
      (host_commit_kind == KAP_KIND_START_HO);
  wire host_is_stop = (host_commit_kind == KAP_KIND_STOP);

  // Limit checks
  wire inc_in_range = (result[KAP_LOOP_ACC_W-1:KAP_LOOP_INC_LSB+KAP_LOOP_INC_W] == 0) &&
      (result[KAP_LOOP_INC_LSB+KAP_LOOP_INC_W-1:KAP_LOOP_INC_MIN_LSB] != 0);
  wire mode_refused = (HAS_GLONASS == 0) && stg_mode;
  wire chip_refused = ((commit_kind == KAP_KIND_START) && (stg_chip > last_chip)) ||
      ((commit_kind == KAP_KIND_RECONF) && stg_jump && (stg_chip >= last_chip));
  wire check_refused = mode_refused || !inc_in_range || chip_refused ||
      ((commit_kind == KAP_KIND_START_HO) && ts_late);

  // Chip count fold, n bits a cycle. Both code lengths are folded side by side
  // and the mode selects only the finished sum, because it arrives late from
  // the staging registers.
  reg [KAP_CHIP_W-1:0] gold_chunk;
  reg [KAP_CHIP_W-1:0] glo_chunk;
  wire [KAP_LOOP_CHIP_COUNT_W-1:0] chip_count = result[KAP_LOOP_ACC_W-1:32];

  wire [KAP_CHIP_W:0] gold_total = {1'b0, fold_acc} + {1'b0, gold_chunk};
  wire [KAP_CHIP_W-1:0] fold_gold = gold_total[KAP_CHIP_W-1:0] +
      {{(KAP_CHIP_W - 1) {1'b0}}, gold_total[KAP_CHIP_W]};
  wire [KAP_CHIP_W:0] glo_total = {1'b0, fold_acc} + {1'b0, glo_chunk};
  wire [KAP_CHIP_W-1:0] fold_glo = {1'b0, glo_total[KAP_CHIP_W-2:0]} +
      {{(KAP_CHIP_W - 1) {1'b0}}, glo_total[KAP_CHIP_W-1]};

  always @(*) begin
    case (count)
      5'd0: glo_chunk = {1'b0, chip_count[8:0]};
      5'd1: glo_chunk = {1'b0, chip_count[17:9]};
      5'd2: glo_chunk = {1'b0, chip_count[26:18]};
      5'd3: glo_chunk = {1'b0, chip_count[35:27]};
      5'd4: glo_chunk = {1'b0, chip_count[44:36]};
      default: glo_chunk = {9'd0, chip_count[45]};
    endcase

    case (count)
      5'd0: gold_chunk = chip_count[9:0];
      5'd1: gold_chunk = chip_count[19:10];
      5'd2: gold_chunk = chip_count[29:20];
      5'd3: gold_chunk = chip_count[39:30];
      5'd4: gold_chunk = {4'd0, chip_count[45:40]};
      default: gold_chunk = {KAP_CHIP_W{1'b0}};
    endcase
  end

  // In-flight guard. The decision waits while the correlator holds the
  // channel; the latency bound allows for one window of KAP_INFLIGHT cycles,
  // so the correlator must leave a channel out for a cycle between windows.
  reg inflight_hit;
  integer slot;
  always @(*) begin
    inflight_hit = 1'b0;
    for (slot = 0; slot < KAP_INFLIGHT; slot = slot + 1) begin
      if (corr_inflight_valid[slot] &&
          (corr_inflight_ch[slot*KAP_CH_W+:KAP_CH_W] == commit_ch)) begin
        inflight_hit = 1'b1;
      end
    end
  end

  // Status flags widened to every channel number, so that any index reads a
  // defined bit
  wire [KAP_MAX_CHANNELS-1:0] pending_all;
  wire [KAP_MAX_CHANNELS-1:0] carr_lock_all;
  wire [KAP_MAX_CHANNELS-1:0] code_lock_all;
  wire [KAP_MAX_CHANNELS-1:0] bit_sync_all;

  generate
    if (CHANNELS < KAP_MAX_CHANNELS) begin : g_widen
      assign pending_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, pending};
      assign carr_lock_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, loop_carr_lock};
      assign code_lock_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, loop_code_lock};
      assign bit_sync_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, loop_bit_sync};
    end else begin : g_full
      assign pending_all = pending;
      assign carr_lock_all = loop_carr_lock;
      assign code_lock_all = loop_code_lock;
      assign bit_sync_all = loop_bit_sync;
    end
  endgenerate

  // Merge table outcome of every channel, masked by the committing channel
  wire [CHANNELS-1:0] sel_write;
  wire [CHANNELS-1:0] sel_cancel;
  wire [CHANNELS-1:0] sel_keep;
  wire era_refused = (commit_kind == KAP_KIND_START_HO) && (stg_ho_era != sp_era);

  // Decision cycle. Keep go within a few gates of registers, because it is the
  // one net that reaches every channel.
  wire decide = (state == KAP_LOOP_SCHED_DECIDE) && !inflight_hit;
  wire go = decide && !era_refused;
  wire decide_write = go && (|sel_write);
  wire decide_cancel = go && (|sel_cancel);
  wire decide_keep = go && (|sel_keep);
  wire decide_okay = decide_write || decide_cancel || decide_keep;

  // Shadow entry
  wire [SHADOW_W-1:0] entry;
  wire entry_words = kind_takes_words;
  wire entry_loop = kind_takes_words || (commit_kind == KAP_KIND_RETUNE);
  wire entry_start = (commit_kind == KAP_KIND_START) || (commit_kind == KAP_KIND_START_HO);
  wire [31:0] entry_frac = (commit_kind == KAP_KIND_START_HO) ? code_frac : stg_frac;

  assign entry[SH_KIND_LSB+:KAP_KIND_W] = commit_kind;
  assign entry[SH_SEQ_LSB+:KAP_SEQ_W] = next_seq;
  assign entry[SH_MODE_BIT] = entry_words && stg_mode;
  assign entry[SH_G1_POLY_LSB+:KAP_LFSR_W] = entry_words ? host_stg[ST_G1_POLY_LSB+:KAP_LFSR_W] :
      {KAP_LFSR_W{1'b0}};
  assign entry[SH_G2_POLY_LSB+:KAP_LFSR_W] = entry_words ? host_stg[ST_G2_POLY_LSB+:KAP_LFSR_W] :
      {KAP_LFSR_W{1'b0}};
  assign entry[SH_G1_MASK_LSB+:KAP_LFSR_W] = entry_words ? host_stg[ST_G1_MASK_LSB+:KAP_LFSR_W] :
      {KAP_LFSR_W{1'b0}};
  assign entry[SH_G2_MASK_LSB+:KAP_LFSR_W] = entry_words ? host_stg[ST_G2_MASK_LSB+:KAP_LFSR_W] :
      {KAP_LFSR_W{1'b0}};
  assign entry[SH_NZ_G1_MASK_LSB+:KAP_LFSR_W] = entry_words ?
      host_stg[ST_NZ_G1_MASK_LSB+:KAP_LFSR_W] : {KAP_LFSR_W{1'b0}};
  assign entry[SH_NZ_G2_MASK_LSB+:KAP_LFSR_W] = entry_words ?
      host_stg[ST_NZ_G2_MASK_LSB+:KAP_LFSR_W] : {KAP_LFSR_W{1'b0}};
  assign entry[SH_G1_STATE_LSB+:KAP_LFSR_W] = entry_words ? seek_g1_state : {KAP_LFSR_W{1'b0}};
  assign entry[SH_G2_STATE_LSB+:KAP_LFSR_W] = entry_words ? seek_g2_state : {KAP_LFSR_W{1'b0}};
  assign entry[SH_WIN_LSB+:4] = entry_words ? seek_win : 4'd0;
  assign entry[SH_NWIN_LSB+:3] = entry_words ? seek_nwin : 3'd0;
  assign entry[SH_CHIP_LSB+:KAP_CHIP_W] = entry_words ? seek_chip : {KAP_CHIP_W{1'b0}};
  assign entry[SH_FRAC_LSB+:32] = entry_words ? entry_frac : 32'd0;
  assign entry[SH_JUMP_BIT] = (commit_kind == KAP_KIND_RECONF) && stg_jump;
  assign entry[SH_CARR_FREQ_LSB+:32] = entry_words ? carr_word : 32'd0;
  assign entry[SH_CODE_INC_LSB+:32] = entry_words ? code_inc : 32'd0;
  assign entry[SH_LOOP_LSB+:KAP_LOOP_PARAM_W] = entry_loop ? stg_loop : {KAP_LOOP_PARAM_W{1'b0}};
  assign entry[SH_T_START_LSB+:KAP_COUNT_W] = entry_start ? stg_t_start : {KAP_COUNT_W{1'b0}};
  assign entry[SH_ERA_LSB+:KAP_ERA_W] = sp_era;

  kap_ram_1r1w #(
      .WIDTH (SHADOW_W),
      .DEPTH (CHANNELS),
      .ADDR_W(KAP_CH_W)
  ) u_shadow (
      .clk    (clk_core),
      .wr_en  (decide_write),
      .wr_addr(commit_ch),
      .wr_data(entry),
      .rd_en  (corr_shadow_rd_en),
      .rd_addr(corr_shadow_rd_ch),
      .rd_data(loop_shadow_rd_data)
  );

  // Sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      state <= KAP_LOOP_SCHED_IDLE;
      count <= {KAP_LOOP_STEP_W{1'b0}};
      commit_ch <= {KAP_CH_W{1'b0}};
      commit_sel <= CHANNEL_ZERO_SEL;
      commit_kind <= {KAP_KIND_W{1'b0}};
      // The reset kind is a reconfigure
      new_is_update <= 1'b1;
      new_is_start <= 1'b0;
      new_is_stop <= 1'b0;
      done <= 1'b0;
      err <= 1'b0;
    end else begin
      done <= 1'b0;
      err  <= 1'b0;
      case (state)
        KAP_LOOP_SCHED_IDLE: begin
          count <= {KAP_LOOP_STEP_W{1'b0}};
          if (host_commit_valid) begin
            commit_ch     <= host_commit_ch;
            commit_sel    <= host_commit_sel;
            commit_kind   <= host_commit_kind;
            new_is_update <= host_is_update;
            new_is_start  <= host_is_start;
            new_is_stop   <= host_is_stop;
            if (!commit_ch_valid || !commit_kind_valid) begin
              state <= KAP_LOOP_SCHED_REFUSE;
            end else if (host_kind_takes_words) begin
              state <= KAP_LOOP_SCHED_PRODUCT;
            end else begin
              state <= KAP_LOOP_SCHED_DECIDE;
            end
          end
        end
        KAP_LOOP_SCHED_PRODUCT: begin
          count <= count + 1'b1;
          if (count == KAP_LOOP_INC_STEPS - 1) begin
            count <= {KAP_LOOP_STEP_W{1'b0}};
            state <= KAP_LOOP_SCHED_INC_SUM;
          end
        end
        KAP_LOOP_SCHED_INC_SUM: begin
          count <= count + 1'b1;
          if (count == KAP_LOOP_CPA_CHUNKS - 1) begin
            count <= {KAP_LOOP_STEP_W{1'b0}};
            state <= KAP_LOOP_SCHED_CHECK;
          end
        end
        KAP_LOOP_SCHED_CHECK: begin
          if (check_refused) begin
            state <= KAP_LOOP_SCHED_REFUSE;
          end else if (commit_kind == KAP_KIND_START_HO) begin
            state <= KAP_LOOP_SCHED_PROPAGATE;
          end else begin
            state <= KAP_LOOP_SCHED_SEEK;
          end
        end
        KAP_LOOP_SCHED_PROPAGATE: begin
          count <= count + 1'b1;
          if (count == KAP_LOOP_HO_STEPS - 1) begin
            count <= {KAP_LOOP_STEP_W{1'b0}};
            state <= KAP_LOOP_SCHED_PHASE_SUM;
          end
        end
        KAP_LOOP_SCHED_PHASE_SUM: begin
          count <= count + 1'b1;
          if (count == KAP_LOOP_CPA_CHUNKS - 1) begin
            count <= {KAP_LOOP_STEP_W{1'b0}};
            state <= KAP_LOOP_SCHED_FOLD;
          end
        end
        KAP_LOOP_SCHED_FOLD: begin
          count <= count + 1'b1;
          if (count == KAP_LOOP_FOLD_STEPS - 1) begin
            count <= {KAP_LOOP_STEP_W{1'b0}};
            state <= KAP_LOOP_SCHED_WRAP;
          end
        end
        KAP_LOOP_SCHED_WRAP: begin
          state <= KAP_LOOP_SCHED_SEEK;
        end
        KAP_LOOP_SCHED_SEEK: begin
          if (!cgen_seek_busy) begin
            state <= KAP_LOOP_SCHED_SEEK_WAIT;
          end
        end
        KAP_LOOP_SCHED_SEEK_WAIT: begin
          if (cgen_seek_done) begin
            state <= KAP_LOOP_SCHED_DECIDE;
          end
        end
        KAP_LOOP_SCHED_DECIDE: begin
          if (decide) begin
            state <= KAP_LOOP_SCHED_IDLE;
            done  <= 1'b1;
            err   <= !decide_okay;
          end
        end
        default: begin
          state <= KAP_LOOP_SCHED_IDLE;
          done  <= 1'b1;
          err   <= 1'b1;
        end
      endcase
    end
  end

  // Multiplier loads: the code increment product at the commit, the
  // propagation once the increment has passed its check
  always @(*) begin
    mac_load = 1'b0;
    mac_load_acc = {{(KAP_LOOP_ACC_W - 64) {1'b0}}, stg_code_rate, 32'd0};
    mac_load_mcand = {{(KAP_LOOP_ACC_W - 32) {stg_carr_dopp[31]}}, stg_carr_dopp};
    mac_load_mplier = stg_code_ratio;
    if ((state == KAP_LOOP_SCHED_IDLE) && host_commit_valid) begin
      mac_load = 1'b1;
    end else if ((state == KAP_LOOP_SCHED_CHECK) && (commit_kind == KAP_KIND_START_HO)) begin
      mac_load = 1'b1;
      mac_load_acc = {{(KAP_LOOP_ACC_W - KAP_LOOP_CODE_PHASE_W) {1'b0}}, stg_ho_chip, stg_ho_frac};
      mac_load_mcand = {{(KAP_LOOP_ACC_W - KAP_LOOP_ELAPSED_W) {1'b0}}, elapsed};
      mac_load_mplier = {
        {(KAP_LOOP_MPLIER_W - KAP_LOOP_INC_W) {1'b0}}, result[KAP_LOOP_INC_LSB+:KAP_LOOP_INC_W]
      };
    end
  end

  assign mac_step = (state == KAP_LOOP_SCHED_PRODUCT) || (state == KAP_LOOP_SCHED_PROPAGATE);
  assign mac_resolve = (state == KAP_LOOP_SCHED_INC_SUM) || (state == KAP_LOOP_SCHED_PHASE_SUM);

  kap_loop_shift_add u_shift_add (
      .clk_core        (clk_core),
      .loop_load       (mac_load),
      .loop_load_acc   (mac_load_acc),
      .loop_load_mcand (mac_load_mcand),
      .loop_load_mplier(mac_load_mplier),
      .loop_step       (mac_step),
      .loop_resolve    (mac_resolve),
      .loop_result     (result)
  );

  // Carrier word and handoff interval, one 16-bit chunk a cycle from the
  // commit on. The staging registers hold still until the commit is done, so
  // the later chunks read the same words as the first.
  localparam CHUNK_W = KAP_LOOP_CHUNK_W;
  localparam [KAP_LOOP_STEP_W-1:0] COUNT_FIRST = 5'd0;
  localparam [KAP_LOOP_STEP_W-1:0] COUNT_SECOND = 5'd1;

  wire [CHUNK_W:0] carr_low = {1'b0, stg_carr_if[CHUNK_W-1:0]} + {1'b0, stg_carr_dopp[CHUNK_W-1:0]};
  wire [CHUNK_W-1:0] carr_high = stg_carr_if[2*CHUNK_W-1:CHUNK_W] +
      stg_carr_dopp[2*CHUNK_W-1:CHUNK_W] + {{(CHUNK_W - 1) {1'b0}}, carr_carry};
  wire [CHUNK_W:0] elapsed_low = {1'b0, stg_t_start[CHUNK_W-1:0]} - {1'b0, stg_ho_ts[CHUNK_W-1:0]};
  wire [CHUNK_W:0] elapsed_mid = {1'b0, stg_t_start[2*CHUNK_W-1:CHUNK_W]} -
      {1'b0, stg_ho_ts[2*CHUNK_W-1:CHUNK_W]} - {{CHUNK_W{1'b0}}, elapsed_borrow};
  wire [CHUNK_W:0] elapsed_high = {1'b0, stg_t_start[3*CHUNK_W-1:2*CHUNK_W]} -
      {1'b0, stg_ho_ts[3*CHUNK_W-1:2*CHUNK_W]} - {{CHUNK_W{1'b0}}, elapsed_borrow};

  // Datapath registers
  always @(posedge clk_core) begin
    if ((state == KAP_LOOP_SCHED_IDLE) && host_commit_valid) begin
      {carr_carry, carr_word[CHUNK_W-1:0]}   <= carr_low;
      {elapsed_borrow, elapsed[CHUNK_W-1:0]} <= elapsed_low;
    end

    if ((state == KAP_LOOP_SCHED_PRODUCT) && (count == COUNT_FIRST)) begin
      carr_word[2*CHUNK_W-1:CHUNK_W] <= carr_high;
      {elapsed_borrow, elapsed[2*CHUNK_W-1:CHUNK_W]} <= elapsed_mid;
    end

    if ((state == KAP_LOOP_SCHED_PRODUCT) && (count == COUNT_SECOND)) begin
      {ts_late, elapsed[3*CHUNK_W-1:2*CHUNK_W]} <= elapsed_high;
    end

    if (state == KAP_LOOP_SCHED_CHECK) begin
      code_inc  <= result[KAP_LOOP_INC_LSB+:32];
      seek_chip <= ((commit_kind == KAP_KIND_RECONF) && !stg_jump) ? {KAP_CHIP_W{1'b0}} : stg_chip;
      fold_acc  <= {KAP_CHIP_W{1'b0}};
    end

    if (state == KAP_LOOP_SCHED_FOLD) begin
      fold_acc <= glonass ? fold_glo : fold_gold;
    end

    if (state == KAP_LOOP_SCHED_WRAP) begin
      seek_chip <= (fold_acc == code_len) ? {KAP_CHIP_W{1'b0}} : fold_acc;
      code_frac <= result[31:0];
    end

    if ((state == KAP_LOOP_SCHED_SEEK_WAIT) && cgen_seek_done) begin
      seek_g1_state <= cgen_seek_g1_state;
      seek_g2_state <= cgen_seek_g2_state;
      seek_win <= cgen_seek_win;
      seek_nwin <= cgen_seek_nwin;
    end
  end

  // Sequence number for the next accepted commit. The channel's number is
  // registered as it stands and incremented after the register, because the
  // channel comes late from the host and the select already fills the cycle.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      // next_seq reads 0 from reset
      commit_seq <= {KAP_SEQ_W{1'b1}};
    end else if ((state == KAP_LOOP_SCHED_IDLE) && host_commit_valid && commit_ch_valid) begin
      commit_seq <= seq[host_commit_ch*KAP_SEQ_W+:KAP_SEQ_W];
    end
  end

  assign next_seq = commit_seq + 1'b1;

  // Pending flags, kinds and sequence numbers. A set and a clear of one
  // channel in one cycle cannot happen under the in-flight rule, but the set
  // wins if they do. Each channel compares the landed sequence number with its
  // own, to keep a select by corr_land_ch off the 64 clears.
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [KAP_CH_W-1:0] index = channel;
      wire [KAP_KIND_W-1:0] held_kind = pending_kind[channel*KAP_KIND_W+:KAP_KIND_W];
      wire [KAP_SEQ_W-1:0] held_seq = seq[channel*KAP_SEQ_W+:KAP_SEQ_W];
      wire held = pending[channel];
      wire active = corr_ch_active[channel];

      // Merge table
      wire held_update = held && ((held_kind == KAP_KIND_RECONF) ||
          (held_kind == KAP_KIND_RETUNE));
      wire held_start = held && ((held_kind == KAP_KIND_START) ||
          (held_kind == KAP_KIND_START_HO));
      wire held_stop = held && (held_kind == KAP_KIND_STOP);
      wire table_write = ((new_is_update || new_is_stop) && ((!held && active) || held_update)) ||
          (new_is_start && ((!held && !active) || held_start));
      wire table_cancel = new_is_stop && held_start;
      wire table_keep = new_is_stop && ((!held && !active) || held_stop);

      assign host_commit_sel[channel] = (host_commit_ch == index);
      assign sel_write[channel] = commit_sel[channel] && table_write;
      assign sel_cancel[channel] = commit_sel[channel] && table_cancel;
      assign sel_keep[channel] = commit_sel[channel] && table_keep;

      wire take = go && commit_sel[channel];
      wire set = take && table_write;
      wire landed = corr_land_valid && (corr_land_ch == index) && (corr_land_seq == held_seq);
      wire clear = (take && table_cancel) || landed;

      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          pending[channel] <= 1'b0;
          pending_kind[channel*KAP_KIND_W+:KAP_KIND_W] <= {KAP_KIND_W{1'b0}};
          seq[channel*KAP_SEQ_W+:KAP_SEQ_W] <= {KAP_SEQ_W{1'b0}};
        end else if (set) begin
          pending[channel] <= 1'b1;
          pending_kind[channel*KAP_KIND_W+:KAP_KIND_W] <= commit_kind;
          seq[channel*KAP_SEQ_W+:KAP_SEQ_W] <= next_seq;
        end else if (clear) begin
          pending[channel] <= 1'b0;
        end
      end
    end
  endgenerate

  // Channel status, registered
  wire [KAP_KIND_W-1:0] status_kind = pending_kind[host_status_rd_ch*KAP_KIND_W+:KAP_KIND_W];
  wire status_pending = pending_all[host_status_rd_ch];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      status <= {CHSTAT_W{1'b0}};
    end else if ({1'b0, host_status_rd_ch} < CHANNEL_COUNT) begin
      status <= {CHSTAT_W{1'b0}};
      status[SS_PENDING_BIT] <= status_pending;
      status[SS_KIND_LSB+:KAP_KIND_W] <= status_pending ? status_kind : {KAP_KIND_W{1'b0}};
      status[SS_CARR_LOCK_BIT] <= carr_lock_all[host_status_rd_ch];
      status[SS_CODE_LOCK_BIT] <= code_lock_all[host_status_rd_ch];
      status[SS_BIT_SYNC_BIT] <= bit_sync_all[host_status_rd_ch];
      status[SS_SEQ_LSB+:KAP_SEQ_W] <= seq[host_status_rd_ch*KAP_SEQ_W+:KAP_SEQ_W];
    end else begin
      status <= {CHSTAT_W{1'b0}};
    end
  end

  assign loop_commit_done = done;
  assign loop_commit_err = err;
  assign loop_pending = pending;
  assign loop_status_rd_data = status;

  assign loop_seek_start = (state == KAP_LOOP_SCHED_SEEK) && !cgen_seek_busy;
  assign loop_seek_mode = stg_mode;
  assign loop_seek_g1_poly = host_stg[ST_G1_POLY_LSB+:KAP_LFSR_W];
  assign loop_seek_g2_poly = host_stg[ST_G2_POLY_LSB+:KAP_LFSR_W];
  assign loop_seek_g1_init = host_stg[ST_G1_INIT_LSB+:KAP_LFSR_W];
  assign loop_seek_g2_init = host_stg[ST_G2_INIT_LSB+:KAP_LFSR_W];
  assign loop_seek_g1_mask = host_stg[ST_G1_MASK_LSB+:KAP_LFSR_W];
  assign loop_seek_g2_mask = host_stg[ST_G2_MASK_LSB+:KAP_LFSR_W];
  assign loop_seek_nz_g1_mask = host_stg[ST_NZ_G1_MASK_LSB+:KAP_LFSR_W];
  assign loop_seek_nz_g2_mask = host_stg[ST_NZ_G2_MASK_LSB+:KAP_LFSR_W];
  assign loop_seek_chip = seek_chip;

endmodule
