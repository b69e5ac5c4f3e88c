// COMMIT writes swept across a channel's slot, selected by +TEST

// Series of the sweep. Each has the channel idle or active at the trial epoch E, a
// commit left pending before E (or none) and the swept commit (or none). The last one
// is the calibration: a retune pending alone, which shows each channel's write-back.
localparam int SWEEP_SERIES = 16;
localparam int SWEEP_CALIBRATION = 16;
localparam int SWEEP_NONE = -1;

function automatic string sweep_name(input int series);
  case (series)
    0: return "reconfigure";
    1: return "retune";
    2: return "stop";
    3: return "start";
    4: return "retune then reconfigure";
    5: return "reconfigure then retune";
    6: return "reconfigure then stop";
    7: return "retune then start";
    8: return "stop then start";
    9: return "stop then reconfigure";
    10: return "stop then stop";
    11: return "start then start";
    12: return "start then stop";
    13: return "start then retune";
    14: return "start then reconfigure";
    15: return "handoff start then handoff start";
    default: return "calibration";
  endcase
endfunction

function automatic bit sweep_idle(input int series);
  return series == 3 || (series >= 11 && series <= 15);
endfunction

function automatic int sweep_pending(input int series);
  case (series)
    4, 7, SWEEP_CALIBRATION: return KIND_RETUNE;
    5, 6: return KIND_RECONF;
    8, 9, 10: return KIND_STOP;
    11, 12, 13, 14: return KIND_START;
    15: return KIND_START_HO;
    default: return SWEEP_NONE;
  endcase
endfunction

function automatic int sweep_swept(input int series);
  case (series)
    0, 4, 9, 14: return KIND_RECONF;
    1, 5, 13: return KIND_RETUNE;
    2, 6, 10, 12: return KIND_STOP;
    3, 7, 8, 11: return KIND_START;
    15: return KIND_START_HO;
    default: return SWEEP_NONE;
  endcase
endfunction

// Series whose two sides give the same response, records and reads
function automatic bit sweep_blind(input int series);
  return series == 7 || series == 9 || series == 10 || series == SWEEP_CALIBRATION;
endfunction

// Expected outcome of a trial for one side: 0 when the swept commit is decided before
// the channel's slot of the block holding E, 1 when after it. Records are indexed by
// epoch, E + index x period. CH_STATUS reads must walk the states in order; the
// decision and the landing at E are steps of that walk (-1 when there is none).
int exp_resp;
bit exp_late;
int exp_records;
int exp_index[4];
int exp_gen[4];
int exp_seq[4];
int exp_run[4];
bit exp_first[4];
bit exp_partial[4];
bit exp_stop[4];
int exp_states;
int unsigned exp_state[4];
int exp_decide;
int exp_land;
int exp_gen_after;
int exp_run_after;
int exp_seq_after;

function automatic void exp_record(input int index, input int gen, input int seq, input int run,
                                   input bit first, input bit partial, input bit stop);
  exp_index[exp_records] = index;
  exp_gen[exp_records] = gen & 255;
  exp_seq[exp_records] = seq & 255;
  exp_run[exp_records] = run & 255;
  exp_first[exp_records] = first;
  exp_partial[exp_records] = partial;
  exp_stop[exp_records] = stop;
  exp_records++;
endfunction

function automatic void exp_walk(input bit active, input bit pending, input int kind,
                                 input int seq);
  exp_state[exp_states] = {8'd0, 8'(seq), 11'd0, 3'(kind), pending, active};
  exp_states++;
endfunction

function automatic void exp_after(input int gen, input int run, input int seq);
  exp_gen_after = gen;
  exp_run_after = run;
  exp_seq_after = seq;
endfunction

function automatic void sweep_expect(input int series, input int side, input int gen,
                                     input int run, input int seq);
  // The start of an active channel half a period before E took seq + 1
  int q1 = seq + 1;
  int g = gen + 1;
  int u = run + 1;
  exp_resp = RESP_OKAY;
  exp_late = 1'b0;
  exp_records = 0;
  exp_states = 0;
  exp_decide = -1;
  exp_land = -1;
  if (!sweep_idle(series)) exp_record(0, g, q1, u, 1'b1, 1'b1, 1'b0);
  case (series)
    0, 1: begin
      int kind = sweep_swept(series);
      int u_new = series == 0 ? u + 1 : u;
      exp_walk(1, 0, 0, q1);
      exp_walk(1, 1, kind, q1 + 1);
      exp_decide = 1;
      if (side == 0) begin
        exp_walk(1, 0, 0, q1 + 1);
        exp_land = 2;
        exp_record(1, g + 1, q1 + 1, u_new, series == 0, 1'b0, 1'b0);
        exp_record(2, g + 1, q1 + 1, u_new, 1'b0, 1'b0, 1'b1);
      end else begin
        exp_record(1, g, q1, u, 1'b0, 1'b0, 1'b0);
        exp_record(2, g + 1, q1 + 1, u_new, series == 0, 1'b0, 1'b1);
      end
      exp_after(g + 2, u_new, q1 + 2);
    end
    2: begin
      exp_walk(1, 0, 0, q1);
      exp_walk(1, 1, KIND_STOP, q1 + 1);
      exp_decide = 1;
      if (side == 0) begin
        exp_walk(0, 0, 0, q1 + 1);
        exp_land = 2;
        exp_stop[0] = 1'b1;
      end else begin
        exp_record(1, g, q1, u, 1'b0, 1'b0, 1'b1);
      end
      exp_after(g + 1, u, q1 + 1);
    end
    4, 5: begin
      int old_kind = sweep_pending(series);
      int new_kind = sweep_swept(series);
      int u_old = old_kind == KIND_RECONF ? u + 1 : u;
      int u_new = new_kind == KIND_RECONF ? u + 1 : u;
      exp_walk(1, 1, old_kind, q1 + 1);
      if (side == 0) begin
        exp_walk(1, 1, new_kind, q1 + 2);
        exp_walk(1, 0, 0, q1 + 2);
        exp_decide = 1;
        exp_land = 2;
        exp_record(1, g + 1, q1 + 2, u_new, new_kind == KIND_RECONF, 1'b0, 1'b0);
        exp_record(2, g + 1, q1 + 2, u_new, 1'b0, 1'b0, 1'b1);
        exp_after(g + 2, u_new, q1 + 3);
      end else begin
        exp_walk(1, 0, 0, q1 + 1);
        exp_walk(1, 1, new_kind, q1 + 2);
        exp_land = 1;
        exp_decide = 2;
        exp_record(1, g + 1, q1 + 1, u_old, old_kind == KIND_RECONF, 1'b0, 1'b0);
        exp_record(2, g + 2, q1 + 2, u_old + u_new - u, new_kind == KIND_RECONF, 1'b0, 1'b1);
        exp_after(g + 3, u_old + u_new - u, q1 + 3);
      end
    end
    6: begin
      exp_walk(1, 1, KIND_RECONF, q1 + 1);
      if (side == 0) begin
        exp_walk(1, 1, KIND_STOP, q1 + 2);
        exp_walk(0, 0, 0, q1 + 2);
        exp_decide = 1;
        exp_land = 2;
        exp_stop[0] = 1'b1;
        exp_after(g + 1, u, q1 + 2);
      end else begin
        exp_walk(1, 0, 0, q1 + 1);
        exp_walk(1, 1, KIND_STOP, q1 + 2);
        exp_land = 1;
        exp_decide = 2;
        exp_record(1, g + 1, q1 + 1, u + 1, 1'b1, 1'b0, 1'b1);
        exp_after(g + 2, u + 1, q1 + 2);
      end
    end
    7, SWEEP_CALIBRATION: begin
      if (series == 7) exp_resp = RESP_SLVERR;
      exp_walk(1, 1, KIND_RETUNE, q1 + 1);
      exp_walk(1, 0, 0, q1 + 1);
      exp_land = 1;
      exp_record(1, g + 1, q1 + 1, u, 1'b0, 1'b0, 1'b0);
      exp_record(2, g + 1, q1 + 1, u, 1'b0, 1'b0, 1'b1);
      exp_after(g + 2, u, q1 + 2);
    end
    8, 9, 10: begin
      exp_stop[0] = 1'b1;
      exp_walk(1, 1, KIND_STOP, q1 + 1);
      exp_walk(0, 0, 0, q1 + 1);
      exp_land = 1;
      exp_resp = series == 10 ? RESP_OKAY : RESP_SLVERR;
      exp_after(g + 1, u, q1 + 1);
      if (series == 8 && side == 1) begin
        exp_resp = RESP_OKAY;
        exp_walk(0, 1, KIND_START, q1 + 2);
        exp_decide = 2;
        exp_record(2, g + 2, q1 + 2, u + 1, 1'b1, 1'b1, 1'b1);
        exp_after(g + 3, u + 1, q1 + 3);
      end
    end
    3: begin
      exp_walk(0, 0, 0, seq);
      exp_walk(0, 1, KIND_START, q1);
      exp_decide = 1;
      if (side == 0) begin
        exp_walk(1, 0, 0, q1);
        exp_land = 2;
        exp_record(1, gen + 1, q1, run + 1, 1'b1, 1'b1, 1'b0);
        exp_record(2, gen + 1, q1, run + 1, 1'b0, 1'b0, 1'b1);
        exp_after(gen + 2, run + 1, q1 + 1);
      end else begin
        // Late at the next pass, so the start clears and the channel stays idle
        exp_walk(0, 0, 0, q1);
        exp_late = 1'b1;
        exp_after(gen, run, q1);
      end
    end
    11, 15: begin
      int kind = sweep_pending(series);
      exp_walk(0, 1, kind, q1);
      if (side == 0) begin
        exp_walk(0, 1, kind, q1 + 1);
        exp_decide = 1;
        exp_record(2, gen + 1, q1 + 1, run + 1, 1'b1, 1'b1, 1'b1);
        exp_after(gen + 2, run + 1, q1 + 2);
      end else begin
        exp_resp = RESP_SLVERR;
        exp_walk(1, 0, 0, q1);
        exp_land = 1;
        exp_record(1, gen + 1, q1, run + 1, 1'b1, 1'b1, 1'b0);
        exp_record(2, gen + 1, q1, run + 1, 1'b0, 1'b0, 1'b1);
        exp_after(gen + 2, run + 1, q1 + 1);
      end
    end
    12: begin
      exp_walk(0, 1, KIND_START, q1);
      if (side == 0) begin
        exp_walk(0, 0, 0, q1);
        exp_decide = 1;
        exp_after(gen, run, q1);
      end else begin
        exp_walk(1, 0, 0, q1);
        exp_walk(1, 1, KIND_STOP, q1 + 1);
        exp_land = 1;
        exp_decide = 2;
        exp_record(1, gen + 1, q1, run + 1, 1'b1, 1'b1, 1'b1);
        exp_after(gen + 2, run + 1, q1 + 1);
      end
    end
    13, 14: begin
      int kind = sweep_swept(series);
      exp_walk(0, 1, KIND_START, q1);
      exp_walk(1, 0, 0, q1);
      exp_land = 1;
      exp_record(1, gen + 1, q1, run + 1, 1'b1, 1'b1, 1'b0);
      if (side == 0) begin
        exp_resp = RESP_SLVERR;
        exp_record(2, gen + 1, q1, run + 1, 1'b0, 1'b0, 1'b1);
        exp_after(gen + 2, run + 1, q1 + 1);
      end else begin
        int u_new = kind == KIND_RECONF ? run + 2 : run + 1;
        exp_walk(1, 1, kind, q1 + 1);
        exp_decide = 2;
        exp_record(2, gen + 2, q1 + 1, u_new, kind == KIND_RECONF, 1'b0, 1'b1);
        exp_after(gen + 3, u_new, q1 + 2);
      end
    end
    default: ;
  endcase
endfunction

// Trials. Offsets are in core cycles from the falling edge at which the block holding E
// is complete at the core's input; a transfer's offset is that of the rising edge that
// completes its handshake.
int tr_series[$];
int tr_channel[$];
longint tr_epoch[$];
int tr_slot[$];
int tr_request[$];
int tr_accept[$];
int tr_response[$];
int tr_resp[$];
bit tr_late[$];
int unsigned tr_status_before[$];
int tr_side[$];
int tr_decide_lo[$];
int tr_decide_hi[$];
int tr_land_lo[$];
int tr_land_hi[$];
int poll_trial[$];
int poll_offset[$];
int unsigned poll_word[$];

// Trials of a channel: its series in turn, each first probed far ahead of the slot for
// its response time and then swept over the window
int sweep_queue_series[16][$];
int sweep_probe[SWEEP_SERIES];
int sweep_window_lo[SWEEP_SERIES];
int sweep_window[SWEEP_SERIES][$];

// Actions, each a key of (sample count << 20 | trial << 2 | step), executed in order
longint sweep_actions[$];
int sweep_write_back[16];
int sweep_pass_lo;
int sweep_pass_hi;
bit sweep_polling;
bit sweep_poll_busy;
int sweep_poll_until = 400;
int unsigned sweep_status_mask = 32'h00FF_001F;

function automatic int sweep_offset(input longint t, input longint ref_time);
  return int'((t - ref_time - core_half) / (2 * core_half));
endfunction

task automatic sweep_poll(input int trial, input int ch, input longint ref_time);
  int unsigned data;
  int resp;
  sweep_poll_busy = 1'b1;
  while (sweep_polling) begin
    host.axi_read(ch_status_addr(ch), data, resp);
    if (resp != RESP_OKAY) fail($sformatf("CH_STATUS %0d read got response %0d", ch, resp));
    poll_trial.push_back(trial);
    poll_offset.push_back(sweep_offset(host.last_read_accept, ref_time));
    poll_word.push_back(data);
  end
  sweep_poll_busy = 1'b0;
endtask

task automatic sweep_stage(input int kind, input longint epoch, input longint t_start);
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), 32'h1000_0000, 0, 0,
                    t_start);
  if (kind == KIND_START_HO) begin
    // A result 200 chips before E propagates to chip 0 at E and at E + period
    longint t_s = epoch - 3200;
    host.write_reg(REG_STG_HO_CHIP, (host.fast_len - 200) % host.fast_len);
    host.write_reg(REG_STG_HO_FRAC, 0);
    host.write_reg(REG_STG_HO_TS_LO, t_s[31:0]);
    host.write_reg(REG_STG_HO_TS_HI, {16'd0, t_s[47:32]});
    host.write_reg(REG_STG_HO_ERA, kap_dpi_era());
  end
endtask

// Steps of a trial, in sample counts from its epoch E. The offsets keep every step of
// every channel at least 100 samples from any other, so a swept write is never queued
// behind another access.
localparam int SWEEP_PREPARE_AT = 392;
localparam int SWEEP_PENDING_AT = -323;
localparam int SWEEP_FIRE_AT = -96;
localparam int SWEEP_CLEANUP_AT = 262;
localparam int SWEEP_POLL_LEAD = 8;

longint sweep_seen;

function automatic longint sweep_key(input longint count, input int trial, input int step);
  return (count << 20) | longint'(trial << 2) | longint'(step);
endfunction

// Step 0 checks that the channel is idle and, for an active series, starts it at chip
// L/2 so that its first epoch is E
task automatic sweep_prepare(input int trial);
  int unsigned word;
  int ch = tr_channel[trial];
  longint epoch = tr_epoch[trial];
  int half = host.fast_len / 2;
  host.read_reg(ch_status_addr(ch), word);
  tr_status_before[trial] = word;
  if (word[1:0] != 2'b00)
    fail($sformatf("channel %0d not idle before trial %0d: CH_STATUS 0x%08x", ch, trial, word));
  if (!sweep_idle(tr_series[trial])) begin
    sweep_stage(KIND_START, epoch, epoch - 16 * longint'(host.fast_len - half));
    host.stage_phase(half, 0, 1'b0);
    host.commit_expect(ch, KIND_START, RESP_OKAY, "start ahead of a trial");
  end
endtask

// Step 1 leaves the series' commit pending at E (a pending start has T_start = E)
task automatic sweep_pending_commit(input int trial);
  int kind = sweep_pending(tr_series[trial]);
  if (kind == SWEEP_NONE) return;
  sweep_stage(kind, tr_epoch[trial], tr_epoch[trial]);
  host.commit_expect(tr_channel[trial], kind, RESP_OKAY, "commit pending at a trial epoch");
endtask

// Step 2 writes the swept commit a requested number of cycles after the block holding E
// is complete, and reads CH_STATUS back to back around it
task automatic sweep_fire(input int trial);
  int ch = tr_channel[trial];
  int series = tr_series[trial];
  int kind = sweep_swept(series);
  longint epoch = tr_epoch[trial];
  longint period = 16 * longint'(host.fast_len);
  longint block_end = (epoch / 8) * 8 + 8;
  int block_cycles = 8 * int'(sample_half / core_half);
  int request = tr_request[trial];
  int back = 0;
  int resp = RESP_OKAY;
  longint ref_time;

  if (kind != SWEEP_NONE) sweep_stage(kind, epoch, series == 3 ? epoch : epoch + period);
  if (request < SWEEP_POLL_LEAD)
    back = (SWEEP_POLL_LEAD - request + block_cycles - 1) / block_cycles;
  if (kap_dpi_count() >= block_end - 8 * back) begin
    fail($sformatf("trial %0d on channel %0d: schedule overrun at sample 0x%0h", trial, ch,
                   kap_dpi_count()));
    return;
  end

  // The block holding E must complete exactly back blocks after the one waited for
  sweep_seen = -1;
  fork
    begin
      while (kap_dpi_count() < block_end) @(negedge clk_core);
      sweep_seen = $time;
    end
  join_none
  while (kap_dpi_count() < block_end - 8 * back) @(negedge clk_core);
  ref_time = $time + longint'(back * block_cycles) * 2 * core_half;
  host.core_wait(back * block_cycles + request - SWEEP_POLL_LEAD);
  sweep_polling = 1'b1;
  fork
    sweep_poll(trial, ch, ref_time);
  join_none
  host.core_wait(SWEEP_POLL_LEAD);

  if (kind != SWEEP_NONE) begin
    host.commit(ch, kind, resp);
    tr_accept[trial] = sweep_offset(host.last_write_accept, ref_time);
    tr_response[trial] = sweep_offset(host.last_write_response, ref_time);
  end else begin
    tr_accept[trial] = request;
    tr_response[trial] = request;
  end
  tr_resp[trial] = resp;
  while (sweep_offset($time, ref_time) < tr_response[trial] + 16 ||
         sweep_offset($time, ref_time) < sweep_poll_until)
    @(negedge clk_core);
  sweep_polling = 1'b0;
  wait (!sweep_poll_busy);
  wait (sweep_seen >= 0);
  if (sweep_seen != ref_time)
    fail($sformatf("trial %0d: block holding 0x%0h completed %0d ps after the expected edge",
                   trial, epoch, sweep_seen - ref_time));
endtask

// Step 3 reads START_LATE for the start series and stops the channel, idle by E + 2P
task automatic sweep_cleanup(input int trial);
  int unsigned word;
  int resp;
  if (tr_series[trial] == 3) begin
    host.read_reg(REG_IRQ_STATUS, word);
    tr_late[trial] = word[IRQ_START_LATE];
    if (word[IRQ_START_LATE]) host.write_reg(REG_IRQ_STATUS, 1 << IRQ_START_LATE);
  end
  host.commit(tr_channel[trial], KIND_STOP, resp);
  if (resp != RESP_OKAY)
    fail($sformatf("stop after trial %0d on channel %0d got response %0d", trial,
                   tr_channel[trial], resp));
endtask

// Latch arms swept over the completion of the block holding T_L. The arm is sampled at a
// pass start, so the last arm that captures was accepted before that block's pass began.
task automatic sweep_pass_start(input int first, input int last);
  int block_cycles = 8 * int'(sample_half / core_half);
  int done_max = -1000;
  int late_min = 1000;
  int unsigned word;
  for (int request = first; request <= last; request++) begin
    longint tag = kap_dpi_count() + 32;
    longint block_end = tag + 8;
    int back = request < 0 ? (-request + block_cycles - 1) / block_cycles : 0;
    longint ref_time;
    int accept;
    host.write_reg(REG_LATCH_T_LO, 32'(tag + 3));
    host.write_reg(REG_LATCH_T_HI, {16'd0, tag[47:32]});
    while (kap_dpi_count() < block_end - 8 * back) @(negedge clk_core);
    ref_time = $time + longint'(back * block_cycles) * 2 * core_half;
    host.core_wait(back * block_cycles + request);
    host.write_reg(REG_LATCH_ARM, 1);
    accept = sweep_offset(host.last_write_accept, ref_time);
    host.core_wait(6 * block_cycles);
    host.read_reg(REG_LATCH_STATUS, word);
    if (word[8] || word[9] == word[10]) begin
      fail($sformatf("latch armed at offset %0d not resolved: LATCH_STATUS 0x%03x", accept, word));
    end else if (word[9]) begin
      if (accept > done_max) done_max = accept;
    end else if (accept < late_min) begin
      late_min = accept;
    end
  end
  if (done_max == -1000 || late_min == 1000 || done_max >= late_min)
    fail($sformatf("latch arms from %0d to %0d: last capture at offset %0d, first late at %0d",
                   first, last, done_max, late_min));
  sweep_pass_lo = done_max;
  sweep_pass_hi = late_min;
endtask

// Each channel's write-back from the calibration: the first read with the pending
// retune gone
task automatic sweep_windows(input int n);
  int latest = 0;
  for (int c = 0; c < n; c++) begin
    int seen_pending = 0;
    int cleared = 1000;
    foreach (poll_trial[k]) begin
      int t = poll_trial[k];
      if (tr_series[t] != SWEEP_CALIBRATION || tr_channel[t] != c) continue;
      if (poll_word[k][1]) seen_pending = 1;
      else if (seen_pending && poll_offset[k] < cleared) cleared = poll_offset[k];
    end
    if (cleared == 1000) begin
      fail($sformatf("calibration of channel %0d saw no landing in %0d cycles", c,
                     sweep_poll_until));
      cleared = 0;
    end
    sweep_write_back[c] = cleared;
    if (cleared > latest) latest = cleared;
  end
  sweep_poll_until = latest + 24;
endtask

function automatic bit sweep_matches(input int trial, ref int list[$]);
  longint period = 16 * longint'(host.fast_len);
  if (tr_resp[trial] != exp_resp) return 1'b0;
  if (tr_series[trial] == 3 && tr_late[trial] != exp_late) return 1'b0;
  if (list.size() != exp_records) return 1'b0;
  for (int k = 0; k < exp_records; k++) begin
    logic [63:0] head = records[list[k]][0];
    if (rec_epoch_sample(records[list[k]][1]) != tr_epoch[trial] + exp_index[k] * period)
      return 1'b0;
    if (head[39:32] != 8'(exp_gen[k]) || head[31:24] != 8'(exp_seq[k]) ||
        head[23:16] != 8'(exp_run[k]))
      return 1'b0;
    if (head[49] != exp_first[k] || head[48] != exp_partial[k] || head[46] != exp_stop[k])
      return 1'b0;
  end
  return 1'b1;
endfunction

function automatic string sweep_describe(input int side);
  string text = $sformatf("%s, %0d records:", exp_resp == RESP_OKAY ? "OKAY" : "SLVERR",
                          exp_records);
  if (side < 0) return "";
  for (int k = 0; k < exp_records; k++)
    text = {text, $sformatf(" E+%0dP gen %0d seq %0d run %0d%s%s%s", exp_index[k], exp_gen[k],
                            exp_seq[k], exp_run[k], exp_first[k] ? " first" : "",
                            exp_partial[k] ? " partial" : "", exp_stop[k] ? " stop" : "")};
  if (exp_late) text = {text, " START_LATE"};
  return text;
endfunction

function automatic void sweep_show_trial(input int trial, ref int list[$]);
  longint period = 16 * longint'(host.fast_len);
  $display("  trial %0d, %s on channel %0d, E 0x%0h: accepted at %0d, response %0d at %0d%s",
           trial, sweep_name(tr_series[trial]), tr_channel[trial], tr_epoch[trial],
           tr_accept[trial], tr_resp[trial], tr_response[trial],
           tr_series[trial] == 3 ? (tr_late[trial] ? ", START_LATE" : ", no START_LATE") : "");
  foreach (list[k]) begin
    logic [63:0] head = records[list[k]][0];
    longint e = rec_epoch_sample(records[list[k]][1]) - tr_epoch[trial];
    $display("    record at E+%0d: gen %0d seq %0d run %0d%s%s%s", e, head[39:32], head[31:24],
             head[23:16], head[49] ? " first" : "", head[48] ? " partial" : "",
             head[46] ? " stop" : "");
  end
endfunction

// Sides of every trial from its records, response and START_LATE, then the CH_STATUS
// reads, the channels' write-back and the sweep of each series
int sweep_counts[3];
bit sweep_trace;
string sweep_figure;

task automatic sweep_analyse(input int n, input longint quiet_from[16]);
  longint period = 16 * longint'(host.fast_len);
  int trials = tr_series.size();
  int gen[16];
  int run[16];
  int seq[16];
  bit lost[16];
  int land_lo[16];
  int land_hi[16];
  int poll_first[$];
  int poll_count[$];
  int expected_records[16];
  int latency_min = 1000;
  int latency_max = -1;
  int relative_min = 1000;
  int relative_max = -1000;
  int offsets_min = 1000000;
  int offsets_max = 0;
  int held = 0;
  int margin = 1000;
  string switches = "";
  string landings = "";

  for (int c = 0; c < 16; c++) begin
    gen[c] = 2;
    run[c] = 1;
    seq[c] = 2;
    lost[c] = 1'b0;
    land_lo[c] = -1000;
    land_hi[c] = 1000;
    expected_records[c] = 0;
  end
  for (int t = 0; t < trials; t++) begin
    poll_first.push_back(-1);
    poll_count.push_back(0);
  end
  foreach (poll_trial[k]) begin
    if (poll_first[poll_trial[k]] < 0) poll_first[poll_trial[k]] = k;
    poll_count[poll_trial[k]]++;
  end

  // Each trial in the order of its channel's epochs
  for (int t = 0; t < trials; t++) begin
    int c = tr_channel[t];
    int series = tr_series[t];
    int list[$];
    bit match[2];
    int side;
    int step = 0;
    int decide_lo = -1000;
    int decide_hi = 1000;
    int land_before = -1000;
    int land_after = 1000;

    list.delete();
    tr_side[t] = -1;
    if (lost[c]) continue;
    foreach (records[k]) begin
      longint e = rec_epoch_sample(records[k][1]);
      if (rec_channel(records[k][0]) == c && e >= tr_epoch[t] && e <= tr_epoch[t] + 2 * period)
        list.push_back(k);
    end
    if (tr_status_before[t][23:16] != 8'(seq[c]))
      fail($sformatf("trial %0d on channel %0d: sequence number %0d before it, expected %0d", t,
                     c, tr_status_before[t][23:16], seq[c] & 255));
    for (int s = 0; s < 2; s++) begin
      sweep_expect(series, s, gen[c], run[c], seq[c]);
      match[s] = sweep_matches(t, list);
    end
    side = match[0] ? 0 : (match[1] ? 1 : -1);
    if (side == 0 && sweep_blind(series)) side = 2;
    if (side < 0) begin
      fail($sformatf("trial %0d (%s on channel %0d, accepted at offset %0d) matches neither side",
                     t, sweep_name(series), c, tr_accept[t]));
      sweep_show_trial(t, list);
      sweep_expect(series, 0, gen[c], run[c], seq[c]);
      $display("    decided before the slot: %s", sweep_describe(0));
      sweep_expect(series, 1, gen[c], run[c], seq[c]);
      $display("    decided after the slot: %s", sweep_describe(1));
      lost[c] = 1'b1;
      continue;
    end
    tr_side[t] = side;
    sweep_counts[side]++;
    if (sweep_trace)
      $display("[sweep] trial %0d %s ch %0d request %0d accept %0d response %0d resp %0d side %0d",
               t, sweep_name(series), c, tr_request[t], tr_accept[t], tr_response[t], tr_resp[t],
               side);
    sweep_expect(series, side == 1, gen[c], run[c], seq[c]);
    expected_records[c] += exp_records;

    // CH_STATUS walks the states in order; the decision is not seen before the write is
    // accepted and is seen once its B response has come
    for (int k = poll_first[t]; k >= 0 && k < poll_first[t] + poll_count[t]; k++) begin
      int next = step;
      int offset = poll_offset[k];
      while (next < exp_states && (poll_word[k] & sweep_status_mask) != exp_state[next]) next++;
      if (next == exp_states) begin
        fail($sformatf("trial %0d (%s on channel %0d): CH_STATUS 0x%08x at offset %0d out of order",
                       t, sweep_name(series), c, poll_word[k], offset));
        sweep_show_trial(t, list);
        break;
      end
      step = next;
      if (exp_decide >= 0) begin
        if (step < exp_decide && offset > decide_lo) decide_lo = offset;
        if (step >= exp_decide && offset < decide_hi) decide_hi = offset;
        if (step >= exp_decide && offset < tr_accept[t])
          fail($sformatf("trial %0d (%s on channel %0d): decided at offset %0d, accepted at %0d",
                         t, sweep_name(series), c, offset, tr_accept[t]));
        if (step < exp_decide && offset >= tr_response[t])
          fail($sformatf("trial %0d (%s on channel %0d): undecided at offset %0d, answered at %0d",
                         t, sweep_name(series), c, offset, tr_response[t]));
      end
      if (exp_land >= 0) begin
        if (step < exp_land && offset > land_before) land_before = offset;
        if (step >= exp_land && offset < land_after) land_after = offset;
      end
    end
    tr_decide_lo[t] = decide_lo;
    tr_decide_hi[t] = decide_hi;
    if (exp_decide >= 0 && decide_lo > -1000 && tr_response[t] - decide_lo < margin)
      margin = tr_response[t] - decide_lo;
    if (sweep_trace)
      $display("[sweep] trial %0d decided %0d..%0d landed %0d..%0d", t, decide_lo, decide_hi,
               land_before, land_after);
    tr_land_lo[t] = land_before;
    tr_land_hi[t] = land_after;
    if (exp_land >= 0 && land_before > -1000 && land_after < 1000) begin
      if (land_before > land_lo[c]) land_lo[c] = land_before;
      if (land_after < land_hi[c]) land_hi[c] = land_after;
    end
    if (series != SWEEP_CALIBRATION) begin
      int latency = tr_response[t] - tr_accept[t];
      if (latency > 256)
        fail($sformatf("trial %0d (%s on channel %0d): B response %0d cycles after the write",
                       t, sweep_name(series), c, latency));
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (tr_slot[t] >= 0 && sweep_probe[series] >= 0) begin
        int probe = sweep_probe[series];
        if (latency - (tr_response[probe] - tr_accept[probe]) > held)
          held = latency - (tr_response[probe] - tr_accept[probe]);
      end
    end
    gen[c] = exp_gen_after;
    run[c] = exp_run_after;
    seq[c] = exp_seq_after;
  end

  // Every record after the pass-start sweep belongs to a trial
  for (int c = 0; c < n; c++) begin
    int seen = 0;
    foreach (records[k]) begin
      if (rec_channel(records[k][0]) == c && rec_epoch_sample(records[k][1]) >= quiet_from[c])
        seen++;
    end
    if (!lost[c] && seen != expected_records[c])
      fail($sformatf("channel %0d: %0d records in its trials, %0d expected", c, seen,
                     expected_records[c]));
  end

  // One write-back offset per channel across its trials
  for (int c = 0; c < n; c++) begin
    if (land_lo[c] >= land_hi[c])
      fail($sformatf("channel %0d: write-back after offset %0d in one trial, by %0d in another",
                     c, land_lo[c], land_hi[c]));
    landings = {landings, $sformatf("%s%0d..%0d", c ? " " : "", land_lo[c], land_hi[c])};
  end

  // A decision before the slot comes before its write-back, one after it comes after
  for (int t = 0; t < trials; t++) begin
    int c = tr_channel[t];
    if (tr_side[t] < 0) continue;
    sweep_expect(tr_series[t], tr_side[t] == 1, 0, 0, 0);
    if (exp_decide < 0) continue;
    if (tr_side[t] == 0 && tr_decide_lo[t] >= land_hi[c])
      fail($sformatf({"trial %0d (%s on channel %0d): landed at E but undecided at offset %0d, ",
                      "write-back by %0d"}, t, sweep_name(tr_series[t]), c, tr_decide_lo[t],
                     land_hi[c]));
    if (tr_side[t] == 1 && tr_decide_hi[t] <= land_lo[c])
      fail($sformatf({"trial %0d (%s on channel %0d): landed at E + P but decided by offset ",
                      "%0d, write-back after %0d"}, t, sweep_name(tr_series[t]), c,
                     tr_decide_hi[t], land_lo[c]));
  end

  // Each series turns from this epoch to the next exactly once, never for a commit
  // answered before the pass began, and always for one accepted after the write-back
  for (int series = 0; series < SWEEP_SERIES; series++) begin
    int order[$];
    int changes = 0;
    int first_next = 1000;
    int c = -1;
    int reach = -1000;
    int offsets = 0;
    order.delete();
    for (int t = 0; t < trials; t++) begin
      if (tr_series[t] != series || tr_side[t] < 0) continue;
      c = tr_channel[t];
      begin
        int at = order.size();
        while (at > 0 && tr_accept[order[at-1]] > tr_accept[t]) at--;
        order.insert(at, t);
      end
      if (tr_slot[t] >= 0) begin
        offsets++;
        if (tr_accept[t] - land_hi[c] < relative_min) relative_min = tr_accept[t] - land_hi[c];
        if (tr_accept[t] - land_hi[c] > relative_max) relative_max = tr_accept[t] - land_hi[c];
      end
      if (tr_accept[t] > reach) reach = tr_accept[t];
    end
    if (offsets < offsets_min) offsets_min = offsets;
    if (offsets > offsets_max) offsets_max = offsets;
    if (order.size() == 0) fail($sformatf("%s: no trial", sweep_name(series)));
    if (sweep_blind(series) || order.size() == 0) continue;
    foreach (order[k]) begin
      int t = order[k];
      if (k > 0 && tr_side[t] != tr_side[order[k-1]]) changes++;
      if (tr_side[t] == 1 && tr_accept[t] < first_next) first_next = tr_accept[t];
      if (tr_side[t] == 0 && tr_accept[t] > land_hi[c])
        fail($sformatf("%s on channel %0d: landed at E, accepted at %0d, write-back at %0d",
                       sweep_name(series), c, tr_accept[t], land_hi[c]));
      if (tr_side[t] == 1 && tr_response[t] <= sweep_pass_lo)
        fail($sformatf("%s on channel %0d: landed at E + P, answered at %0d before the pass began",
                       sweep_name(series), c, tr_response[t]));
    end
    if (changes != 1 || tr_side[order[0]] != 0 || tr_side[order[order.size()-1]] != 1)
      fail($sformatf("%s on channel %0d: %0d changes of outcome over accept offsets %0d to %0d",
                     sweep_name(series), c, changes, tr_accept[order[0]],
                     tr_accept[order[order.size()-1]]));
    if (reach < land_hi[c] + 8)
      fail($sformatf("%s on channel %0d: sweep ends at offset %0d, write-back at %0d",
                     sweep_name(series), c, reach, land_hi[c]));
    switches = {switches, $sformatf("%s%0d:%0d", switches == "" ? "" : " ", series,
                                    first_next - land_hi[c])};
  end

  sweep_figure = $sformatf(
      {"FIGURE commit_slot_sweep: %0d series on %0d channels, %0d to %0d offsets a series, ",
       "accepted %0d to %0d cycles from the write-back; landed at E %0d, at E + P %0d, ",
       "side not visible %0d; first E + P offset by series %s; B response %0d to %0d cycles, ",
       "at most %0d more than far from the slot and at least %0d after an undecided read; ",
       "pass start after %0d, by %0d; ",
       "write-back by channel %s"},
      SWEEP_SERIES, n, offsets_min, offsets_max, relative_min, relative_max, sweep_counts[0],
      sweep_counts[1], sweep_counts[2], switches, latency_min, latency_max, held, margin,
      sweep_pass_lo, sweep_pass_hi, landings);
endtask


function automatic int sweep_new_trial(input int series, input int ch, input longint epoch,
                                       input int slot);
  longint period = 16 * longint'(host.fast_len);
  int t = tr_series.size();
  tr_series.push_back(series);
  tr_channel.push_back(ch);
  tr_epoch.push_back(epoch);
  tr_slot.push_back(slot);
  tr_request.push_back(0);
  tr_accept.push_back(0);
  tr_response.push_back(0);
  tr_resp.push_back(RESP_OKAY);
  tr_late.push_back(1'b0);
  tr_status_before.push_back(0);
  tr_side.push_back(-1);
  tr_decide_lo.push_back(0);
  tr_decide_hi.push_back(0);
  tr_land_lo.push_back(0);
  tr_land_hi.push_back(0);
  sweep_actions.push_back(sweep_key(epoch - period + SWEEP_PREPARE_AT, t, 0));
  sweep_actions.push_back(sweep_key(epoch + SWEEP_PENDING_AT, t, 1));
  sweep_actions.push_back(sweep_key(epoch + SWEEP_FIRE_AT, t, 2));
  sweep_actions.push_back(sweep_key(epoch + period * 3 / 2 + SWEEP_CLEANUP_AT, t, 3));
  return t;
endfunction

// The next trial of a channel, or none when its series are done. A window runs from
// ahead cycles more than the probe's response time before the write-back to after
// cycles past the write-back, in a seeded order.
function automatic bit sweep_next(input int ch, input longint epoch, input int ahead,
                                  input int after);
  while (sweep_queue_series[ch].size() > 0) begin
    int series = sweep_queue_series[ch][0];
    if (sweep_probe[series] < 0) begin
      sweep_probe[series] = sweep_new_trial(series, ch, epoch, -1);
      return 1'b1;
    end
    if (sweep_window_lo[series] == -100000) begin
      int latency = tr_response[sweep_probe[series]] - tr_accept[sweep_probe[series]];
      int size;
      sweep_window_lo[series] = sweep_write_back[ch] - latency - ahead;
      size = latency + ahead + after + 1;
      for (int i = 0; i < size; i++) sweep_window[series].push_back(i);
      for (int i = size - 1; i > 0; i--) begin
        int j = int'(host.rand_below(i + 1));
        int keep = sweep_window[series][i];
        sweep_window[series][i] = sweep_window[series][j];
        sweep_window[series][j] = keep;
      end
    end
    if (sweep_window[series].size() > 0) begin
      void'(sweep_new_trial(series, ch, epoch, sweep_window[series].pop_front()));
      return 1'b1;
    end
    void'(sweep_queue_series[ch].pop_front());
  end
  return 1'b0;
endfunction

// ----------------------------------------------------------------------------
// Series s runs on channel s modulo the channels used, up to 16. Trials of a channel are
// three periods apart and the channels' epochs 2L + 1 samples apart, so every lane is
// used and every step of every channel is at least 100 samples from any other.
task automatic test_commit_slot_sweep();
  int n = CHANNELS < 16 ? CHANNELS : 16;
  int ahead = 24;
  int after = 12;
  int probe_request = -300;
  int round = 0;
  bit more = 1'b1;
  bit windows_set = 1'b0;
  longint period;
  longint stride;
  longint base;
  longint t0;
  longint next_round_at;
  longint quiet_from[16];

  void'($value$plusargs("SWEEP_AHEAD=%d", ahead));
  void'($value$plusargs("SWEEP_AFTER=%d", after));
  sweep_trace = $test$plusargs("SWEEP_TRACE");
  test_setup(16.0, 160.0, 4.0, 2.0, 40.0);
  gap_percent = 0;
  bring_up();
  host.ready_delay_max = 0;
  period = 16 * longint'(host.fast_len);
  stride = 2 * longint'(host.fast_len) + 1;

  // Pass start, with every channel tracking
  t0 = align8(host.now_count() + 2000);
  for (int c = 0; c < n; c++) host.start_fast(c, random_carrier(), 32'h1000_0000, 0, 0, t0);
  host.wait_count(t0 + 200);
  sweep_pass_start(-8, 56);
  for (int c = 0; c < n; c++)
    host.commit_expect(c, KIND_STOP, RESP_OKAY, "stop after the pass-start sweep");

  // Work of each channel
  for (int s = 0; s < SWEEP_SERIES; s++) begin
    sweep_queue_series[s%n].push_back(s);
    sweep_probe[s] = -1;
    sweep_window_lo[s] = -100000;
  end
  base = align8(host.now_count() + 2 * period) + 5;
  for (int c = 0; c < n; c++) quiet_from[c] = base - period + c * stride;
  next_round_at = base - period;

  // Rounds are laid out once the previous round's swept writes are done
  while (1) begin
    if (more && (sweep_actions.size() == 0 || (sweep_actions[0] >> 20) >= next_round_at)) begin
      more = 1'b0;
      for (int c = 0; c < n; c++) begin
        longint epoch = base + 3 * period * round + c * stride;
        if (round == 0) begin
          void'(sweep_new_trial(SWEEP_CALIBRATION, c, epoch, 0));
          more = 1'b1;
        end else if (sweep_next(c, epoch, ahead, after)) begin
          more = 1'b1;
        end
      end
      sweep_actions.sort();
      round++;
      next_round_at = base + 3 * period * round - period;
      time_limit_ps = $time + 64'd20_000_000_000;
      continue;
    end
    if (sweep_actions.size() == 0) break;
    begin
      longint key = sweep_actions.pop_front();
      longint count = key >> 20;
      int trial = int'((key >> 2) & 64'h3FFFF);
      int step = int'(key & 64'h3);
      if (step != 2 && kap_dpi_count() > count + 64)
        fail($sformatf("trial %0d step %0d: schedule overrun at sample 0x%0h", trial, step,
                       kap_dpi_count()));
      host.wait_count(count);
      case (step)
        0: sweep_prepare(trial);
        1: sweep_pending_commit(trial);
        2: begin
          if (tr_series[trial] == SWEEP_CALIBRATION) begin
            tr_request[trial] = 0;
          end else begin
            if (!windows_set) sweep_windows(n);
            windows_set = 1'b1;
            tr_request[trial] = tr_slot[trial] < 0 ? probe_request :
                sweep_window_lo[tr_series[trial]] + tr_slot[trial];
          end
          sweep_fire(trial);
        end
        default: sweep_cleanup(trial);
      endcase
    end
  end

  host.wait_count(host.now_count() + period);
  quiesce();
  drain_stream();
  sweep_analyse(n, quiet_from);
  $display("%s", sweep_figure);
  result_detail = $sformatf(", %0d trials: %0d landed at E, %0d at E + P, %0d side not visible",
                            tr_series.size(), sweep_counts[0], sweep_counts[1], sweep_counts[2]);
  finish_test();
endtask

function automatic bit is_sweep_test(input string name);
  return name == "commit_slot_sweep";
endfunction
