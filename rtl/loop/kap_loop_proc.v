// Loop processor control. Dumps are taken one at a time in queue order: the
// channel's loop state is read, the dump either initializes it or runs one
// tracking step, the NCO update goes to the correlator outside the channel's
// in-flight window, and the state is written back before the dump goes to
// the record writer. The per-channel lock indicators live here in flops.
module kap_loop_proc #(
    parameter CHANNELS = 64
) (
    clk_core,
    rst_core_n,
    loop_dq_empty,
    loop_dq_pop,
    loop_dq_data,
    corr_inflight_valid,
    corr_inflight_ch,
    loop_rec_start,
    loop_rec_busy,
    loop_rec_carr_lock,
    loop_rec_code_lock,
    loop_rec_bit_sync,
    loop_rec_nav_valid,
    loop_rec_nav_bit,
    loop_rec_cn0,
    loop_upd_wr,
    loop_upd_ch,
    loop_upd_data,
    loop_carr_lock,
    loop_code_lock,
    loop_bit_sync,
    loop_evt_lock_change
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire loop_dq_empty;
  output wire loop_dq_pop;
  input wire [DUMP_W-1:0] loop_dq_data;
  input wire [KAP_INFLIGHT-1:0] corr_inflight_valid;
  input wire [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  output wire loop_rec_start;
  input wire loop_rec_busy;
  output wire loop_rec_carr_lock;
  output wire loop_rec_code_lock;
  output wire loop_rec_bit_sync;
  output wire loop_rec_nav_valid;
  output wire loop_rec_nav_bit;
  output wire [KAP_LOOP_CN0_W-1:0] loop_rec_cn0;
  output wire loop_upd_wr;
  output wire [KAP_CH_W-1:0] loop_upd_ch;
  output wire [LUPD_W-1:0] loop_upd_data;
  output wire [CHANNELS-1:0] loop_carr_lock;
  output wire [CHANNELS-1:0] loop_code_lock;
  output wire [CHANNELS-1:0] loop_bit_sync;
  output wire loop_evt_lock_change;

  localparam integer CHANNEL_LIMIT = CHANNELS;
  localparam [KAP_CH_W:0] CHANNEL_COUNT = CHANNEL_LIMIT[KAP_CH_W:0];
  localparam [KAP_LOOP_STEP_CNT_W-1:0] STEP_FIRST = 4'd0;
  localparam integer STATE_COUNT = 1 << KAP_LOOP_PROC_STATE_W;
  localparam integer STEP_COUNT = 1 << KAP_LOOP_STEP_CNT_W;

  // Control
  wire [LOOP_STATE_W-1:0] state_rd;
  wire [LOOP_STATE_W-1:0] state_wr;
  reg [KAP_LOOP_PROC_STATE_W-1:0] state;
  reg [KAP_LOOP_STEP_CNT_W-1:0] step;
  reg [STATE_COUNT-1:0] state_hot;
  reg [STEP_COUNT-1:0] step_hot;
  reg tracking;

  // The CORDIC start is set on the way into each state that starts it, so
  // the track takes it from a register
  reg cordic_start;

  // Dump fields, registered as the dump arrives so that no arithmetic hangs
  // off the queue's read port
  wire [KAP_CH_W-1:0] fetch_ch = loop_dq_data[DP_CH_LSB+:KAP_CH_W];
  reg [KAP_CH_W-1:0] d_ch;
  reg d_first;
  reg d_partial;
  reg d_stop;
  reg [KAP_RUN_W-1:0] d_run;
  reg [KAP_EPOCH_CNT_W-1:0] d_epoch;
  reg [31:0] d_freq;
  reg [31:0] d_inc;
  reg [KAP_LOOP_PARAM_W-1:0] lp;
  reg signed [KAP_LOOP_SUM_W-1:0] p_i;
  reg signed [KAP_LOOP_SUM_W-1:0] p_q;
  reg signed [KAP_LOOP_SUM_W-1:0] e_i;
  reg signed [KAP_LOOP_SUM_W-1:0] e_q;
  reg signed [KAP_LOOP_SUM_W-1:0] l_i;
  reg signed [KAP_LOOP_SUM_W-1:0] l_q;
  reg signed [KAP_LOOP_RED_W-1:0] inr;
  reg signed [KAP_LOOP_RED_W-1:0] qnr;

  always @(posedge clk_core) begin
    if (state == KAP_LOOP_PROC_FETCH) begin
      d_ch <= fetch_ch;
      d_first <= loop_dq_data[DP_FIRST_BIT];
      d_partial <= loop_dq_data[DP_PARTIAL_BIT];
      d_stop <= loop_dq_data[DP_STOP_BIT];
      d_run <= loop_dq_data[DP_RUN_LSB+:KAP_RUN_W];
      d_epoch <= loop_dq_data[DP_EPOCH_CNT_LSB+:KAP_EPOCH_CNT_W];
      d_freq <= loop_dq_data[DP_CARR_FREQ_LSB+:32];
      d_inc <= loop_dq_data[DP_CODE_INC_LSB+:32];
      lp <= loop_dq_data[DP_LOOP_LSB+:KAP_LOOP_PARAM_W];
      p_i <= loop_dq_data[DP_P_I_LSB+:KAP_LOOP_SUM_W];
      p_q <= loop_dq_data[DP_P_Q_LSB+:KAP_LOOP_SUM_W];
      e_i <= loop_dq_data[DP_E_I_LSB+:KAP_LOOP_SUM_W];
      e_q <= loop_dq_data[DP_E_Q_LSB+:KAP_LOOP_SUM_W];
      l_i <= loop_dq_data[DP_L_I_LSB+:KAP_LOOP_SUM_W];
      l_q <= loop_dq_data[DP_L_Q_LSB+:KAP_LOOP_SUM_W];
      inr <= loop_dq_data[DP_N_I_LSB+KAP_LOOP_SUM_W-KAP_LOOP_RED_W+:KAP_LOOP_RED_W];
      qnr <= loop_dq_data[DP_N_Q_LSB+KAP_LOOP_SUM_W-KAP_LOOP_RED_W+:KAP_LOOP_RED_W];
    end
  end

  // Per-channel indicators
  reg [CHANNELS-1:0] ch_valid;
  reg [CHANNELS-1:0] ch_carr_lock;
  reg [CHANNELS-1:0] ch_code_lock;
  reg [CHANNELS-1:0] ch_bit_sync;
  reg lock_change;

  kap_ram_sp #(
      .WIDTH (LOOP_STATE_W),
      .DEPTH (CHANNELS),
      .ADDR_W(KAP_CH_W)
  ) u_state (
      .clk    (clk_core),
      .en     ((state == KAP_LOOP_PROC_FETCH) || (state == KAP_LOOP_PROC_WRITE)),
      .wr_en  (state == KAP_LOOP_PROC_WRITE),
      .addr   ((state == KAP_LOOP_PROC_FETCH) ? fetch_ch : d_ch),
      .wr_data(state_wr),
      .rd_data(state_rd)
  );

  // Per-channel indicators widened to every channel number
  wire [KAP_MAX_CHANNELS-1:0] valid_all;
  wire [KAP_MAX_CHANNELS-1:0] carr_lock_all;
  wire [KAP_MAX_CHANNELS-1:0] code_lock_all;
  wire [KAP_MAX_CHANNELS-1:0] bit_sync_all;

  generate
    if (CHANNELS < KAP_MAX_CHANNELS) begin : g_widen
      assign valid_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, ch_valid};
      assign carr_lock_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, ch_carr_lock};
      assign code_lock_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, ch_code_lock};
      assign bit_sync_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, ch_bit_sync};
    end else begin : g_full
      assign valid_all = ch_valid;
      assign carr_lock_all = ch_carr_lock;
      assign code_lock_all = ch_code_lock;
      assign bit_sync_all = ch_bit_sync;
    end
  endgenerate

  // Stored state
  wire [KAP_RUN_W-1:0] s_run = state_rd[LS_RUN_LSB+:KAP_RUN_W];
  wire [KAP_EPOCH_CNT_W-1:0] s_epoch = state_rd[LS_EPOCH_LSB+:KAP_EPOCH_CNT_W];
  wire ch_in_range = ({1'b0, d_ch} < CHANNEL_COUNT);
  wire cur_valid = ch_in_range && valid_all[d_ch];
  wire continues = cur_valid && (s_run == d_run) && ((s_epoch + 1'b1) == d_epoch) && !d_first &&
      !d_partial;

  // Tracking step
  wire loop_enabled;
  wire period_end;
  wire prev_ok;
  wire cordic_done;
  wire div_done;
  wire carr_lock;
  wire code_lock;
  wire bit_sync;
  wire nav_valid;
  wire nav_bit;
  wire [KAP_LOOP_CN0_W-1:0] cn0;
  wire [31:0] freq_new;
  wire [31:0] inc_new;

  kap_loop_track u_track (
      .clk_core               (clk_core),
      .rst_core_n             (rst_core_n),
      .loop_track_state_hot   (state_hot),
      .loop_track_step_hot    (step_hot),
      .loop_track_continues   (continues),
      .loop_track_tracking    (tracking),
      .loop_track_cordic_start(cordic_start),
      .loop_track_run         (d_run),
      .loop_track_epoch       (d_epoch),
      .loop_track_lp          (lp),
      .loop_track_freq        (d_freq),
      .loop_track_inc         (d_inc),
      .loop_track_p_i         (p_i),
      .loop_track_p_q         (p_q),
      .loop_track_e_i         (e_i),
      .loop_track_e_q         (e_q),
      .loop_track_l_i         (l_i),
      .loop_track_l_q         (l_q),
      .loop_track_n_i         (inr),
      .loop_track_n_q         (qnr),
      .loop_track_stored      (state_rd),
      .loop_track_carr_lock_in(carr_lock_all[d_ch]),
      .loop_track_code_lock_in(code_lock_all[d_ch]),
      .loop_track_bit_sync_in (bit_sync_all[d_ch]),
      .loop_track_word        (state_wr),
      .loop_track_enabled     (loop_enabled),
      .loop_track_period_end  (period_end),
      .loop_track_prev_ok     (prev_ok),
      .loop_track_cordic_done (cordic_done),
      .loop_track_div_done    (div_done),
      .loop_track_carr_lock   (carr_lock),
      .loop_track_code_lock   (code_lock),
      .loop_track_bit_sync    (bit_sync),
      .loop_track_nav_valid   (nav_valid),
      .loop_track_nav_bit     (nav_bit),
      .loop_track_cn0         (cn0),
      .loop_track_freq_new    (freq_new),
      .loop_track_inc_new     (inc_new)
  );

  // In-flight guard for the update slot
  reg inflight_hit;
  integer slot;
  always @(*) begin
    inflight_hit = 1'b0;
    for (slot = 0; slot < KAP_INFLIGHT; slot = slot + 1) begin
      if (corr_inflight_valid[slot] && (corr_inflight_ch[slot*KAP_CH_W+:KAP_CH_W] == d_ch)) begin
        inflight_hit = 1'b1;
      end
    end
  end

  wire update_now = (state == KAP_LOOP_PROC_UPDATE) && tracking && loop_enabled && !inflight_hit;
  wire update_done = (state == KAP_LOOP_PROC_UPDATE) && !(tracking && loop_enabled && inflight_hit);

  // Sequencing. The next state and step are formed here so that their
  // one-hot copies load in the same cycle as the encoded registers.
  reg [KAP_LOOP_PROC_STATE_W-1:0] state_next;
  reg [KAP_LOOP_STEP_CNT_W-1:0] step_next;
  reg tracking_next;
  reg cordic_start_next;

  always @(*) begin
    state_next = state;
    step_next = step + 1'b1;
    tracking_next = tracking;
    cordic_start_next = 1'b0;
    case (state)
      KAP_LOOP_PROC_IDLE: begin
        step_next = STEP_FIRST;
        if (!loop_dq_empty) begin
          state_next = KAP_LOOP_PROC_FETCH;
        end
      end
      KAP_LOOP_PROC_FETCH: begin
        state_next = KAP_LOOP_PROC_LOAD;
      end
      KAP_LOOP_PROC_LOAD: begin
        step_next = STEP_FIRST;
        tracking_next = !d_first && !d_partial;
        state_next = (d_first || d_partial) ? KAP_LOOP_PROC_WRITE : KAP_LOOP_PROC_POWER;
      end
      KAP_LOOP_PROC_POWER: begin
        if (step == 4'd15) begin
          step_next = STEP_FIRST;
          if (period_end) begin
            state_next = KAP_LOOP_PROC_EST;
          end else begin
            state_next = KAP_LOOP_PROC_PLL;
            cordic_start_next = 1'b1;
          end
        end
      end
      KAP_LOOP_PROC_EST: begin
        if (step == 4'd10) begin
          step_next = step;
          if (div_done) begin
            step_next = STEP_FIRST;
            state_next = KAP_LOOP_PROC_PLL;
            cordic_start_next = 1'b1;
          end
        end
      end
      KAP_LOOP_PROC_PLL: begin
        if (step != STEP_FIRST) begin
          step_next = step;
        end
        if (cordic_done) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_FLL;
          cordic_start_next = prev_ok;
        end
      end
      KAP_LOOP_PROC_FLL: begin
        if (step != STEP_FIRST) begin
          step_next = step;
        end
        if (cordic_done || ((step == STEP_FIRST) && !prev_ok)) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_EARLY;
          cordic_start_next = 1'b1;
        end
      end
      KAP_LOOP_PROC_EARLY: begin
        if (step != STEP_FIRST) begin
          step_next = step;
        end
        if (cordic_done) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_LATE;
          cordic_start_next = 1'b1;
        end
      end
      KAP_LOOP_PROC_LATE: begin
        if (step != STEP_FIRST) begin
          step_next = step;
        end
        if (cordic_done) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_DLL;
        end
      end
      KAP_LOOP_PROC_DLL: begin
        if (step == 4'd2) begin
          step_next = step;
        end
        if (div_done) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_BITSYNC;
        end
      end
      KAP_LOOP_PROC_BITSYNC: begin
        if (step == 4'd4) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_CARRIER;
        end
      end
      KAP_LOOP_PROC_CARRIER: begin
        if (step == 4'd8) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_CODE;
        end
      end
      KAP_LOOP_PROC_CODE: begin
        if (step == 4'd8) begin
          step_next = STEP_FIRST;
          state_next = KAP_LOOP_PROC_UPDATE;
        end
      end
      KAP_LOOP_PROC_UPDATE: begin
        step_next = STEP_FIRST;
        if (update_done) begin
          state_next = KAP_LOOP_PROC_WRITE;
        end
      end
      KAP_LOOP_PROC_WRITE: begin
        step_next = STEP_FIRST;
        state_next = KAP_LOOP_PROC_RECORD;
      end
      default: begin
        if (step != STEP_FIRST) begin
          step_next = step;
          if (!loop_rec_busy) begin
            step_next = STEP_FIRST;
            state_next = KAP_LOOP_PROC_IDLE;
          end
        end
      end
    endcase
  end

  integer hot;
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      state <= KAP_LOOP_PROC_IDLE;
      step <= STEP_FIRST;
      tracking <= 1'b0;
      cordic_start <= 1'b0;
      state_hot <= {{(STATE_COUNT - 1) {1'b0}}, 1'b1};
      step_hot <= {{(STEP_COUNT - 1) {1'b0}}, 1'b1};
    end else begin
      state <= state_next;
      step <= step_next;
      tracking <= tracking_next;
      cordic_start <= cordic_start_next;
      for (hot = 0; hot < STATE_COUNT; hot = hot + 1) begin
        state_hot[hot] <= (state_next == hot[KAP_LOOP_PROC_STATE_W-1:0]);
      end
      for (hot = 0; hot < STEP_COUNT; hot = hot + 1) begin
        step_hot[hot] <= (step_next == hot[KAP_LOOP_STEP_CNT_W-1:0]);
      end
    end
  end

  // Channel indicators and the lock change event
  wire old_carr_status = cur_valid && carr_lock_all[d_ch];
  wire old_code_status = cur_valid && code_lock_all[d_ch];
  wire new_carr_status = !d_stop && carr_lock;
  wire new_code_status = !d_stop && code_lock;

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [KAP_CH_W-1:0] index = channel;
      wire write = (state == KAP_LOOP_PROC_WRITE) && (d_ch == index);

      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          ch_valid[channel] <= 1'b0;
          ch_carr_lock[channel] <= 1'b0;
          ch_code_lock[channel] <= 1'b0;
          ch_bit_sync[channel] <= 1'b0;
        end else if (write) begin
          ch_valid[channel] <= !d_stop;
          ch_carr_lock[channel] <= carr_lock;
          ch_code_lock[channel] <= code_lock;
          ch_bit_sync[channel] <= bit_sync;
        end
      end
    end
  endgenerate

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      lock_change <= 1'b0;
    end else begin
      lock_change <= (state == KAP_LOOP_PROC_WRITE) && ch_in_range &&
          ((old_carr_status != new_carr_status) || (old_code_status != new_code_status));
    end
  end

  assign loop_dq_pop = (state == KAP_LOOP_PROC_IDLE) && !loop_dq_empty;
  assign loop_rec_start = (state == KAP_LOOP_PROC_RECORD) && (step == STEP_FIRST);
  assign loop_rec_carr_lock = carr_lock;
  assign loop_rec_code_lock = code_lock;
  assign loop_rec_bit_sync = bit_sync;
  assign loop_rec_nav_valid = nav_valid;
  assign loop_rec_nav_bit = nav_bit;
  assign loop_rec_cn0 = cn0;
  assign loop_upd_wr = update_now;
  assign loop_upd_ch = d_ch;
  assign loop_upd_data = {d_run, inc_new, freq_new};
  assign loop_carr_lock = ch_valid & ch_carr_lock;
  assign loop_code_lock = ch_valid & ch_code_lock;
  assign loop_bit_sync = ch_valid & ch_bit_sync;
  assign loop_evt_lock_change = lock_change;

endmodule
