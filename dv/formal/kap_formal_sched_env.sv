// Proof harness for the commit scheduler: pending flags, commit lifetime, latency
module kap_formal_sched_env (
    clk,
    rst_n,
    commit_request,
    commit_ch,
    commit_kind,
    stg,
    era,
    seek_finish,
    seek_g1_state,
    seek_g2_state,
    seek_win,
    seek_nwin,
    active,
    issue,
    issue_ch,
    land_choice,
    free_land_valid,
    free_land_ch,
    free_land_seq,
    free_inflight_valid,
    free_inflight_ch,
    status_ch,
    carr_lock,
    code_lock,
    bit_sync,
    pick
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  parameter CHANNELS = 2;
  parameter FREE_LANDING = 0;
  parameter CHECK_LATENCY = 0;

  localparam LAND_STAGE = 3;
  localparam AGE_W = 9;

  input wire clk;
  input wire rst_n;
  input wire commit_request;
  input wire [KAP_CH_W-1:0] commit_ch;
  input wire [KAP_KIND_W-1:0] commit_kind;
  input wire [STG_W-1:0] stg;
  input wire [KAP_ERA_W-1:0] era;
  input wire seek_finish;
  input wire [KAP_LFSR_W-1:0] seek_g1_state;
  input wire [KAP_LFSR_W-1:0] seek_g2_state;
  input wire [3:0] seek_win;
  input wire [2:0] seek_nwin;
  input wire [CHANNELS-1:0] active;
  input wire issue;
  input wire [KAP_CH_W-1:0] issue_ch;
  input wire land_choice;
  input wire free_land_valid;
  input wire [KAP_CH_W-1:0] free_land_ch;
  input wire [KAP_SEQ_W-1:0] free_land_seq;
  input wire [KAP_INFLIGHT-1:0] free_inflight_valid;
  input wire [KAP_INFLIGHT*KAP_CH_W-1:0] free_inflight_ch;
  input wire [KAP_CH_W-1:0] status_ch;
  input wire [CHANNELS-1:0] carr_lock;
  input wire [CHANNELS-1:0] code_lock;
  input wire [CHANNELS-1:0] bit_sync;
  input wire pick;

  localparam [KAP_CH_W:0] CHANNEL_COUNT = CHANNELS;

  // Scheduler states
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] IDLE = KAP_LOOP_SCHED_IDLE;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] PRODUCT = KAP_LOOP_SCHED_PRODUCT;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] INC_SUM = KAP_LOOP_SCHED_INC_SUM;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] CHECK = KAP_LOOP_SCHED_CHECK;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] PROPAGATE = KAP_LOOP_SCHED_PROPAGATE;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] PHASE_SUM = KAP_LOOP_SCHED_PHASE_SUM;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] FOLD = KAP_LOOP_SCHED_FOLD;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] WRAP = KAP_LOOP_SCHED_WRAP;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] SEEK = KAP_LOOP_SCHED_SEEK;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] SEEK_WAIT = KAP_LOOP_SCHED_SEEK_WAIT;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] DECIDE = KAP_LOOP_SCHED_DECIDE;
  localparam [KAP_LOOP_SCHED_STATE_W-1:0] REFUSE = KAP_LOOP_SCHED_REFUSE;

  // Cycles from the commit to each step of the longest path
  localparam integer AGE_PRODUCT = 1;
  localparam integer AGE_INC_SUM = AGE_PRODUCT + KAP_LOOP_INC_STEPS;
  localparam integer AGE_CHECK = AGE_INC_SUM + KAP_LOOP_CPA_CHUNKS;
  localparam integer AGE_PROPAGATE = AGE_CHECK + 1;
  localparam integer AGE_PHASE_SUM = AGE_PROPAGATE + KAP_LOOP_HO_STEPS;
  localparam integer AGE_FOLD = AGE_PHASE_SUM + KAP_LOOP_CPA_CHUNKS;
  localparam integer AGE_WRAP = AGE_FOLD + KAP_LOOP_FOLD_STEPS;
  localparam integer AGE_SEEK = AGE_WRAP + 1;
  localparam integer AGE_DECIDE = AGE_SEEK + 1 + KAP_LOOP_SEEK_BUDGET;

  // Reset in the first cycle, free afterwards
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Host: a new commit once the last one has its done pulse
  reg  outstanding = 1'b0;
  wire loop_commit_done;
  wire loop_commit_err;
  wire host_commit_valid = commit_request && (!outstanding || loop_commit_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (host_commit_valid) begin
      outstanding <= 1'b1;
    end else if (loop_commit_done) begin
      outstanding <= 1'b0;
    end
  end

  // Seek engine: done between one and KAP_LOOP_SEEK_BUDGET cycles after its
  // start, busy until then
  wire loop_seek_start;
  reg seeking = 1'b0;
  reg [AGE_W-1:0] seek_age = {AGE_W{1'b0}};
  wire cgen_seek_done = seeking && (seek_finish || (seek_age == KAP_LOOP_SEEK_BUDGET));
  wire cgen_seek_busy = seeking && !cgen_seek_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      seeking <= 1'b0;
    end else if (loop_seek_start) begin
      seeking  <= 1'b1;
      seek_age <= 1;
    end else if (cgen_seek_done) begin
      seeking <= 1'b0;
    end else if (seeking) begin
      seek_age <= seek_age + 1'b1;
    end
  end

  // Correlator slot windows of KAP_INFLIGHT cycles. A window reads the pending
  // flag and the shadow entry in its first cycle and may land in its fourth.
  // Stage KAP_INFLIGHT is the cycle after a window, which a new window of the
  // same channel may not overlap. With FREE_LANDING set, landings and
  // in-flight channels come from free inputs instead.
  wire [SHADOW_W-1:0] loop_shadow_rd_data;
  wire [CHANNELS-1:0] loop_pending;
  reg [KAP_INFLIGHT:1] stage_valid = {KAP_INFLIGHT{1'b0}};
  reg [KAP_INFLIGHT*KAP_CH_W-1:0] stage_ch = {(KAP_INFLIGHT * KAP_CH_W) {1'b0}};
  reg [LAND_STAGE:1] stage_pending = {LAND_STAGE{1'b0}};
  reg [KAP_SEQ_W-1:0] seq_stage2 = {KAP_SEQ_W{1'b0}};
  reg [KAP_SEQ_W-1:0] seq_stage3 = {KAP_SEQ_W{1'b0}};
  reg issue_blocked;
  integer stage;

  always @* begin
    issue_blocked = ({1'b0, issue_ch} >= CHANNEL_COUNT);
    for (stage = 1; stage <= KAP_INFLIGHT; stage = stage + 1) begin
      if (stage_valid[stage] && (stage_ch[(stage-1)*KAP_CH_W+:KAP_CH_W] == issue_ch)) begin
        issue_blocked = 1'b1;
      end
    end
  end

  wire window_start = issue && !issue_blocked;
  wire pending_at_issue = window_start && ((loop_pending >> issue_ch) & 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= {KAP_INFLIGHT{1'b0}};
      stage_pending <= {LAND_STAGE{1'b0}};
    end else begin
      stage_valid   <= {stage_valid[KAP_INFLIGHT-1:1], window_start};
      stage_pending <= {stage_pending[LAND_STAGE-1:1], pending_at_issue};
    end
    stage_ch   <= {stage_ch[(KAP_INFLIGHT-1)*KAP_CH_W-1:0], issue_ch};
    seq_stage2 <= loop_shadow_rd_data[SH_SEQ_LSB+:KAP_SEQ_W];
    seq_stage3 <= seq_stage2;
  end

  wire model_land = stage_valid[LAND_STAGE] && stage_pending[LAND_STAGE] && land_choice;
  wire [KAP_CH_W-1:0] model_land_ch = stage_ch[(LAND_STAGE-1)*KAP_CH_W+:KAP_CH_W];
  wire [KAP_INFLIGHT-1:0] model_inflight_valid = {stage_valid[KAP_INFLIGHT-1:1], window_start};
  wire [KAP_INFLIGHT*KAP_CH_W-1:0] model_inflight_ch = {
    stage_ch[(KAP_INFLIGHT-1)*KAP_CH_W-1:0], issue_ch
  };

  wire corr_land_valid = FREE_LANDING ? free_land_valid : model_land;
  wire [KAP_CH_W-1:0] corr_land_ch = FREE_LANDING ? free_land_ch : model_land_ch;
  wire [KAP_SEQ_W-1:0] corr_land_seq = FREE_LANDING ? free_land_seq : seq_stage3;
  wire [KAP_INFLIGHT-1:0] corr_inflight_valid =
      FREE_LANDING ? free_inflight_valid : model_inflight_valid;
  wire [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch =
      FREE_LANDING ? free_inflight_ch : model_inflight_ch;

  kap_loop_sched #(
      .CHANNELS   (CHANNELS),
      .HAS_GLONASS(1)
  ) dut (
      .clk_core            (clk),
      .rst_core_n          (rst_n),
      .host_commit_valid   (host_commit_valid),
      .host_commit_ch      (commit_ch),
      .host_commit_kind    (commit_kind),
      .host_stg            (stg),
      .loop_commit_done    (loop_commit_done),
      .loop_commit_err     (loop_commit_err),
      .sp_era              (era),
      .loop_seek_start     (loop_seek_start),
      .loop_seek_mode      (),
      .loop_seek_g1_poly   (),
      .loop_seek_g2_poly   (),
      .loop_seek_g1_init   (),
      .loop_seek_g2_init   (),
      .loop_seek_g1_mask   (),
      .loop_seek_g2_mask   (),
      .loop_seek_nz_g1_mask(),
      .loop_seek_nz_g2_mask(),
      .loop_seek_chip      (),
      .cgen_seek_busy      (cgen_seek_busy),
      .cgen_seek_done      (cgen_seek_done),
      .cgen_seek_g1_state  (seek_g1_state),
      .cgen_seek_g2_state  (seek_g2_state),
      .cgen_seek_win       (seek_win),
      .cgen_seek_nwin      (seek_nwin),
      .corr_shadow_rd_en   (window_start),
      .corr_shadow_rd_ch   (issue_ch),
      .loop_shadow_rd_data (loop_shadow_rd_data),
      .loop_pending        (loop_pending),
      .corr_land_valid     (corr_land_valid),
      .corr_land_ch        (corr_land_ch),
      .corr_land_seq       (corr_land_seq),
      .corr_ch_active      (active),
      .corr_inflight_valid (corr_inflight_valid),
      .corr_inflight_ch    (corr_inflight_ch),
      .host_status_rd_ch   (status_ch),
      .loop_status_rd_data (),
      .loop_carr_lock      (carr_lock),
      .loop_code_lock      (code_lock),
      .loop_bit_sync       (bit_sync)
  );

  // Decisions as the scheduler takes them
  wire decide_write = dut.decide_write;
  wire decide_cancel = dut.decide_cancel;
  wire [KAP_CH_W-1:0] decide_ch = dut.commit_ch;
  wire [KAP_SEQ_W-1:0] decide_seq = dut.next_seq;
  wire decide_any = decide_write || decide_cancel;

  // Previous cycle
  reg last_ok = 1'b0;
  reg last_write = 1'b0;
  reg last_cancel = 1'b0;

  always @(posedge clk) begin
    last_ok <= rst_n && started;
    last_write <= decide_write;
    last_cancel <= decide_cancel;
  end

  // Per-channel flags: the sequence number recorded at the last accepted
  // commit, and what happened to the channel in the previous cycle
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [KAP_CH_W-1:0] index = channel;
      wire written = decide_write && (decide_ch == index);
      wire cancelled = decide_cancel && (decide_ch == index);
      wire pending = loop_pending[channel];
      wire [KAP_SEQ_W-1:0] held_seq = dut.seq[channel*KAP_SEQ_W+:KAP_SEQ_W];
      wire [KAP_KIND_W-1:0] held_kind = dut.pending_kind[channel*KAP_KIND_W+:KAP_KIND_W];
      reg [KAP_SEQ_W-1:0] recorded = {KAP_SEQ_W{1'b0}};
      wire landed = corr_land_valid && (corr_land_ch == index) && (corr_land_seq == recorded);
      reg last_pending = 1'b0;
      reg last_written = 1'b0;
      reg last_cancelled = 1'b0;
      reg last_landed = 1'b0;

      always @(posedge clk) begin
        if (!rst_n) begin
          recorded <= {KAP_SEQ_W{1'b0}};
        end else if (written) begin
          recorded <= decide_seq;
        end
        last_pending <= pending;
        last_written <= written;
        last_cancelled <= cancelled;
        last_landed <= landed;
      end

      always @* begin
        if (rst_n && started) begin
          a_seq_next : assert (!written || (decide_seq == recorded + 1'b1));
          a_seq_recorded : assert (held_seq == recorded);
          a_cancel_start :
          assert (!cancelled || (pending && (dut.commit_kind == KAP_KIND_STOP) &&
                                 ((held_kind == KAP_KIND_START) ||
                                  (held_kind == KAP_KIND_START_HO))));
          if (last_ok) begin
            a_pending_set_by_decision : assert (pending || !last_written);
            a_pending_rise : assert (!pending || last_pending || last_written);
            a_pending_fall : assert (pending || !last_pending || last_landed || last_cancelled);
          end
          if (FREE_LANDING) begin
            c_set_and_land : cover (written && landed);
          end
          c_land : cover (landed && !written);
        end
      end
    end
  endgenerate

  // Tracked commit. One accepted commit is followed from its decision: its
  // channel stays pending until the landing with its sequence number, then
  // stays clear, unless a later decision on the channel replaces or cancels it.
  localparam TRACK_IDLE = 2'd0;
  localparam TRACK_PENDING = 2'd1;
  localparam TRACK_LANDED = 2'd2;

  reg [1:0] track_state = TRACK_IDLE;
  reg [KAP_CH_W-1:0] track_ch = {KAP_CH_W{1'b0}};
  reg [KAP_SEQ_W-1:0] track_seq = {KAP_SEQ_W{1'b0}};
  wire track_pending = (loop_pending >> track_ch) & 1'b1;
  wire [KAP_SEQ_W-1:0] track_held_seq = dut.seq >> (track_ch * KAP_SEQ_W);
  wire track_land = corr_land_valid && (corr_land_ch == track_ch);
  wire track_replaced = decide_any && (decide_ch == track_ch);

  always @(posedge clk) begin
    if (!rst_n) begin
      track_state <= TRACK_IDLE;
    end else if (track_state == TRACK_IDLE) begin
      if (decide_write && pick) begin
        track_state <= TRACK_PENDING;
        track_ch <= decide_ch;
        track_seq <= decide_seq;
      end
    end else if (track_replaced) begin
      track_state <= TRACK_IDLE;
    end else if ((track_state == TRACK_PENDING) && track_land && (corr_land_seq == track_seq)) begin
      track_state <= TRACK_LANDED;
    end
  end

  always @* begin
    if (rst_n && started) begin
      if (track_state == TRACK_PENDING) begin
        a_track_pending : assert (track_pending && (track_held_seq == track_seq));
        if (!FREE_LANDING) begin
          a_track_land_seq : assert (!track_land || (corr_land_seq == track_seq));
        end
      end
      if (track_state == TRACK_LANDED) begin
        a_track_clear : assert (!track_pending);
        if (!FREE_LANDING) begin
          a_track_once : assert (!track_land);
        end
      end
      c_track_landed : cover ((track_state == TRACK_LANDED) && !track_replaced);
    end
  end

  // Responses: a decision is answered the next cycle, and every commit once
  reg [AGE_W-1:0] age = {AGE_W{1'b0}};

  always @(posedge clk) begin
    if (host_commit_valid) begin
      age <= 1;
    end else if (outstanding && (age != {AGE_W{1'b1}})) begin
      age <= age + 1'b1;
    end
  end

  always @* begin
    if (rst_n && started) begin
      a_done_needs_commit : assert (!loop_commit_done || outstanding);
      a_err_with_done : assert (!loop_commit_err || loop_commit_done);
      if (last_ok && (last_write || last_cancel)) begin
        a_decision_answered : assert (loop_commit_done && !loop_commit_err);
      end
      if (CHECK_LATENCY) begin
        a_done_in_time :
        assert (!outstanding || loop_commit_done || (age < KAP_LOOP_COMMIT_CYCLES_MAX));
        c_handoff_done : cover (loop_commit_done && !loop_commit_err && (age > AGE_SEEK));
      end
    end
  end

  // Induction lemmas, in three groups: the scheduler's own state (legal state
  // and step count, host and seek handshakes, the next sequence number, the
  // one-hot channel and kind classes kept beside commit_ch and commit_kind), the
  // correlator model (windows of one channel never overlap, and a window that
  // found the flag set carries the recorded sequence number and still sees the
  // flag), and the cycles spent so far on the commit in each state.

  wire [KAP_LOOP_SCHED_STATE_W-1:0] state = dut.state;
  wire [KAP_LOOP_STEP_W-1:0] count = dut.count;
  wire busy_ch_valid = ({1'b0, dut.commit_ch} < CHANNEL_COUNT);
  wire [KAP_SEQ_W-1:0] busy_ch_seq = dut.seq >> (dut.commit_ch * KAP_SEQ_W);
  wire [KAP_MAX_CHANNELS-1:0] busy_ch_bit =
      {{(KAP_MAX_CHANNELS - 1) {1'b0}}, 1'b1} << dut.commit_ch;
  wire busy_update = (dut.commit_kind == KAP_KIND_RECONF) || (dut.commit_kind == KAP_KIND_RETUNE);
  wire busy_start = (dut.commit_kind == KAP_KIND_START) || (dut.commit_kind == KAP_KIND_START_HO);
  wire busy_stop = (dut.commit_kind == KAP_KIND_STOP);

  always @* begin
    if (rst_n && started) begin
      a_lemma_state : assert (state <= REFUSE);
      a_lemma_count :
      assert (((state != PRODUCT) || (count < KAP_LOOP_INC_STEPS)) &&
              ((state != INC_SUM) || (count < KAP_LOOP_CPA_CHUNKS)) &&
              ((state != PROPAGATE) || (count < KAP_LOOP_HO_STEPS)) &&
              ((state != PHASE_SUM) || (count < KAP_LOOP_CPA_CHUNKS)) &&
              ((state != FOLD) || (count < KAP_LOOP_FOLD_STEPS)));
      a_lemma_outstanding : assert (outstanding == ((state != IDLE) || loop_commit_done));
      a_lemma_done_idle : assert (!loop_commit_done || (state == IDLE));
      a_lemma_seeking :
      assert ((seeking == (state == SEEK_WAIT)) &&
              (!seeking || ((seek_age != 0) && (seek_age <= KAP_LOOP_SEEK_BUDGET))));
      a_lemma_busy_ch : assert ((state == IDLE) || (state == REFUSE) || busy_ch_valid);
      a_lemma_next_seq :
      assert ((state == IDLE) || !busy_ch_valid || (dut.next_seq == busy_ch_seq + 1'b1));
      a_lemma_commit_sel : assert (dut.commit_sel == busy_ch_bit[CHANNELS-1:0]);
      a_lemma_new_kind :
      assert ((dut.new_is_update == busy_update) && (dut.new_is_start == busy_start) &&
              (dut.new_is_stop == busy_stop));
    end
  end

  genvar stage_index;
  genvar other_index;
  generate
    if (!FREE_LANDING) begin : g_model_lemmas
      for (
          stage_index = 1; stage_index <= KAP_INFLIGHT; stage_index = stage_index + 1
      ) begin : g_stage
        wire [KAP_CH_W-1:0] stage_channel = stage_ch[(stage_index-1)*KAP_CH_W+:KAP_CH_W];
        wire stage_pending_now = (loop_pending >> stage_channel) & 1'b1;
        wire [KAP_SEQ_W-1:0] stage_seq = dut.seq >> (stage_channel * KAP_SEQ_W);

        always @* begin
          if (rst_n && started) begin
            a_lemma_stage_channel :
            assert (!stage_valid[stage_index] || ({1'b0, stage_channel} < CHANNEL_COUNT));
          end
        end

        for (
            other_index = stage_index + 1;
            other_index <= KAP_INFLIGHT;
            other_index = other_index + 1
        ) begin : g_other
          always @* begin
            if (rst_n && started) begin
              a_lemma_apart :
              assert (!(stage_valid[stage_index] && stage_valid[other_index] &&
                        (stage_channel ==
                         stage_ch[(other_index-1)*KAP_CH_W+:KAP_CH_W])));
            end
          end
        end

        if (stage_index <= LAND_STAGE) begin : g_carried
          wire [KAP_SEQ_W-1:0] carried_seq =
              (stage_index == 1) ? dut.u_shadow.g_array.rd_word[SH_SEQ_LSB+:KAP_SEQ_W] :
              (stage_index == 2) ? seq_stage2 : seq_stage3;

          always @* begin
            if (rst_n && started) begin
              a_lemma_carried :
              assert (!stage_pending[stage_index] ||
                      (stage_valid[stage_index] && stage_pending_now &&
                       (carried_seq == stage_seq)));
            end
          end
        end
      end

      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_entry
        always @* begin
          if (rst_n && started) begin
            a_lemma_entry :
            assert (!loop_pending[channel] ||
                    (dut.u_shadow.g_array.mem[channel][SH_SEQ_LSB+:KAP_SEQ_W] ==
                     dut.seq[channel*KAP_SEQ_W+:KAP_SEQ_W]));
          end
        end
      end
    end
  endgenerate

  // Stage of the committing channel's slot window, KAP_INFLIGHT when it has none
  reg [3:0] busy_stage;
  integer window_stage;

  always @* begin
    busy_stage = KAP_INFLIGHT;
    for (window_stage = KAP_INFLIGHT - 1; window_stage >= 0; window_stage = window_stage - 1) begin
      if (corr_inflight_valid[window_stage] &&
          (corr_inflight_ch[window_stage*KAP_CH_W+:KAP_CH_W] == dut.commit_ch)) begin
        busy_stage = window_stage;
      end
    end
  end

  always @* begin
    if (CHECK_LATENCY && rst_n && started) begin
      a_lemma_age :
      assert (((state != PRODUCT) || (age == AGE_PRODUCT + count)) &&
              ((state != INC_SUM) || (age == AGE_INC_SUM + count)) &&
              ((state != CHECK) || (age == AGE_CHECK)) &&
              ((state != PROPAGATE) || (age == AGE_PROPAGATE + count)) &&
              ((state != PHASE_SUM) || (age == AGE_PHASE_SUM + count)) &&
              ((state != FOLD) || (age == AGE_FOLD + count)) &&
              ((state != WRAP) || (age == AGE_WRAP)) &&
              ((state != SEEK) || (age == AGE_PROPAGATE) || (age == AGE_SEEK)) &&
              ((state != SEEK_WAIT) || (age == AGE_PROPAGATE + seek_age) ||
               (age == AGE_SEEK + seek_age)) &&
              ((state != DECIDE) || (age <= AGE_DECIDE + busy_stage)) &&
              ((state != REFUSE) || (age == AGE_PRODUCT) || (age == AGE_PROPAGATE)));
    end
  end

endmodule
