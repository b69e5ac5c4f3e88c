// Unit testbench of the correlator bank, with its own sample-by-sample model
module tb_corr;

  `include "kap_defs.vh"

  parameter int CHANNELS = 4;
  parameter int HAS_GLONASS = 1;

  localparam int MaxLen = 1023;
  localparam longint ChipOne = 64'd1 << 32;
  localparam longint HalfChip = 64'd1 << 31;
  localparam longint SumMax = (64'd1 << 23) - 1;
  localparam longint SumMin = -(64'd1 << 23);

  // Code configuration and commit entry, as firmware stages them
  typedef struct packed {
    bit mode;
    bit [9:0] g1_poly;
    bit [9:0] g2_poly;
    bit [9:0] g1_init;
    bit [9:0] g2_init;
    bit [9:0] g1_mask;
    bit [9:0] g2_mask;
    bit [9:0] nz_g1_mask;
    bit [9:0] nz_g2_mask;
  } code_cfg_t;

  typedef struct packed {
    bit [2:0] kind;
    bit [7:0] seq;
    code_cfg_t cfg;
    bit [9:0] chip;
    bit [31:0] frac;
    bit jump;
    bit [31:0] freq;
    bit [31:0] inc;
    bit [63:0] loop;
    bit [47:0] t_start;
    bit [3:0] era;
  } entry_t;

  typedef struct packed {
    bit [5:0] ch;
    bit [DUMP_W-1:0] data;
  } dump_t;

  typedef struct packed {
    bit [5:0] ch;
    bit [7:0] seq;
    bit late;
  } land_t;

  typedef struct packed {
    bit [5:0] ch;
    bit [LATCH_W-1:0] data;
  } latch_t;

  typedef struct packed {
    bit late;
    bit [7:0] seq;
  } pass_t;

  // Clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic sp_blk_corr_valid = 1'b0;
  logic corr_blk_ready;
  logic [63:0] sp_blk_data = '0;
  logic [47:0] sp_blk_count = '0;
  logic sp_blk_gap = 1'b0;
  logic [3:0] sp_blk_era = '0;
  logic corr_shadow_rd_en;
  logic [KAP_CH_W-1:0] corr_shadow_rd_ch;
  logic [SHADOW_W-1:0] loop_shadow_rd_data = '0;
  logic [CHANNELS-1:0] loop_pending = '0;
  logic corr_land_valid;
  logic [KAP_CH_W-1:0] corr_land_ch;
  logic [KAP_SEQ_W-1:0] corr_land_seq;
  logic corr_land_late;
  logic [CHANNELS-1:0] corr_ch_active;
  logic [CHANNELS-1:0] corr_ch_loss;
  logic [KAP_INFLIGHT-1:0] corr_inflight_valid;
  logic [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  logic loop_upd_wr = 1'b0;
  logic [KAP_CH_W-1:0] loop_upd_ch = '0;
  logic [LUPD_W-1:0] loop_upd_data = '0;
  logic corr_dump_valid;
  logic [DUMP_W-1:0] corr_dump_data;
  logic loop_dq_full = 1'b0;
  logic host_latch_armed = 1'b0;
  logic [47:0] host_latch_t = '0;
  logic [7:0] host_latch_seq = '0;
  logic corr_latch_wr;
  logic [KAP_CH_W-1:0] corr_latch_ch;
  logic [LATCH_W-1:0] corr_latch_data;
  logic corr_latch_done;
  logic corr_latch_late;
  logic [7:0] corr_latch_done_seq;
  logic corr_evt_dump_drop;
  logic corr_evt_loop_late;
  logic corr_evt_start_late;

  kap_corr #(
      .CHANNELS   (CHANNELS),
      .HAS_GLONASS(HAS_GLONASS)
  ) dut (
      .clk_core           (clk),
      .rst_core_n         (rst_n),
      .sp_blk_corr_valid  (sp_blk_corr_valid),
      .corr_blk_ready     (corr_blk_ready),
      .sp_blk_data        (sp_blk_data),
      .sp_blk_count       (sp_blk_count),
      .sp_blk_gap         (sp_blk_gap),
      .sp_blk_era         (sp_blk_era),
      .corr_shadow_rd_en  (corr_shadow_rd_en),
      .corr_shadow_rd_ch  (corr_shadow_rd_ch),
      .loop_shadow_rd_data(loop_shadow_rd_data),
      .loop_pending       (loop_pending),
      .corr_land_valid    (corr_land_valid),
      .corr_land_ch       (corr_land_ch),
      .corr_land_seq      (corr_land_seq),
      .corr_land_late     (corr_land_late),
      .corr_ch_active     (corr_ch_active),
      .corr_ch_loss       (corr_ch_loss),
      .corr_inflight_valid(corr_inflight_valid),
      .corr_inflight_ch   (corr_inflight_ch),
      .loop_upd_wr        (loop_upd_wr),
      .loop_upd_ch        (loop_upd_ch),
      .loop_upd_data      (loop_upd_data),
      .corr_dump_valid    (corr_dump_valid),
      .corr_dump_data     (corr_dump_data),
      .loop_dq_full       (loop_dq_full),
      .host_latch_armed   (host_latch_armed),
      .host_latch_t       (host_latch_t),
      .host_latch_seq     (host_latch_seq),
      .corr_latch_wr      (corr_latch_wr),
      .corr_latch_ch      (corr_latch_ch),
      .corr_latch_data    (corr_latch_data),
      .corr_latch_done    (corr_latch_done),
      .corr_latch_late    (corr_latch_late),
      .corr_latch_done_seq(corr_latch_done_seq),
      .corr_evt_dump_drop (corr_evt_dump_drop),
      .corr_evt_loop_late (corr_evt_loop_late),
      .corr_evt_start_late(corr_evt_start_late)
  );

  // ---------------------------------------------------------------------------
  // Code generator, sin/cos table and saturation, written from the arithmetic
  // of the interface specification

  function automatic int code_length(bit mode);
    return (HAS_GLONASS != 0 && mode) ? 511 : 1023;
  endfunction

  function automatic bit chip_bit(code_cfg_t c, bit [9:0] g1, bit [9:0] g2, bit noise);
    bit [9:0] m1;
    bit [9:0] m2;
    m1 = noise ? c.nz_g1_mask : c.g1_mask;
    m2 = noise ? c.nz_g2_mask : c.g2_mask;
    if (HAS_GLONASS != 0 && c.mode) return ^(g1 & m1);
    return (^(g1 & m1)) ^ (^(g2 & m2));
  endfunction

  function automatic void lfsr_step(code_cfg_t c, inout bit [9:0] g1, inout bit [9:0] g2);
    bit f1;
    bit f2;
    f1 = ^(g1 & c.g1_poly);
    f2 = ^(g2 & c.g2_poly);
    if (HAS_GLONASS != 0 && c.mode) begin
      g1 = {1'b0, g1[7:0], f1};
    end else begin
      g1 = {g1[8:0], f1};
      g2 = {g2[8:0], f2};
    end
  endfunction

  // Chip n of the code, with its registers after n steps
  function automatic void code_at(code_cfg_t c, int n, output bit chip, output bit noise_chip,
                                  output bit [9:0] g1, output bit [9:0] g2);
    g1 = c.g1_init;
    g2 = c.g2_init;
    for (int step = 0; step < n; step++) lfsr_step(c, g1, g2);
    chip = chip_bit(c, g1, g2, 1'b0);
    noise_chip = chip_bit(c, g1, g2, 1'b1);
  endfunction

  // Shadow code block for prompt chip j: registers at chip j+3, window of
  // chips j-1 to j+2, noise window of chips j to j+2
  function automatic bit [87:0] seek_block(code_cfg_t c, int j);
    int length;
    bit chip;
    bit noise_chip;
    bit [9:0] g1;
    bit [9:0] g2;
    bit [3:0] win;
    bit [2:0] nwin;
    length = code_length(c.mode);
    for (int offset = -1; offset <= 2; offset++) begin
      code_at(c, (j + offset + length) % length, chip, noise_chip, g1, g2);
      win[offset+1] = chip;
      if (offset >= 0) nwin[offset] = noise_chip;
    end
    code_at(c, (j + 3) % length, chip, noise_chip, g1, g2);
    return {
      nwin,
      win,
      g2,
      g1,
      c.nz_g2_mask,
      c.nz_g1_mask,
      c.g2_mask,
      c.g1_mask,
      c.g2_poly,
      c.g1_poly,
      c.mode
    };
  endfunction

  function automatic int round_half_away(real value);
    return (value >= 0.0) ? $rtoi(value + 0.5) : -$rtoi(-value + 0.5);
  endfunction

  int cos_table[64];
  int sin_table[64];

  initial begin
    for (int bin = 0; bin < 64; bin++) begin
      cos_table[bin] = round_half_away(15.0 * $cos(2.0 * 3.14159265358979 * (bin + 0.5) / 64.0));
      sin_table[bin] = round_half_away(15.0 * $sin(2.0 * 3.14159265358979 * (bin + 0.5) / 64.0));
    end
  end

  function automatic longint saturate(longint value);
    if (value > SumMax) return SumMax;
    if (value < SumMin) return SumMin;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Model state per channel

  bit m_active[CHANNELS];
  code_cfg_t m_cfg[CHANNELS];
  bit m_code[CHANNELS][MaxLen];
  bit m_noise[CHANNELS][MaxLen];
  int m_len[CHANNELS];
  bit [31:0] m_freq[CHANNELS];
  bit [31:0] m_inc[CHANNELS];
  bit [47:0] m_theta[CHANNELS];
  longint m_phase[CHANNELS];
  longint m_sums[CHANNELS][8];
  bit m_first[CHANNELS];
  bit m_partial[CHANNELS];
  bit m_loss[CHANNELS];
  bit [7:0] m_gen[CHANNELS];
  bit [7:0] m_run[CHANNELS];
  bit [7:0] m_seq[CHANNELS];
  bit [15:0] m_cnt[CHANNELS];
  bit [63:0] m_loop[CHANNELS];
  bit m_due[CHANNELS];
  int m_epochs[CHANNELS];
  longint m_at[CHANNELS];

  // Commit scheduler stand-in: shadow entries, pending flags, sequence numbers
  entry_t entries[CHANNELS];
  bit pend[CHANNELS];
  bit [7:0] rec_seq[CHANNELS];
  bit [7:0] seq_count[CHANNELS];
  bit [SHADOW_W-1:0] shadow_bank[CHANNELS];

  // Loop processor stand-in: update slots
  bit up_present[CHANNELS];
  bit [31:0] up_freq[CHANNELS];
  bit [31:0] up_inc[CHANNELS];
  bit [7:0] up_run[CHANNELS];
  bit auto_updates;
  bit withhold_update[CHANNELS];

  // Current block, as the unit took it
  bit [47:0] cur_count;
  bit [63:0] cur_data;
  bit cur_gap;
  bit [3:0] cur_era;
  bit cur_latch_hit;
  bit [2:0] cur_latch_lane;
  bit [7:0] cur_latch_seq;

  // Expected outputs
  dump_t exp_dump[$];
  land_t exp_land[$];
  latch_t exp_latch[$];
  pass_t exp_pass[$];
  int exp_loop_late[$];

  int errors;
  int dumps_seen;
  int drops_seen;
  int lands_seen;
  int late_starts_seen;
  int latches_seen;
  int loop_lates_seen;
  int updates_written;
  int updates_applied;
  int saturated_dumps;
  int epoch_lane_hist[8];
  int start_epochs;
  int stop_dumps;
  int jump_lands;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic load_code(int ch, code_cfg_t c);
    bit [9:0] g1;
    bit [9:0] g2;
    m_cfg[ch] = c;
    m_len[ch] = code_length(c.mode);
    g1 = c.g1_init;
    g2 = c.g2_init;
    for (int n = 0; n < m_len[ch]; n++) begin
      m_code[ch][n]  = chip_bit(c, g1, g2, 1'b0);
      m_noise[ch][n] = chip_bit(c, g1, g2, 1'b1);
      lfsr_step(c, g1, g2);
    end
  endtask

  function automatic bit is_start(bit [2:0] kind);
    return kind == KAP_KIND_START || kind == KAP_KIND_START_HO;
  endfunction

  function automatic longint floor_chip(longint phase);
    return (phase >= 0) ? phase / ChipOne : -((-phase + ChipOne - 1) / ChipOne);
  endfunction

  function automatic int replica(int ch, longint chip_index, bit noise);
    int index;
    index = int'(((chip_index % m_len[ch]) + m_len[ch]) % m_len[ch]);
    if (noise) return m_noise[ch][index] ? -1 : 1;
    return m_code[ch][index] ? -1 : 1;
  endfunction

  function automatic bit [DUMP_W-1:0] make_dump(int ch, bit stop, longint epoch_count,
                                                longint sums[8]);
    bit [DUMP_W-1:0] d;
    d = '0;
    d[DP_CH_LSB+:6] = ch[5:0];
    d[DP_FIRST_BIT] = m_first[ch];
    d[DP_PARTIAL_BIT] = m_partial[ch];
    d[DP_LOSS_BIT] = m_loss[ch];
    d[DP_STOP_BIT] = stop;
    d[DP_GEN_LSB+:8] = m_gen[ch];
    d[DP_SEQ_LSB+:8] = m_seq[ch];
    d[DP_RUN_LSB+:8] = m_run[ch];
    d[DP_EPOCH_CNT_LSB+:16] = m_cnt[ch] + 16'd1;
    d[DP_EPOCH_COUNT_LSB+:48] = epoch_count[47:0];
    d[DP_CARR_CYCLES_LSB+:16] = m_theta[ch][47:32];
    d[DP_CARR_FRAC_LSB+:32] = m_theta[ch][31:0];
    d[DP_CARR_FREQ_LSB+:32] = m_freq[ch];
    d[DP_CODE_INC_LSB+:32] = m_inc[ch];
    d[DP_LOOP_LSB+:64] = m_loop[ch];
    for (int s = 0; s < 8; s++) d[DP_P_I_LSB+24*s+:24] = sums[s][23:0];
    return d;
  endfunction

  // One slot of one channel over the current block
  task automatic model_slot(int ch);
    bit pending;
    entry_t e;
    int start_lane;
    bit late;
    bit consumed;
    longint block_sums[8];
    longint closing[8];
    int length;

    pending = loop_pending[ch];
    e = entries[ch];
    start_lane = -1;
    late = 1'b0;
    consumed = 1'b0;
    for (int s = 0; s < 8; s++) block_sums[s] = 0;

    if (cur_gap && m_active[ch]) m_loss[ch] = 1'b1;

    // Start timing against this block
    if (!m_active[ch] && pending && is_start(e.kind)) begin
      if (e.t_start < cur_count || e.era != cur_era) begin
        late = 1'b1;
        consumed = 1'b1;
        exp_land.push_back('{ch: ch[5:0], seq: e.seq, late: 1'b1});
      end else if (e.t_start <= cur_count + 7) begin
        start_lane = int'(e.t_start - cur_count);
      end
    end

    for (int lane = 0; lane < 8; lane++) begin
      // Start
      if (lane == start_lane) begin
        m_active[ch] = 1'b1;
        load_code(ch, e.cfg);
        m_freq[ch]  = e.freq;
        m_inc[ch]   = e.inc;
        m_theta[ch] = '0;
        m_phase[ch] = longint'(e.chip) * ChipOne + longint'(e.frac);
        m_gen[ch]++;
        m_run[ch]++;
        m_seq[ch] = e.seq;
        m_cnt[ch] = '0;
        m_first[ch] = 1'b1;
        m_partial[ch] = 1'b1;
        m_loss[ch] = 1'b0;
        m_loop[ch] = e.loop;
        m_due[ch] = 1'b0;
        for (int s = 0; s < 8; s++) begin
          m_sums[ch][s] = 0;
          block_sums[s] = 0;
        end
        consumed = 1'b1;
        exp_land.push_back('{ch: ch[5:0], seq: e.seq, late: 1'b0});
      end

      // Epoch
      length = m_len[ch];
      if (m_active[ch] && m_phase[ch] >= longint'(length) * ChipOne) begin
        bit landing;
        bit reconf;
        bit stop;
        bit update_ok;
        landing = pending && !consumed && !is_start(e.kind) && e.kind <= KAP_KIND_STOP;
        reconf = landing && e.kind == KAP_KIND_RECONF;
        stop = landing && e.kind == KAP_KIND_STOP;
        for (int s = 0; s < 8; s++) closing[s] = saturate(m_sums[ch][s] + block_sums[s]);
        for (int s = 0; s < 8; s++)
        if (closing[s] == SumMax || closing[s] == SumMin) begin
          saturated_dumps++;
          break;
        end
        exp_dump.push_back('{ch: ch[5:0],
                           data: make_dump(ch, stop, longint'(cur_count) + lane, closing)});
        epoch_lane_hist[lane]++;
        if (start_lane >= 0) start_epochs++;
        m_epochs[ch]++;
        if (stop) stop_dumps++;
        update_ok = up_present[ch] && up_run[ch] == m_run[ch];
        if (m_due[ch] && !update_ok) exp_loop_late.push_back(ch);
        m_due[ch] = !m_partial[ch] && !m_first[ch] && m_loop[ch] != 0 && !reconf && !stop;
        if (update_ok && !reconf && !stop) begin
          m_freq[ch] = up_freq[ch];
          m_inc[ch]  = up_inc[ch];
          updates_applied++;
        end
        up_present[ch] = 1'b0;
        m_cnt[ch]++;
        m_phase[ch] -= longint'(length) * ChipOne;
        m_first[ch]   = 1'b0;
        m_partial[ch] = 1'b0;
        for (int s = 0; s < 8; s++) begin
          m_sums[ch][s] = 0;
          block_sums[s] = 0;
        end
        if (landing) begin
          consumed = 1'b1;
          m_gen[ch]++;
          m_seq[ch] = e.seq;
          exp_land.push_back('{ch: ch[5:0], seq: e.seq, late: 1'b0});
          if (reconf) begin
            load_code(ch, e.cfg);
            m_freq[ch] = e.freq;
            m_inc[ch] = e.inc;
            m_phase[ch] = e.jump ? longint'(e.chip) * ChipOne + longint'(e.frac) :
                m_phase[ch] % ChipOne;
            m_run[ch]++;
            m_cnt[ch] = '0;
            m_first[ch] = 1'b1;
            m_partial[ch] = e.jump;
            m_loss[ch] = 1'b0;
            m_loop[ch] = e.loop;
            m_due[ch] = 1'b0;
            if (e.jump) jump_lands++;
          end else if (e.kind == KAP_KIND_RETUNE) begin
            m_loop[ch] = e.loop;
          end else begin
            m_active[ch] = 1'b0;
          end
        end
      end

      // Latch at this lane
      if (cur_latch_hit && lane == cur_latch_lane) begin
        bit [LATCH_W-1:0] entry;
        bit still_pending;
        still_pending = pending && !consumed && !late;
        entry = '0;
        entry[LT_SEQ_LSB+:8] = cur_latch_seq;
        entry[LT_IDLE_BIT] = !m_active[ch];
        entry[LT_PENDING_BIT] = still_pending;
        entry[LT_LOSS_BIT] = m_loss[ch];
        entry[LT_WAITING_BIT] = !m_active[ch] && still_pending && is_start(e.kind);
        entry[LT_VALID_BIT] = m_active[ch] && !still_pending && !m_loss[ch];
        entry[LT_GEN_LSB+:8] = m_gen[ch];
        if (m_active[ch]) begin
          entry[LT_EPOCH_CNT_LSB+:16] = m_cnt[ch];
          entry[LT_CHIP_LSB+:10] = 10'(m_phase[ch] / ChipOne);
          entry[LT_CODE_FRAC_LSB+:32] = 32'(m_phase[ch] % ChipOne);
          entry[LT_CARR_CYCLES_LSB+:16] = m_theta[ch][47:32];
          entry[LT_CARR_FRAC_LSB+:32] = m_theta[ch][31:0];
        end
        exp_latch.push_back('{ch: ch[5:0], data: entry});
      end

      // Correlate and advance
      if (m_active[ch]) begin
        int index;
        int sample_i;
        int sample_q;
        int base_i;
        int base_q;
        int early;
        int prompt;
        int late_value;
        int noise;
        index = int'(m_theta[ch][31:26]);
        sample_i = int'($signed(cur_data[8*lane+:4]));
        sample_q = int'($signed(cur_data[8*lane+4+:4]));
        base_i = sample_i * cos_table[index] + sample_q * sin_table[index];
        base_q = sample_q * cos_table[index] - sample_i * sin_table[index];
        prompt = replica(ch, floor_chip(m_phase[ch]), 1'b0);
        early = replica(ch, floor_chip(m_phase[ch] + HalfChip), 1'b0);
        late_value = replica(ch, floor_chip(m_phase[ch] - HalfChip), 1'b0);
        noise = replica(ch, floor_chip(m_phase[ch]), 1'b1);
        block_sums[0] += prompt * base_i;
        block_sums[1] += prompt * base_q;
        block_sums[2] += early * base_i;
        block_sums[3] += early * base_q;
        block_sums[4] += late_value * base_i;
        block_sums[5] += late_value * base_q;
        block_sums[6] += noise * base_i;
        block_sums[7] += noise * base_q;
        m_theta[ch] = m_theta[ch] + {{16{m_freq[ch][31]}}, m_freq[ch]};
        m_phase[ch] += longint'(m_inc[ch]);
      end
    end

    if (m_active[ch]) begin
      for (int s = 0; s < 8; s++) m_sums[ch][s] = saturate(m_sums[ch][s] + block_sums[s]);
    end
    m_at[ch] = longint'(cur_count) + 8;
  endtask

  // ---------------------------------------------------------------------------
  // Stand-ins for the scheduler, the loop processor and the host latch

  function automatic bit in_flight(int ch);
    for (int stage = 0; stage < KAP_INFLIGHT; stage++) begin
      if (corr_inflight_valid[stage] && corr_inflight_ch[stage*KAP_CH_W+:KAP_CH_W] == ch) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit [SHADOW_W-1:0] pack_shadow(entry_t e);
    bit [SHADOW_W-1:0] word;
    int seek_chip;
    seek_chip = (e.kind == KAP_KIND_RECONF && !e.jump) ? 0 : int'(e.chip);
    word = '0;
    word[SH_KIND_LSB+:3] = e.kind;
    word[SH_SEQ_LSB+:8] = e.seq;
    word[SH_MODE_BIT+:88] = seek_block(e.cfg, seek_chip);
    word[SH_CHIP_LSB+:10] = e.chip;
    word[SH_FRAC_LSB+:32] = e.frac;
    word[SH_JUMP_BIT] = e.jump;
    word[SH_CARR_FREQ_LSB+:32] = e.freq;
    word[SH_CODE_INC_LSB+:32] = e.inc;
    word[SH_LOOP_LSB+:64] = e.loop;
    word[SH_T_START_LSB+:48] = e.t_start;
    word[SH_ERA_LSB+:4] = e.era;
    return word;
  endfunction

  // Requests handed from the test to the clocked stand-ins
  bit commit_req;
  bit commit_go;
  int commit_ch;
  entry_t commit_entry;
  bit [SHADOW_W-1:0] commit_word;
  bit update_req;
  int update_ch;
  bit [LUPD_W-1:0] update_word;
  int update_queue_ch[$];
  bit [LUPD_W-1:0] update_queue_word[$];
  bit [47:0] latch_t_next;
  bit latch_arm_req;
  bit latch_clear_req;
  bit latch_decided;
  bit [7:0] latch_decided_seq;

  // Decisions fall in cycles where the channel is out of flight
  always @(negedge clk) begin
    loop_upd_wr <= 1'b0;
    if (rst_n && commit_req && !commit_go && !in_flight(commit_ch)) commit_go = 1'b1;
    if (rst_n && !update_req && update_queue_ch.size() > 0) begin
      update_ch   = update_queue_ch.pop_front();
      update_word = update_queue_word.pop_front();
      update_req  = 1'b1;
    end
    if (rst_n && update_req && !in_flight(update_ch)) begin
      loop_upd_wr   <= 1'b1;
      loop_upd_ch   <= update_ch[5:0];
      loop_upd_data <= update_word;
      update_req = 1'b0;
    end
    if (!rst_n) begin
      host_latch_armed <= 1'b0;
    end else if (latch_arm_req) begin
      host_latch_armed <= 1'b1;
      host_latch_t <= latch_t_next;
      host_latch_seq <= host_latch_seq + 8'd1;
      latch_arm_req = 1'b0;
    end else if (latch_clear_req) begin
      host_latch_armed <= 1'b0;
    end
    latch_clear_req = 1'b0;
  end

  task automatic commit(int ch, entry_t e);
    seq_count[ch]++;
    e.seq = seq_count[ch];
    commit_entry = e;
    commit_word = pack_shadow(e);
    commit_ch = ch;
    commit_req = 1'b1;
    wait (!commit_req);
  endtask

  task automatic write_update(int ch, bit [31:0] freq, bit [31:0] inc, bit [7:0] run);
    bit [LUPD_W-1:0] word;
    word = '0;
    word[LU_CARR_FREQ_LSB+:32] = freq;
    word[LU_CODE_INC_LSB+:32] = inc;
    word[LU_RUN_LSB+:8] = run;
    update_queue_ch.push_back(ch);
    update_queue_word.push_back(word);
  endtask

  task automatic arm_latch(bit [47:0] t);
    latch_t_next  = t;
    latch_arm_req = 1'b1;
    wait (!latch_arm_req);
  endtask

  task automatic wait_latch();
    @(posedge clk);
    while (host_latch_armed) @(posedge clk);
  endtask

  // Loop processor stand-in: a full, non-first dump with a loop enabled gets
  // an update, nudging both words
  task automatic respond_to_dump(bit [DUMP_W-1:0] d);
    int ch;
    bit [31:0] freq;
    bit [31:0] inc;
    ch = int'(d[DP_CH_LSB+:6]);
    if (!auto_updates || d[DP_FIRST_BIT] || d[DP_PARTIAL_BIT] || d[DP_LOOP_LSB+:64] == 0) return;
    if (withhold_update[ch]) begin
      withhold_update[ch] = 1'b0;
      return;
    end
    freq = d[DP_CARR_FREQ_LSB+:32] + 32'($urandom_range(0, 2000)) - 32'd1000;
    inc  = d[DP_CODE_INC_LSB+:32] + 32'($urandom_range(0, 20000)) - 32'd10000;
    if (inc >= KAP_CODE_INC_LIMIT) inc = KAP_CODE_INC_LIMIT - 1;
    if (inc < KAP_CODE_INC_MIN) inc = KAP_CODE_INC_MIN;
    write_update(ch, freq, inc, d[DP_RUN_LSB+:8]);
    updates_written++;
  endtask

  // ---------------------------------------------------------------------------
  // Clocked stand-ins and comparison with the unit

  bit [LUPD_W-1:0] upd_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_go = 1'b0;
    end else begin
      // Slot read: the model runs the slot on what the unit reads now
      if (corr_shadow_rd_en) model_slot(int'(corr_shadow_rd_ch));

      // Update slot writes
      if (loop_upd_wr) begin
        up_present[loop_upd_ch] = 1'b1;
        up_freq[loop_upd_ch] = loop_upd_data[LU_CARR_FREQ_LSB+:32];
        up_inc[loop_upd_ch] = loop_upd_data[LU_CODE_INC_LSB+:32];
        up_run[loop_upd_ch] = loop_upd_data[LU_RUN_LSB+:8];
      end

      // Dumps
      if (corr_dump_valid || corr_evt_dump_drop) begin
        if (exp_dump.size() == 0) begin
          fail($sformatf("unexpected dump of channel %0d", corr_dump_data[DP_CH_LSB+:6]));
        end else begin
          dump_t want;
          want = exp_dump.pop_front();
          if (corr_dump_valid) begin
            dumps_seen++;
            if (corr_dump_data !== want.data) begin
              fail($sformatf(
                   "dump mismatch ch %0d epoch %0d\n  got  %h\n  want %h",
                   want.ch,
                   want.data[DP_EPOCH_COUNT_LSB+:48],
                   corr_dump_data,
                   want.data
                   ));
            end
            respond_to_dump(want.data);
          end else begin
            drops_seen++;
            if (!loop_dq_full) fail("dump dropped with room in the queue");
            m_due[want.ch] = 1'b0;
          end
        end
      end

      // Landings, as the scheduler sees them
      if (corr_land_valid) begin
        lands_seen++;
        if (corr_land_late) late_starts_seen++;
        if (exp_land.size() == 0) begin
          fail($sformatf("unexpected landing ch %0d seq %0d", corr_land_ch, corr_land_seq));
        end else begin
          land_t want;
          want = exp_land.pop_front();
          if (want.ch != corr_land_ch || want.seq != corr_land_seq || want.late != corr_land_late) begin
            fail($sformatf(
                 "landing ch %0d seq %0d late %0b, want ch %0d seq %0d late %0b",
                 corr_land_ch,
                 corr_land_seq,
                 corr_land_late,
                 want.ch,
                 want.seq,
                 want.late
                 ));
          end
        end
        if (corr_land_seq == rec_seq[corr_land_ch]) pend[corr_land_ch] = 1'b0;
      end
      if (corr_evt_start_late != (corr_land_valid && corr_land_late)) begin
        fail("START_LATE does not match a late landing");
      end

      // Loop updates missing
      if (corr_evt_loop_late) begin
        loop_lates_seen++;
        if (exp_loop_late.size() == 0) fail("unexpected LOOP_LATE");
        else void'(exp_loop_late.pop_front());
      end

      // Latch entries and the end of a latch pass
      if (corr_latch_wr) begin
        latches_seen++;
        if (exp_latch.size() == 0) begin
          fail($sformatf("unexpected latch entry ch %0d", corr_latch_ch));
        end else begin
          latch_t want;
          want = exp_latch.pop_front();
          if (want.ch != corr_latch_ch || want.data !== corr_latch_data) begin
            fail($sformatf(
                 "latch ch %0d\n  got  %h\n  want ch %0d %h",
                 corr_latch_ch,
                 corr_latch_data,
                 want.ch,
                 want.data
                 ));
          end
        end
      end
      if (corr_latch_done || corr_latch_late) begin
        if (exp_pass.size() == 0) begin
          fail("unexpected latch done or late");
        end else begin
          pass_t want;
          want = exp_pass.pop_front();
          if (corr_latch_done && corr_latch_late) fail("latch done and late together");
          if (want.late != corr_latch_late || want.seq != corr_latch_done_seq) begin
            fail($sformatf(
                 "latch pass late %0b seq %0d, want late %0b seq %0d",
                 corr_latch_late,
                 corr_latch_done_seq,
                 want.late,
                 want.seq
                 ));
          end
        end
        if (corr_latch_done_seq == host_latch_seq) latch_clear_req = 1'b1;
      end

      // Commit decision: entry, pending flag and sequence number in one cycle
      if (commit_go) begin
        shadow_bank[commit_ch] = commit_word;
        entries[commit_ch] = commit_entry;
        pend[commit_ch] = 1'b1;
        rec_seq[commit_ch] = commit_entry.seq;
        commit_go = 1'b0;
        commit_req = 1'b0;
      end

      // Block taken: the latch arm is sampled with it
      if (sp_blk_corr_valid && corr_blk_ready) begin
        longint diff;
        bit fresh_arm;
        cur_count = sp_blk_count;
        cur_data = sp_blk_data;
        cur_gap = sp_blk_gap;
        cur_era = sp_blk_era;
        diff = longint'(host_latch_t) - longint'(sp_blk_count);
        fresh_arm = host_latch_armed && !(latch_decided && latch_decided_seq == host_latch_seq);
        cur_latch_hit = fresh_arm && diff >= 0 && diff <= 7;
        cur_latch_lane = diff[2:0];
        cur_latch_seq = host_latch_seq;
        if (fresh_arm && diff < 0) exp_pass.push_back('{late: 1'b1, seq: host_latch_seq});
        if (cur_latch_hit) exp_pass.push_back('{late: 1'b0, seq: host_latch_seq});
        if (fresh_arm && diff <= 7) begin
          latch_decided = 1'b1;
          latch_decided_seq = host_latch_seq;
        end
      end
    end

    for (int ch = 0; ch < CHANNELS; ch++) loop_pending[ch] <= pend[ch];
    if (corr_shadow_rd_en) loop_shadow_rd_data <= shadow_bank[corr_shadow_rd_ch];
  end

  // ---------------------------------------------------------------------------
  // Block source

  bit feed;
  bit [47:0] next_count;
  bit [3:0] next_era;
  bit gap_next;
  int skip_blocks;
  bit unknown_gap_next;
  int replica_ch;
  bit [47:0] replica_t0;
  longint replica_p0;
  bit [31:0] replica_inc;
  code_cfg_t replica_cfg;
  bit replica_code[MaxLen];
  bit blk_taken;

  always @(posedge clk) blk_taken <= sp_blk_corr_valid && corr_blk_ready;

  function automatic bit [63:0] make_block(bit [47:0] count);
    bit [63:0] data;
    longint phase;
    int length;
    data = {$urandom, $urandom};
    if (replica_ch >= 0) begin
      length = code_length(replica_cfg.mode);
      for (int lane = 0; lane < 8; lane++) begin
        phase = replica_p0 + (longint'(count) + lane - longint'(replica_t0)) * longint'(replica_inc);
        if (phase >= 0) begin
          data[8*lane+:4]   = replica_code[int'((phase/ChipOne)%length)] ? 4'h9 : 4'h7;
          data[8*lane+4+:4] = 4'h0;
        end
      end
    end
    return data;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      sp_blk_corr_valid <= 1'b0;
    end else if (!sp_blk_corr_valid || blk_taken) begin
      if (feed) begin
        bit gap;
        gap = 1'b0;
        if (skip_blocks > 0) begin
          next_count = next_count + 48'(8 * skip_blocks);
          skip_blocks = 0;
          gap = 1'b1;
        end
        if (unknown_gap_next) begin
          next_era++;
          unknown_gap_next = 1'b0;
          gap = 1'b1;
        end
        sp_blk_corr_valid <= 1'b1;
        sp_blk_count <= next_count;
        sp_blk_data <= make_block(next_count);
        sp_blk_gap <= gap;
        sp_blk_era <= next_era;
        next_count = next_count + 48'd8;
      end else begin
        sp_blk_corr_valid <= 1'b0;
      end
    end
  end

  task automatic wait_count(longint count);
    while (longint'(cur_count) < count) @(posedge clk);
  endtask

  task automatic wait_idle_pipe();
    repeat (200) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // GPS PRN 1 taps, with the second output tap pair as a parameter
  function automatic code_cfg_t gps(bit [9:0] g2_taps);
    code_cfg_t c;
    c = '0;
    c.g1_poly = 10'h204;
    c.g2_poly = 10'h3A6;
    c.g1_init = 10'h3FF;
    c.g2_init = 10'h3FF;
    c.g1_mask = 10'h200;
    c.g2_mask = g2_taps;
    c.nz_g1_mask = 10'h200;
    c.nz_g2_mask = 10'h081;
    return c;
  endfunction

  // Without the GLONASS mode a Gold code stands in
  function automatic code_cfg_t glonass();
    code_cfg_t c;
    if (HAS_GLONASS == 0) return gps(10'h110);
    c = '0;
    c.mode = 1'b1;
    c.g1_poly = 10'h110;
    c.g1_init = 10'h1FF;
    c.g1_mask = 10'h040;
    c.nz_g1_mask = 10'h012;
    return c;
  endfunction

  function automatic entry_t start_entry(code_cfg_t c, bit [47:0] t_start, int chip,
                                         bit [31:0] frac, bit [31:0] inc, bit [31:0] freq,
                                         bit [63:0] loop);
    entry_t e;
    e = '0;
    e.kind = KAP_KIND_START;
    e.cfg = c;
    e.chip = chip[9:0];
    e.frac = frac;
    e.inc = inc;
    e.freq = freq;
    e.loop = loop;
    e.t_start = t_start;
    e.era = next_era;
    return e;
  endfunction

  function automatic entry_t reconf_entry(code_cfg_t c, bit jump, int chip, bit [31:0] frac,
                                          bit [31:0] inc, bit [31:0] freq, bit [63:0] loop);
    entry_t e;
    e = start_entry(c, '0, chip, frac, inc, freq, loop);
    e.kind = KAP_KIND_RECONF;
    e.jump = jump;
    return e;
  endfunction

  function automatic entry_t simple_entry(bit [2:0] kind, bit [63:0] loop);
    entry_t e;
    e = '0;
    e.kind = kind;
    e.loop = loop;
    return e;
  endfunction

  function automatic bit [31:0] random_inc();
    return KAP_CODE_INC_LIMIT - 32'd1 - 32'($urandom_range(0, 32'h0400_0000));
  endfunction

  // Sample count of the next epoch of a channel, from the model state after
  // its last slot
  function automatic longint next_epoch(int ch);
    longint remaining;
    remaining = longint'(m_len[ch]) * ChipOne - m_phase[ch];
    return m_at[ch] + (remaining + longint'(m_inc[ch]) - 1) / longint'(m_inc[ch]);
  endfunction

  task automatic wait_epochs(int ch, int count);
    int target;
    if (ch >= CHANNELS) return;
    target = m_epochs[ch] + count;
    while (!m_active[ch]) @(posedge clk);
    while (m_epochs[ch] < target && m_active[ch]) @(posedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    feed  = 1'b0;
    repeat (5) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      m_active[ch] = 1'b0;
      m_gen[ch] = '0;
      m_run[ch] = '0;
      m_seq[ch] = '0;
      m_cnt[ch] = '0;
      m_loss[ch] = 1'b0;
      m_first[ch] = 1'b0;
      m_partial[ch] = 1'b0;
      m_due[ch] = 1'b0;
      m_epochs[ch] = 0;
      m_loop[ch] = '0;
      m_len[ch] = 1023;
      pend[ch] = 1'b0;
      rec_seq[ch] = '0;
      seq_count[ch] = '0;
      up_present[ch] = 1'b0;
      withhold_update[ch] = 1'b0;
    end
    exp_dump.delete();
    exp_land.delete();
    exp_latch.delete();
    exp_pass.delete();
    exp_loop_late.delete();
    update_queue_ch.delete();
    update_queue_word.delete();
    update_req = 1'b0;
    commit_req = 1'b0;
    commit_go = 1'b0;
    auto_updates = 1'b0;
    latch_decided = 1'b0;
    latch_arm_req = 1'b0;
    loop_dq_full = 1'b0;
    next_count = '0;
    next_era = '0;
    skip_blocks = 0;
    unknown_gap_next = 1'b0;
    replica_ch = -1;
    cur_count = '0;
    cur_gap = 1'b0;
    cur_latch_hit = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    feed = 1'b1;
  endtask

  task automatic drain();
    feed = 1'b0;
    repeat (400) @(posedge clk);
    if (exp_dump.size() || exp_land.size() || exp_latch.size() || exp_pass.size() ||
        exp_loop_late.size()) begin
      fail($sformatf(
           "outputs missing: %0d dumps, %0d landings, %0d latch entries, %0d passes, %0d LOOP_LATE",
           exp_dump.size(),
           exp_land.size(),
           exp_latch.size(),
           exp_pass.size(),
           exp_loop_late.size()
           ));
    end
  endtask

  // Starts on every channel, epochs in the start block, at lane 0 and in
  // one pass for all channels; latches at every lane
  task automatic test_starts();
    bit [31:0] inc;
    reset_all();
    wait_count(64);
    inc = 32'h1FFF_F000;
    // Epoch in the start block: chip L-1 close to its end
    commit(0, start_entry(gps(10'h022), 200 + 3, 1022, 32'hF000_0000, inc, 32'h0123_4567, '0));
    // Epoch on lane 8 of the start block, so lane 0 of the next
    commit(1, start_entry(glonass(), 200, 510, 32'hFFFF_FFFF - 8 * inc + 2, inc, 32'hFF00_0000, '0
           ));
    // Ordinary start in mid-block
    if (CHANNELS > 2) begin
      commit(2, start_entry(gps(10'h044), 205, 17, 32'h8000_0000, random_inc(), 32'h0100_0000, '0));
    end
    if (CHANNELS > 3) begin
      commit(3, start_entry(gps(10'h088), 230, 1000, 32'h1234_5678, random_inc(), 32'hF000_0000, '0
             ));
    end
    for (int lane = 0; lane < 8; lane++) begin
      wait_count(400 + 160 * lane);
      arm_latch(48'(480 + 160 * lane + lane));
    end
    wait_epochs(0, 2);
    wait_epochs(2, 1);
    // Latches on the epoch lane of channel 1, and one sample before it
    wait_epochs(1, 1);
    wait_count(longint'(cur_count) + 16);
    arm_latch(48'(next_epoch(1)));
    wait_epochs(1, 1);
    wait_count(longint'(cur_count) + 16);
    arm_latch(48'(next_epoch(1) - 1));
    wait_epochs(1, 2);
    drain();
  endtask

  // Reconfigures with and without a jump, a retune with updates applied at
  // its epoch, a stop and a restart, with the loop processor stand-in on
  task automatic test_commits();
    bit [31:0] inc;
    bit [63:0] loop;
    reset_all();
    auto_updates = 1'b1;
    loop = 64'h0000_0001_0000_0003;
    inc = 32'h1FF0_0000;
    wait_count(16);
    commit(0, start_entry(gps(10'h022), 40, 5, 32'h4000_0000, inc, 32'h0200_0000, loop));
    commit(1, start_entry(gps(10'h300), 43, 1022, 32'h0, inc, 32'hFE00_0000, loop));
    wait_epochs(0, 3);
    commit(0, reconf_entry(gps(10'h006), 1'b0, 1000, 32'h0, inc + 32'd12345, 32'h0300_0000, loop));
    wait_epochs(0, 2);
    // Jump to L-2 at the largest fraction
    commit(0, reconf_entry(gps(10'h00C), 1'b1, 1021, 32'hFFFF_FFFF, inc, 32'h0300_0000, loop));
    wait_epochs(0, 3);
    commit(1, simple_entry(KAP_KIND_RETUNE, 64'h0000_0002_0000_0001));
    wait_epochs(1, 3);
    commit(1, simple_entry(KAP_KIND_RETUNE, '0));
    wait_epochs(1, 2);
    commit(0, simple_entry(KAP_KIND_STOP, '0));
    wait (!m_active[0]);
    commit(0, start_entry(glonass(), cur_count + 100, 3, 32'h0, inc, 32'h0, loop));
    wait_epochs(0, 3);
    // Second commit shortly after the slot read replaces the first
    wait (corr_shadow_rd_en && corr_shadow_rd_ch == 1);
    commit(1, reconf_entry(gps(10'h00C), 1'b0, 0, 32'h0, inc, 32'h0, loop));
    repeat (3) @(posedge clk);
    commit(1, reconf_entry(gps(10'h0A0), 1'b1, 400, 32'h7000_0000, inc, 32'h10, loop));
    wait_epochs(1, 3);
    drain();
  endtask

  // Gaps: loss flags, a reconfigure that clears them, starts made late by a
  // dropped span and by an era change, and a latch inside a dropped span
  task automatic test_gaps();
    bit [31:0] inc;
    reset_all();
    inc = 32'h1FFF_0000;
    wait_count(16);
    commit(0, start_entry(gps(10'h022), 50, 0, 32'h0, inc, 32'h0040_0000, '0));
    commit(1, start_entry(glonass(), 60, 200, 32'h0, inc, 32'h0, '0));
    wait_epochs(0, 1);
    arm_latch(cur_count + 200 + 30);
    skip_blocks = 10;
    wait_latch();
    if (corr_ch_loss[1:0] != 2'b11) fail("loss flags not set by the gap");
    arm_latch(cur_count + 100);
    wait_latch();
    wait_epochs(1, 1);
    commit(1, reconf_entry(glonass(), 1'b0, 0, 32'h0, inc, 32'h100, '0));
    wait_epochs(1, 2);
    if (corr_ch_loss[1]) fail("loss flag kept through a reconfigure");
    // Start inside a dropped span, and a start across an era change
    if (CHANNELS > 2) begin
      commit(2, start_entry(gps(10'h044), cur_count + 80, 7, 32'h0, inc, 32'h0, '0));
      skip_blocks = 20;
      wait_count(longint'(cur_count) + 400);
      commit(2, start_entry(gps(10'h044), cur_count + 400, 7, 32'h0, inc, 32'h0, '0));
      unknown_gap_next = 1'b1;
      wait_count(longint'(cur_count) + 800);
      if (corr_ch_active[2]) fail("start crossed an era change");
    end
    // Latch inside a dropped span
    arm_latch(cur_count + 60);
    skip_blocks = 20;
    wait_latch();
    // Start already past, then a start in time
    commit(0, simple_entry(KAP_KIND_STOP, '0));
    wait (!m_active[0]);
    commit(0, start_entry(gps(10'h022), 8, 0, 32'h0, inc, 32'h0, '0));
    wait_count(longint'(cur_count) + 200);
    commit(0, start_entry(gps(10'h022), cur_count + 100, 0, 32'h0, inc, 32'h0, '0));
    wait_epochs(0, 1);
    drain();
  endtask

  // Dumps dropped at a full queue, with the loop processor on: no update is
  // due after a dropped dump
  task automatic test_drops();
    bit [31:0] inc;
    bit [63:0] loop;
    reset_all();
    auto_updates = 1'b1;
    loop = 64'h1;
    inc = 32'h1FFF_0000;
    wait_count(16);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      commit(ch, start_entry(glonass(), 40 + 8 * ch, (300 + 40 * ch) % 500, 32'h0, inc, 32'h0, loop
             ));
    end
    wait_epochs(0, 3);
    for (int round = 0; round < 3; round++) begin
      int target;
      target = m_epochs[0] + 1;
      loop_dq_full = 1'b1;
      while (m_epochs[0] < target) @(posedge clk);
      repeat (40) @(posedge clk);
      loop_dq_full = 1'b0;
      wait_epochs(0, 2);
    end
    drain();
  endtask

  // Saturation: a slow code and samples that follow its prompt replica
  task automatic test_saturation();
    bit [31:0] inc;
    reset_all();
    inc = KAP_CODE_INC_MIN;
    replica_cfg = glonass();
    replica_ch = 0;
    replica_t0 = 48'd64;
    replica_p0 = 500 * ChipOne;
    replica_inc = inc;
    load_code(0, replica_cfg);
    for (int n = 0; n < m_len[0]; n++) replica_code[n] = m_code[0][n];
    wait_count(16);
    commit(0, start_entry(replica_cfg, 64, 500, 32'h0, inc, 32'h0, '0));
    wait_epochs(0, 2);
    drain();
    if (saturated_dumps == 0) fail("no dump saturated");
  endtask

  // An update withheld: LOOP_LATE at the epoch it was due
  task automatic test_loop_late();
    bit [31:0] inc;
    reset_all();
    auto_updates = 1'b1;
    inc = 32'h1FFF_0000;
    wait_count(16);
    commit(0, start_entry(glonass(), 40, 100, 32'h0, inc, 32'h0, 64'h5));
    wait_epochs(0, 3);
    withhold_update[0] = 1'b1;
    wait_epochs(0, 3);
    // An update of an old run is discarded at the epoch
    write_update(0, 32'h1234, inc, m_run[0] - 8'd1);
    wait_epochs(0, 2);
    drain();
    if (loop_lates_seen == 0) fail("LOOP_LATE not raised");
  endtask

  // Latches beside landings, a start-block epoch after a stop that kept its
  // loss flag, and a latch in the block where a start turns late
  task automatic test_races();
    bit [31:0] inc;
    longint epoch;
    longint era_block;
    reset_all();
    auto_updates = 1'b1;
    inc = 32'h1FF8_0000;
    wait_count(16);
    commit(0, start_entry(gps(10'h022), 40, 900, 32'h0, inc, 32'h0100_0000, '0));
    commit(1, start_entry(glonass(), 48, 100, 32'h0, inc, 32'hFF00_0000, '0));
    for (int round = 0; round < 6; round++) begin
      wait_epochs(0, 1);
      wait_count(longint'(cur_count) + 16);
      if (round % 3 == 2) begin
        commit(0, reconf_entry(gps(10'h022), round[0], 500, 32'h8000_0000, inc, 32'h0200_0000, '0));
      end else begin
        commit(0, simple_entry(KAP_KIND_RETUNE, 64'(round)));
      end
      epoch = next_epoch(0);
      arm_latch(48'((epoch % 8 == 0) ? epoch + round % 3 : epoch - 1 - round % 2));
      wait_latch();
    end

    // Loss kept through a stop, then a start that meets its epoch at once
    skip_blocks = 4;
    wait_count(longint'(cur_count) + 80);
    if (!corr_ch_loss[1]) fail("loss flag not set by the gap");
    commit(1, simple_entry(KAP_KIND_STOP, '0));
    wait (!m_active[1]);
    commit(1, start_entry(glonass(), cur_count + 83, 510, 32'hE000_0000, inc, 32'h0, '0));
    wait_epochs(1, 2);

    // Start made late by an era change in the block that also latches
    commit(1, simple_entry(KAP_KIND_STOP, '0));
    wait (!m_active[1]);
    commit(1, start_entry(glonass(), cur_count + 4000, 0, 32'h0, inc, 32'h0, '0));
    wait_count(longint'(cur_count) + 40);
    era_block = next_count;
    unknown_gap_next = 1'b1;
    arm_latch(48'(era_block + 5));
    wait_latch();
    if (corr_ch_active[1]) fail("start went on across an era change");
    wait_epochs(0, 1);
    drain();
  endtask

  // Core reset in mid-tracking, then the same channels on other codes and
  // Doppler, with whatever the RAMs kept
  task automatic test_reset();
    bit [31:0] inc;
    inc = 32'h1FFC_0000;
    reset_all();
    auto_updates = 1'b1;
    wait_count(16);
    for (int ch = 0; ch < CHANNELS && ch < 4; ch++) begin
      commit(ch, start_entry(gps(10'h022 << ch), 40 + ch, 100 * ch, 32'h0, inc, 32'h0100_0000, 64'h7
             ));
    end
    wait (m_active[0]);
    commit(0, reconf_entry(gps(10'h300), 1'b0, 0, 32'h0, inc, 32'h0100_0000, 64'h7));
    wait_epochs(0, 3);
    arm_latch(cur_count + 200);
    wait_count(longint'(cur_count) + 150);
    reset_all();
    auto_updates = 1'b1;
    wait_count(16);
    for (int ch = 0; ch < CHANNELS && ch < 4; ch++) begin
      commit(ch, start_entry(
             (ch % 2) ? glonass() : gps(
                 10'h006
             ),
             60 + 3 * ch,
             7 * ch,
             32'h1234_5678,
             inc - 32'(ch << 20),
             32'hFE00_0000 + 32'(ch << 24),
             64'h3
             ));
    end
    arm_latch(cur_count + 300);
    wait_epochs(0, 3);
    drain();
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("CORR_TEST=%s", test_name)) test_name = "all";
    errors = 0;
    $display("tb_corr: CHANNELS %0d, HAS_GLONASS %0d, test %s", CHANNELS, HAS_GLONASS, test_name);
    if (!(test_name inside {"all", "starts", "commits", "gaps", "races", "drops", "saturation",
                            "reset", "loop_late"})) begin
      fail($sformatf("no test %s", test_name));
    end

    // Tests on channel pairs need a build with two channels at least
    if (CHANNELS >= 2) begin
      if (test_name == "all" || test_name == "starts") test_starts();
      if (test_name == "all" || test_name == "commits") test_commits();
      if (test_name == "all" || test_name == "gaps") test_gaps();
      if (test_name == "all" || test_name == "races") test_races();
    end
    if (test_name == "all" || test_name == "drops") test_drops();
    if (test_name == "all" || test_name == "saturation") test_saturation();
    if (test_name == "all" || test_name == "reset") test_reset();
    if (test_name == "loop_late") test_loop_late();
    $display("tb_corr: %0d dumps, %0d dropped, %0d landings (%0d late), %0d latch entries",
             dumps_seen, drops_seen, lands_seen, late_starts_seen, latches_seen);
    $display("tb_corr: %0d updates written, %0d applied, %0d LOOP_LATE, %0d saturated dumps",
             updates_written, updates_applied, loop_lates_seen, saturated_dumps);
    $display(
        "tb_corr: epoch lanes %0d %0d %0d %0d %0d %0d %0d %0d, %0d in a start block, %0d stops, %0d jumps",
        epoch_lane_hist[0], epoch_lane_hist[1], epoch_lane_hist[2], epoch_lane_hist[3],
        epoch_lane_hist[4], epoch_lane_hist[5], epoch_lane_hist[6], epoch_lane_hist[7],
        start_epochs, stop_dumps, jump_lands);
    if (dumps_seen == 0) fail("no dump seen");
    if (errors == 0 && test_name == "all" && CHANNELS >= 2) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (epoch_lane_hist[lane] == 0) fail($sformatf("no epoch at lane %0d", lane));
      end
      if (start_epochs == 0 || stop_dumps == 0 || jump_lands == 0 || drops_seen == 0 ||
          saturated_dumps == 0 || late_starts_seen == 0 || updates_applied == 0) begin
        fail("a case of the test plan was not reached");
      end
    end
    if (errors == 0) $display("PASS tb_corr %s", test_name);
    else $display("FAIL tb_corr %s: %0d errors", test_name, errors);
    if (errors != 0) $fatal(1, "tb_corr failed");
    $finish;
  end

  initial begin
    repeat (20_000_000) @(posedge clk);
    $fatal(1, "FAIL tb_corr: time-out");
  end

endmodule
