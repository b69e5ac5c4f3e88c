// Correlator bank. Each block from the sample port starts a pass that issues
// one channel slot per cycle; a slot reads the channel word, the shadow entry
// and the update slot, and ten pipeline stages later every state it touched is
// written back. The channel word is read a cycle before its slot issues. The
// next block is taken in the last issue cycle of a pass, and a pass is padded
// to the pipeline depth so that no channel is read before its own write-back.
module kap_corr #(
    parameter CHANNELS    = 64,
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    sp_blk_corr_valid,
    corr_blk_ready,
    sp_blk_data,
    sp_blk_count,
    sp_blk_gap,
    sp_blk_era,
    corr_shadow_rd_en,
    corr_shadow_rd_ch,
    loop_shadow_rd_data,
    loop_pending,
    corr_land_valid,
    corr_land_ch,
    corr_land_seq,
    corr_land_late,
    corr_ch_active,
    corr_ch_loss,
    corr_inflight_valid,
    corr_inflight_ch,
    loop_upd_wr,
    loop_upd_ch,
    loop_upd_data,
    corr_dump_valid,
    corr_dump_data,
    loop_dq_full,
    host_latch_armed,
    host_latch_t,
    host_latch_seq,
    corr_latch_wr,
    corr_latch_ch,
    corr_latch_data,
    corr_latch_done,
    corr_latch_late,
    corr_latch_done_seq,
    corr_evt_dump_drop,
    corr_evt_loop_late,
    corr_evt_start_late
);

  `include "kap_defs.vh"
  `include "kap_cgen.vh"
  `include "kap_corr.vh"

  localparam PASS_LEN = (CHANNELS > CORR_PIPE_DEPTH) ? CHANNELS : CORR_PIPE_DEPTH;
  localparam [31:0] PASS_LAST_WIDE = PASS_LEN - 1;
  localparam [31:0] CHANNELS_WIDE = CHANNELS;
  localparam [CORR_SLOT_W-1:0] PASS_LAST = PASS_LAST_WIDE[CORR_SLOT_W-1:0];
  localparam [CORR_SLOT_W-1:0] SLOT_CHANNELS = CHANNELS_WIDE[CORR_SLOT_W-1:0];
  localparam STAGES = CORR_PIPE_DEPTH;
  localparam WINDOW_W = KAP_CGEN_WIN_W + KAP_CGEN_NWIN_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire sp_blk_corr_valid;
  output wire corr_blk_ready;
  input wire [KAP_BLK_W-1:0] sp_blk_data;
  input wire [KAP_COUNT_W-1:0] sp_blk_count;
  input wire sp_blk_gap;
  input wire [KAP_ERA_W-1:0] sp_blk_era;
  output wire corr_shadow_rd_en;
  output wire [KAP_CH_W-1:0] corr_shadow_rd_ch;
  input wire [SHADOW_W-1:0] loop_shadow_rd_data;
  input wire [CHANNELS-1:0] loop_pending;
  output wire corr_land_valid;
  output wire [KAP_CH_W-1:0] corr_land_ch;
  output wire [KAP_SEQ_W-1:0] corr_land_seq;
  output wire corr_land_late;
  output wire [CHANNELS-1:0] corr_ch_active;
  output wire [CHANNELS-1:0] corr_ch_loss;
  output wire [KAP_INFLIGHT-1:0] corr_inflight_valid;
  output wire [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  input wire loop_upd_wr;
  input wire [KAP_CH_W-1:0] loop_upd_ch;
  input wire [LUPD_W-1:0] loop_upd_data;
  output wire corr_dump_valid;
  output wire [DUMP_W-1:0] corr_dump_data;
  input wire loop_dq_full;
  input wire host_latch_armed;
  input wire [KAP_COUNT_W-1:0] host_latch_t;
  input wire [7:0] host_latch_seq;
  output wire corr_latch_wr;
  output wire [KAP_CH_W-1:0] corr_latch_ch;
  output wire [LATCH_W-1:0] corr_latch_data;
  output wire corr_latch_done;
  output wire corr_latch_late;
  output wire [7:0] corr_latch_done_seq;
  output wire corr_evt_dump_drop;
  output wire corr_evt_loop_late;
  output wire corr_evt_start_late;

  genvar channel;
  genvar stage;
  genvar lane;

  // Pass control
  reg busy;
  reg [CORR_SLOT_W-1:0] slot;
  reg ready;
  reg issue_buffer;
  reg fill_buffer;
  wire last_issue;
  wire accept;
  wire valid_s0;
  wire [KAP_CH_W-1:0] ch_s0;

  assign last_issue = busy && (slot == PASS_LAST);
  assign accept = sp_blk_corr_valid && ready;
  assign valid_s0 = busy && (slot < SLOT_CHANNELS);
  assign ch_s0 = slot[KAP_CH_W-1:0];

  // The ready output comes straight from a flop because the sample port
  // loads its next block on it. The flop holds what !busy || last_issue
  // will be in the next cycle, so blocks are taken in the same cycles as
  // with a decoded ready.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      busy <= 1'b0;
      slot <= {CORR_SLOT_W{1'b0}};
      ready <= 1'b1;
      issue_buffer <= 1'b0;
      fill_buffer <= 1'b0;
    end else if (accept) begin
      busy <= 1'b1;
      slot <= {CORR_SLOT_W{1'b0}};
      ready <= (PASS_LAST == {CORR_SLOT_W{1'b0}});
      issue_buffer <= fill_buffer;
      fill_buffer <= !fill_buffer;
    end else if (last_issue) begin
      busy  <= 1'b0;
      ready <= 1'b1;
    end else if (busy) begin
      slot  <= slot + 1'b1;
      ready <= (slot == PASS_LAST - 1'b1);
    end
  end

  assign corr_blk_ready = ready;

  // Word reads run one cycle ahead of the slot so that the word leaves a flop
  // in stage 1. The word of a channel is written back in stage 4, at least
  // five cycles before the next pass reads it again.
  wire word_rd_en;
  wire [KAP_CH_W-1:0] word_rd_ch;
  wire [CORR_SLOT_W-1:0] slot_after = slot + 1'b1;

  assign word_rd_en = accept || (busy && (slot_after < SLOT_CHANNELS));
  assign word_rd_ch = accept ? {KAP_CH_W{1'b0}} : slot_after[KAP_CH_W-1:0];

  // Block buffers. A pass reads its block until its last slot leaves stage 6,
  // which is before the block after next can overwrite it.
  reg [KAP_BLK_W-1:0] buffer_data[0:1];
  reg [KAP_COUNT_W-1:0] buffer_count[0:1];
  reg [KAP_COUNT_W-4:0] buffer_count_next[0:1];
  reg [1:0] buffer_count_last;
  reg [KAP_ERA_W-1:0] buffer_era[0:1];
  reg [2:0] buffer_latch_lane[0:1];
  reg [7:0] buffer_latch_seq[0:1];
  reg [1:0] buffer_gap;
  reg [1:0] buffer_latch_hit;
  reg [1:0] buffer_latch_late;

  always @(posedge clk_core) begin
    if (accept) begin
      buffer_data[fill_buffer] <= sp_blk_data;
      buffer_count[fill_buffer] <= sp_blk_count;
      buffer_era[fill_buffer] <= sp_blk_era;
      buffer_latch_seq[fill_buffer] <= host_latch_seq;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      buffer_gap <= 2'b00;
    end else if (accept) begin
      buffer_gap[fill_buffer] <= sp_blk_gap;
    end
  end

  // Block count over eight plus one, for the window compares of the start
  // times and the latch time. We form it in the cycle after the block is
  // taken, so it is ready when the first slot of the pass reaches stage 1.
  localparam GROUP_W = KAP_COUNT_W - 3;
  localparam GROUP_LOW_W = GROUP_W / 2;
  localparam GROUP_HIGH_W = GROUP_W - GROUP_LOW_W;

  reg latch_check;
  reg [KAP_COUNT_W-1:0] check_count;
  wire [GROUP_LOW_W:0] check_low_next;
  wire [GROUP_HIGH_W-1:0] check_high;
  wire [GROUP_HIGH_W-1:0] check_high_next;

  always @(posedge clk_core) begin
    if (accept) begin
      check_count <= sp_blk_count;
    end
  end

  // Carry-select increment, both halves side by side
  assign check_low_next = {1'b0, check_count[3+:GROUP_LOW_W]} + 1'b1;
  assign check_high = check_count[KAP_COUNT_W-1-:GROUP_HIGH_W];
  assign check_high_next = check_high + 1'b1;

  always @(posedge clk_core) begin
    if (latch_check) begin
      buffer_count_next[issue_buffer] <= {
        check_low_next[GROUP_LOW_W] ? check_high_next : check_high, check_low_next[GROUP_LOW_W-1:0]
      };
      buffer_count_last[issue_buffer] <= &check_count[KAP_COUNT_W-1:3];
    end
  end

  // The host drops its arm only after the pass, when the next block may have
  // been taken already, so we keep the sequence number of the arm we decided
  // and never decide it twice.
  reg latch_taken;
  reg [7:0] latch_taken_seq;
  wire latch_new;

  assign latch_new = host_latch_armed && !(latch_taken && (host_latch_seq == latch_taken_seq));

  // The latch time is placed in the block two cycles after the block is
  // taken, from flops, because the compare does not fit behind the ports.
  // Blocks are at least ten cycles apart and the outcome is first read in
  // stage 4, so the later decision is never seen.
  reg latch_check_new;
  reg latch_decide;
  reg latch_decide_new;
  reg latch_seq_kept;
  reg [KAP_COUNT_W-1:0] latch_time;
  wire [7:0] latch_decide_seq = buffer_latch_seq[issue_buffer];
  wire latch_past;
  wire latch_in_block;
  wire [2:0] latch_lane;
  wire latch_hit;
  wire latch_late;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      latch_check <= 1'b0;
      latch_check_new <= 1'b0;
      latch_decide <= 1'b0;
      latch_decide_new <= 1'b0;
      latch_seq_kept <= 1'b0;
    end else begin
      latch_check <= accept;
      latch_check_new <= accept && latch_new;
      latch_decide <= latch_check;
      latch_decide_new <= latch_check_new;
      latch_seq_kept <= (host_latch_seq == latch_decide_seq);
    end
  end

  always @(posedge clk_core) begin
    if (accept) begin
      latch_time <= host_latch_t;
    end
  end

  kap_corr_window u_latch_window (
      .value    (latch_time),
      .base     (check_count),
      .base_next(buffer_count_next[issue_buffer]),
      .base_last(buffer_count_last[issue_buffer]),
      .past     (latch_past),
      .in_block (latch_in_block),
      .lane     (latch_lane)
  );

  assign latch_hit  = latch_decide_new && latch_in_block;
  assign latch_late = latch_decide_new && latch_past;

  // A decided arm stays taken only while the host has shown its sequence
  // number in every cycle since the block, as if it had been decided then.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      latch_taken <= 1'b0;
      latch_taken_seq <= 8'd0;
    end else if (latch_hit || latch_late) begin
      latch_taken <= latch_seq_kept && (host_latch_seq == latch_decide_seq);
      latch_taken_seq <= latch_decide_seq;
    end else if (host_latch_seq != latch_taken_seq) begin
      latch_taken <= 1'b0;
    end
  end

  always @(posedge clk_core) begin
    if (latch_decide) begin
      buffer_latch_lane[issue_buffer] <= latch_lane;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      buffer_latch_hit  <= 2'b00;
      buffer_latch_late <= 2'b00;
    end else if (latch_decide) begin
      buffer_latch_hit[issue_buffer]  <= latch_hit;
      buffer_latch_late[issue_buffer] <= latch_late;
    end
  end

  // Slot pipeline: valid, channel, block buffer and end of pass per stage
  reg [STAGES-1:1] valid_pipe;
  reg [6:1] end_pipe;
  reg [6:1] buffer_pipe;
  reg [(STAGES-1)*KAP_CH_W-1:0] ch_pipe;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      valid_pipe <= {(STAGES - 1) {1'b0}};
      end_pipe <= 6'd0;
      buffer_pipe <= 6'd0;
      ch_pipe <= {((STAGES - 1) * KAP_CH_W) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:1], valid_s0};
      end_pipe <= {end_pipe[5:1], last_issue};
      buffer_pipe <= {buffer_pipe[5:1], issue_buffer};
      ch_pipe <= {ch_pipe[(STAGES-2)*KAP_CH_W-1:0], ch_s0};
    end
  end

  wire valid_s1 = valid_pipe[1];
  wire valid_s3 = valid_pipe[3];
  wire valid_s4 = valid_pipe[4];
  wire valid_s6 = valid_pipe[6];
  wire valid_s9 = valid_pipe[9];
  wire [KAP_CH_W-1:0] ch_s3 = ch_pipe[2*KAP_CH_W+:KAP_CH_W];
  wire [KAP_CH_W-1:0] ch_s4 = ch_pipe[3*KAP_CH_W+:KAP_CH_W];
  wire [KAP_CH_W-1:0] ch_s5 = ch_pipe[4*KAP_CH_W+:KAP_CH_W];
  wire [KAP_CH_W-1:0] ch_s6 = ch_pipe[5*KAP_CH_W+:KAP_CH_W];
  wire [KAP_CH_W-1:0] ch_s9 = ch_pipe[8*KAP_CH_W+:KAP_CH_W];
  wire buffer_s1 = buffer_pipe[1];
  wire buffer_s4 = buffer_pipe[4];
  wire buffer_s6 = buffer_pipe[6];
  wire end_s6 = end_pipe[6];

  // Channel flags, all reset flops
  reg [CHANNELS-1:0] active;
  reg [CHANNELS-1:0] loss;
  reg [CHANNELS-1:0] first;
  reg [CHANNELS-1:0] update_due;
  reg [CHANNELS-1:0] present;
  reg [CHANNELS-1:0] written;
  wire [KAP_MAX_CHANNELS-1:0] active_wide;
  wire [KAP_MAX_CHANNELS-1:0] loss_wide;
  wire [KAP_MAX_CHANNELS-1:0] first_wide;
  wire [KAP_MAX_CHANNELS-1:0] due_wide;
  wire [KAP_MAX_CHANNELS-1:0] present_wide;
  wire [KAP_MAX_CHANNELS-1:0] written_wide;
  wire [KAP_MAX_CHANNELS-1:0] pending_wide;

  assign active_wide = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, active};
  assign loss_wide = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, loss};
  assign first_wide = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, first};
  assign due_wide = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, update_due};
  assign present_wide = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, present};
  assign written_wide = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, written};
  assign pending_wide = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, loop_pending};

  // Stage 1: flags sampled with the RAM reads
  reg active_s1;
  reg loss_s1;
  reg first_s1;
  reg due_s1;
  reg present_s1;
  reg written_s1;
  reg pending_s1;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      active_s1 <= 1'b0;
      loss_s1 <= 1'b0;
      first_s1 <= 1'b0;
      due_s1 <= 1'b0;
      present_s1 <= 1'b0;
      written_s1 <= 1'b0;
      pending_s1 <= 1'b0;
    end else begin
      active_s1 <= valid_s0 && active_wide[ch_s0];
      loss_s1 <= valid_s0 && loss_wide[ch_s0];
      first_s1 <= valid_s0 && first_wide[ch_s0];
      due_s1 <= valid_s0 && due_wide[ch_s0];
      present_s1 <= valid_s0 && present_wide[ch_s0];
      written_s1 <= valid_s0 && written_wide[ch_s0];
      pending_s1 <= valid_s0 && pending_wide[ch_s0];
    end
  end

  // RAMs: channel words, open sums and loop update slots
  wire [CW_W-1:0] word_s0;
  reg [CW_W-1:0] word_s1;
  wire [CW_W-1:0] word_next_s4;
  wire [CORR_SUMS_W-1:0] sums_s7;
  wire [CORR_SUMS_W-1:0] sums_close_s9;
  wire [CORR_SUMS_W-1:0] sums_open_s9;
  wire [LUPD_W-1:0] update_s1;

  kap_ram_1r1w #(
      .WIDTH (CW_W),
      .DEPTH (CHANNELS),
      .ADDR_W(KAP_CH_W)
  ) u_words (
      .clk    (clk_core),
      .wr_en  (valid_s4),
      .wr_addr(ch_s4),
      .wr_data(word_next_s4),
      .rd_en  (word_rd_en),
      .rd_addr(word_rd_ch),
      .rd_data(word_s0)
  );

  always @(posedge clk_core) begin
    word_s1 <= word_s0;
  end

  kap_ram_1r1w #(
      .WIDTH (CORR_SUMS_W),
      .DEPTH (CHANNELS),
      .ADDR_W(KAP_CH_W)
  ) u_sums (
      .clk    (clk_core),
      .wr_en  (valid_s9),
      .wr_addr(ch_s9),
      .wr_data(sums_open_s9),
      .rd_en  (valid_s6),
      .rd_addr(ch_s6),
      .rd_data(sums_s7)
  );

  kap_ram_1r1w #(
      .WIDTH (LUPD_W),
      .DEPTH (CHANNELS),
      .ADDR_W(KAP_CH_W)
  ) u_updates (
      .clk    (clk_core),
      .wr_en  (loop_upd_wr),
      .wr_addr(loop_upd_ch),
      .wr_data(loop_upd_data),
      .rd_en  (valid_s0),
      .rd_addr(ch_s0),
      .rd_data(update_s1)
  );

  assign corr_shadow_rd_en = valid_s0;
  assign corr_shadow_rd_ch = ch_s0;

  // Stages 1 and 2
  wire active_s3;
  wire pending_s3;
  wire pend_start_s3;
  wire start_s3;
  wire start_late_s3;
  wire epoch_s3;
  wire land_s3;
  wire land_reconf_s3;
  wire land_retune_s3;
  wire land_stop_s3;
  wire code_change_s3;
  wire jump_s3;
  wire update_clear_s3;
  wire loop_late_s3;
  wire loss_in_s3;
  wire loss_after_s3;
  wire active_after_s3;
  wire first_s3;
  wire due_s3;
  wire start_at_last_s3;
  wire [CORR_LANE_W-1:0] event_lane_s3;
  wire [CORR_POINTS*CORR_PICK_W-1:0] step_pick_s3;
  wire [CORR_POINTS-1:0] after_event_s3;
  wire [KAP_CHIP_W-1:0] chip_base_s3;
  wire [KAP_CHIP_W-1:0] len_old_s3;
  wire [KAP_CHIP_W-1:0] len_new_s3;
  wire [CORR_PHASE_W-1:0] rbase_s3;
  wire [CORR_THETA_W-1:0] theta_event_s3;
  wire [CORR_POINTS*CORR_PHASE_W-1:0] phase_old_s3;
  wire [CORR_POINTS*CORR_THETA_W-1:0] theta_old_s3;
  wire [CORR_WORD_W-1:0] inc_new_s3;
  wire [CORR_WORD_W-1:0] freq_new_s3;
  wire [CW_W-1:0] word_s3;
  wire [CW_CODE_W-1:0] code_staged_s3;
  wire [KAP_LOOP_PARAM_W-1:0] loop_staged_s3;
  wire [KAP_SEQ_W-1:0] seq_staged_s3;

  kap_corr_front #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_front (
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
      .valid_s1        (valid_s1),
      .active_s1       (active_s1),
      .pending_s1      (pending_s1),
      .present_s1      (present_s1),
      .loss_s1         (loss_s1),
      .first_s1        (first_s1),
      .due_s1          (due_s1),
      .written_s1      (written_s1),
      .word_s1         (word_s1),
      .shadow_s1       (loop_shadow_rd_data),
      .update_s1       (update_s1),
      .count_s1        (buffer_count[buffer_s1]),
      .count_next_s1   (buffer_count_next[buffer_s1]),
      .count_last_s1   (buffer_count_last[buffer_s1]),
      .era_s1          (buffer_era[buffer_s1]),
      .gap_s1          (buffer_gap[buffer_s1]),
      .active_s3       (active_s3),
      .pending_s3      (pending_s3),
      .pend_start_s3   (pend_start_s3),
      .start_s3        (start_s3),
      .start_late_s3   (start_late_s3),
      .epoch_s3        (epoch_s3),
      .land_s3         (land_s3),
      .land_reconf_s3  (land_reconf_s3),
      .land_retune_s3  (land_retune_s3),
      .land_stop_s3    (land_stop_s3),
      .code_change_s3  (code_change_s3),
      .jump_s3         (jump_s3),
      .update_clear_s3 (update_clear_s3),
      .loop_late_s3    (loop_late_s3),
      .loss_in_s3      (loss_in_s3),
      .loss_after_s3   (loss_after_s3),
      .active_after_s3 (active_after_s3),
      .first_s3        (first_s3),
      .due_s3          (due_s3),
      .start_at_last_s3(start_at_last_s3),
      .event_lane_s3   (event_lane_s3),
      .step_pick_s3    (step_pick_s3),
      .after_event_s3  (after_event_s3),
      .chip_base_s3    (chip_base_s3),
      .len_old_s3      (len_old_s3),
      .len_new_s3      (len_new_s3),
      .rbase_s3        (rbase_s3),
      .theta_event_s3  (theta_event_s3),
      .phase_old_s3    (phase_old_s3),
      .theta_old_s3    (theta_old_s3),
      .inc_new_s3      (inc_new_s3),
      .freq_new_s3     (freq_new_s3),
      .word_s3         (word_s3),
      .code_staged_s3  (code_staged_s3),
      .loop_staged_s3  (loop_staged_s3),
      .seq_staged_s3   (seq_staged_s3)
  );

  // Stage 3
  wire [CORR_POINTS*CORR_PHASE_W-1:0] phase_s4;
  wire [CORR_POINTS*CORR_THETA_W-1:0] theta_s4;
  wire [KAP_LANES-1:0] lane_new_s4;

  kap_corr_phase u_phase (
      .clk_core      (clk_core),
      .step_pick_s3  (step_pick_s3),
      .after_event_s3(after_event_s3),
      .code_change_s3(code_change_s3),
      .rbase_s3      (rbase_s3),
      .theta_event_s3(theta_event_s3),
      .phase_old_s3  (phase_old_s3),
      .theta_old_s3  (theta_old_s3),
      .inc_new_s3    (inc_new_s3),
      .freq_new_s3   (freq_new_s3),
      .phase_s4      (phase_s4),
      .theta_s4      (theta_s4),
      .lane_new_s4   (lane_new_s4)
  );

  // Landing, start and loop update outcomes, seen from stage 3
  assign corr_land_valid = land_s3 || start_late_s3;
  assign corr_land_ch = ch_s3;
  assign corr_land_seq = seq_staged_s3;
  assign corr_land_late = start_late_s3;
  assign corr_evt_start_late = start_late_s3;
  assign corr_evt_loop_late = loop_late_s3;

  // Stage 4
  wire first_next_s4;
  wire [WINDOW_W-1:0] window_old_s4;
  wire [WINDOW_W-1:0] window_new_s4;
  wire latch_wr_s5;
  wire [LATCH_W-1:0] latch_data_s5;
  wire dump_s5;
  wire [DP_P_I_LSB-1:0] dump_meta_s5;
  wire due_next_s5;
  wire [KAP_LANES-1:0] mask_close_s5;
  wire [KAP_LANES-1:0] mask_open_s5;
  wire fresh_close_s5;
  wire fresh_open_s5;

  kap_corr_next #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_next (
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
      .active_s3       (active_s3),
      .pending_s3      (pending_s3),
      .pend_start_s3   (pend_start_s3),
      .start_s3        (start_s3),
      .start_late_s3   (start_late_s3),
      .epoch_s3        (epoch_s3),
      .land_s3         (land_s3),
      .land_reconf_s3  (land_reconf_s3),
      .land_retune_s3  (land_retune_s3),
      .land_stop_s3    (land_stop_s3),
      .code_change_s3  (code_change_s3),
      .jump_s3         (jump_s3),
      .loss_in_s3      (loss_in_s3),
      .loss_after_s3   (loss_after_s3),
      .active_after_s3 (active_after_s3),
      .first_s3        (first_s3),
      .due_s3          (due_s3),
      .start_at_last_s3(start_at_last_s3),
      .event_lane_s3   (event_lane_s3),
      .chip_base_s3    (chip_base_s3),
      .len_old_s3      (len_old_s3),
      .len_new_s3      (len_new_s3),
      .theta_event_s3  (theta_event_s3),
      .inc_new_s3      (inc_new_s3),
      .freq_new_s3     (freq_new_s3),
      .word_s3         (word_s3),
      .code_staged_s3  (code_staged_s3),
      .loop_staged_s3  (loop_staged_s3),
      .seq_staged_s3   (seq_staged_s3),
      .valid_s4        (valid_s4),
      .ch_s4           (ch_s4),
      .count_s4        (buffer_count[buffer_s4][KAP_COUNT_W-1:3]),
      .latch_hit_s4    (buffer_latch_hit[buffer_s4]),
      .latch_lane_s4   (buffer_latch_lane[buffer_s4]),
      .latch_seq_s4    (buffer_latch_seq[buffer_s4]),
      .phase_s4        (phase_s4),
      .theta_s4        (theta_s4),
      .word_next_s4    (word_next_s4),
      .first_next_s4   (first_next_s4),
      .window_old_s4   (window_old_s4),
      .window_new_s4   (window_new_s4),
      .latch_wr_s5     (latch_wr_s5),
      .latch_data_s5   (latch_data_s5),
      .dump_s5         (dump_s5),
      .dump_meta_s5    (dump_meta_s5),
      .due_next_s5     (due_next_s5),
      .mask_close_s5   (mask_close_s5),
      .mask_open_s5    (mask_open_s5),
      .fresh_close_s5  (fresh_close_s5),
      .fresh_open_s5   (fresh_open_s5)
  );

  // Stages 4 to 8
  wire [KAP_LANES*2-1:0] half_s4;
  wire [KAP_LANES*CORR_TRIG_INDEX_W-1:0] trig_index_s4;

  generate
    for (lane = 0; lane < KAP_LANES; lane = lane + 1) begin : g_lane_bits
      assign half_s4[lane*2+:2] = phase_s4[lane*CORR_PHASE_W+CORR_FRAC_W-1+:2];
      assign trig_index_s4[lane*CORR_TRIG_INDEX_W+:CORR_TRIG_INDEX_W] =
          theta_s4[lane*CORR_THETA_W+CORR_TRIG_INDEX_LSB+:CORR_TRIG_INDEX_W];
    end
  endgenerate

  kap_corr_lanes u_lanes (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .half_s4       (half_s4),
      .trig_index_s4 (trig_index_s4),
      .lane_new_s4   (lane_new_s4),
      .window_old_s4 (window_old_s4),
      .window_new_s4 (window_new_s4),
      .samples_s4    (buffer_data[buffer_s4]),
      .mask_close_s5 (mask_close_s5),
      .mask_open_s5  (mask_open_s5),
      .fresh_close_s5(fresh_close_s5),
      .fresh_open_s5 (fresh_open_s5),
      .sums_s7       (sums_s7),
      .sums_close_s9 (sums_close_s9),
      .sums_open_s9  (sums_open_s9)
  );

  // Latch entries and the end of the pass
  assign corr_latch_wr = latch_wr_s5;
  assign corr_latch_ch = ch_s5;
  assign corr_latch_data = latch_data_s5;
  assign corr_latch_done = end_s6 && buffer_latch_hit[buffer_s6];
  assign corr_latch_late = end_s6 && buffer_latch_late[buffer_s6];
  assign corr_latch_done_seq = buffer_latch_seq[buffer_s6];

  // Dump fields wait for their sums
  reg [9:6] dump_pipe;
  reg [9:6] due_pipe;
  reg [DP_P_I_LSB-1:0] dump_meta_s6;
  reg [DP_P_I_LSB-1:0] dump_meta_s7;
  reg [DP_P_I_LSB-1:0] dump_meta_s8;
  reg [DP_P_I_LSB-1:0] dump_meta_s9;
  wire dump_s9;
  wire dump_drop_s9;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      dump_pipe <= 4'd0;
      due_pipe  <= 4'd0;
    end else begin
      dump_pipe <= {dump_pipe[8:6], dump_s5};
      due_pipe  <= {due_pipe[8:6], due_next_s5};
    end
  end

  always @(posedge clk_core) begin
    dump_meta_s6 <= dump_meta_s5;
    dump_meta_s7 <= dump_meta_s6;
    dump_meta_s8 <= dump_meta_s7;
    dump_meta_s9 <= dump_meta_s8;
  end

  assign dump_s9 = dump_pipe[9];
  assign dump_drop_s9 = dump_s9 && loop_dq_full;
  assign corr_dump_valid = dump_s9 && !loop_dq_full;
  assign corr_dump_data = {sums_close_s9, dump_meta_s9};
  assign corr_evt_dump_drop = dump_drop_s9;

  // Flag updates: active and loss by the end of stage 3, first and the written
  // mark with the word in stage 4, the update expectation once the dump is out
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_flags
      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          active[channel] <= 1'b0;
          loss[channel] <= 1'b0;
          present[channel] <= 1'b0;
          first[channel] <= 1'b0;
          written[channel] <= 1'b0;
          update_due[channel] <= 1'b0;
        end else begin
          if (valid_s3 && (ch_s3 == channel)) begin
            active[channel] <= active_after_s3;
            loss[channel]   <= loss_after_s3;
          end
          if (loop_upd_wr && (loop_upd_ch == channel)) begin
            present[channel] <= 1'b1;
          end else if (update_clear_s3 && (ch_s3 == channel)) begin
            present[channel] <= 1'b0;
          end
          if (valid_s4 && (ch_s4 == channel)) begin
            first[channel]   <= first_next_s4;
            written[channel] <= 1'b1;
          end
          if (valid_s9 && (ch_s9 == channel)) begin
            update_due[channel] <= due_pipe[9] && !dump_drop_s9;
          end
        end
      end
    end
  endgenerate

  assign corr_ch_active = active;
  assign corr_ch_loss   = loss;

  // In-flight window: stages 0 to 3
  generate
    for (stage = 0; stage < KAP_INFLIGHT; stage = stage + 1) begin : g_inflight
      if (stage == 0) begin : g_issue
        assign corr_inflight_valid[stage] = valid_s0;
        assign corr_inflight_ch[stage*KAP_CH_W+:KAP_CH_W] = ch_s0;
      end else if (stage < CORR_INFLIGHT_STAGES) begin : g_stage
        assign corr_inflight_valid[stage] = valid_pipe[stage];
        assign corr_inflight_ch[stage*KAP_CH_W+:KAP_CH_W] = ch_pipe[(stage-1)*KAP_CH_W+:KAP_CH_W];
      end else begin : g_unused
        assign corr_inflight_valid[stage] = 1'b0;
        assign corr_inflight_ch[stage*KAP_CH_W+:KAP_CH_W] = {KAP_CH_W{1'b0}};
      end
    end
  endgenerate

endmodule
