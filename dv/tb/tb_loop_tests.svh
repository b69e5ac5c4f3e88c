// Closed-loop tracking and reconfiguration tests, selected by +TEST

import "DPI-C" function int kap_dpi_loop_examples();
import "DPI-C" function int kap_dpi_if_data(
  input int sat,
  input longint sample
);

// Loop parameter fields
typedef struct {
  int pll_k1;
  int pll_k2;
  int fll_kf;
  int dll_kd;
  int est_log;
  int carr_on;
  int carr_off;
  int pld_log;
  int aid_ratio;
  int code_on;
  int bit_len;
  int bs_k;
  int fll_wide;
} loop_set_t;

function automatic longint unsigned loop_word(input loop_set_t s);
  longint unsigned w = 0;
  w |= 64'(s.pll_k1 & 'h1F);
  w |= 64'(s.pll_k2 & 'h1F) << 5;
  w |= 64'(s.fll_kf & 'h1F) << 10;
  w |= 64'(s.dll_kd & 'hF) << 15;
  w |= 64'(s.est_log & 'h7) << 19;
  w |= 64'(s.carr_on & 'hF) << 22;
  w |= 64'(s.carr_off & 'hF) << 26;
  w |= 64'(s.pld_log & 'h3) << 30;
  w |= 64'(s.aid_ratio & 'hFFFF) << 32;
  w |= 64'(s.code_on & 'h3F) << 48;
  w |= 64'(s.bit_len & 'h1) << 54;
  w |= 64'(s.bs_k & 'hF) << 55;
  w |= 64'(s.fll_wide & 'h1) << 59;
  return w;
endfunction

// Shifts to take off at ratio times the sample rate a set was made for
function automatic int doublings(input real ratio);
  int count = 0;
  while (ratio >= 1.414) begin
    ratio = ratio / 2.0;
    count++;
  end
  while (ratio < 0.707) begin
    ratio = ratio * 2.0;
    count--;
  end
  return count;
endfunction

// Pull-in gains for samples_per_epoch samples in a code period. The shifts were
// tried on the loop model at 5,000 samples, where the FLL takes out a few hundred Hz
// in about 50 epochs. We keep PLL_K2 only four below PLL_K1 because the FLL also
// cancels the frequency step of the proportional path, which leaves the integral
// path alone to settle the phase. Each doubling of the rate takes one off every
// shift.
function automatic loop_set_t loop_tracking(input real samples_per_epoch, input bit glonass);
  loop_set_t s;
  int offset = doublings(samples_per_epoch / 5000.0);
  s.pll_k1 = 17 - offset;
  s.pll_k2 = 13 - offset;
  s.fll_kf = 15 - offset;
  s.dll_kd = 9 - offset;
  s.est_log = 4;
  s.carr_on = 11;
  s.carr_off = 8;
  s.pld_log = 2;
  s.aid_ratio = glonass ? 21406 : 43577;
  s.code_on = 30;
  s.bit_len = 0;
  s.bs_k = 3;
  s.fll_wide = 0;
  return s;
endfunction

// Typical set for GPS at 16 MSPS, as firmware scales it: one off every shift per
// doubling of the sample rate, rounded to the nearest doubling
function automatic loop_set_t loop_typical(input real samples_per_epoch, input bit glonass);
  loop_set_t s;
  int offset = doublings(samples_per_epoch / 16000.0);
  s.pll_k1 = 15 - offset;
  s.pll_k2 = 11 - offset;
  s.fll_kf = 10 - offset;
  s.dll_kd = 7 - offset;
  s.est_log = 5;
  s.carr_on = 13;
  s.carr_off = 10;
  s.pld_log = 2;
  s.aid_ratio = glonass ? 21406 : 43577;
  s.code_on = 30;
  s.bit_len = 0;
  s.bs_k = 8;
  s.fll_wide = 0;
  return s;
endfunction

// Record fields
typedef struct {
  int ch;
  bit stop;
  bit carr_lock;
  bit code_lock;
  bit bit_sync;
  bit nav_valid;
  bit nav_bit;
  int gen;
  int seq;
  int run;
  int epochs;
  longint epoch_sample;
  int unsigned carr_word;
  real cn0;
} rec_view_t;

function automatic rec_view_t view(input record_t r);
  rec_view_t v;
  v.ch = int'(r[0][55:50]);
  v.stop = r[0][46];
  v.carr_lock = r[0][45];
  v.code_lock = r[0][44];
  v.bit_sync = r[0][43];
  v.nav_valid = r[0][42];
  v.nav_bit = r[0][41];
  v.gen = int'(r[0][39:32]);
  v.seq = int'(r[0][31:24]);
  v.run = int'(r[0][23:16]);
  v.epochs = int'(r[0][15:0]);
  v.epoch_sample = longint'(r[1][47:0]);
  v.carr_word = r[2][63:32];
  v.cn0 = real'(r[3][47:32]) / 256.0;
  return v;
endfunction

function automatic bit records_equal(input record_t a, input record_t b);
  for (int k = 0; k < 8; k++) if (a[k] !== b[k]) return 1'b0;
  return 1'b1;
endfunction

// Arrival time of each record's last beat, in step with the records queue
longint loop_record_times[$];

always @(posedge clk_core) begin
  if (rst_core_n && m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
    loop_record_times.push_back($time);
  end
end

real loop_fs;
longint if_offset;

task automatic loop_setup(input real sample_mhz, input real if_mhz, input real limit_ms);
  test_setup(sample_mhz, 10.0 * sample_mhz, if_mhz, 2.0, limit_ms);
  loop_fs = sample_mhz * 1.0e6;
  gap_percent = 0;
  if (kap_dpi_loop_examples() != 0) fail("loop model misses a worked example of the specification");
endtask

// Offset of the synthesizer's sample index over the sample count. Taken just after
// a sample edge, when every sample drawn from the synthesizer has been logged.
task automatic sync_if_offset();
  @(posedge clk_sample);
  #1;
  if_offset = kap_dpi_if_index() - host.now_count();
endtask

function automatic int sat_length(input int sat);
  return kap_dpi_sat_mode(sat) != 0 ? SINGLE_LEN : GOLD_LEN;
endfunction

// Samples in one code period (1 ms for both kinds of code)
function automatic longint period_samples(input int sat);
  real chip_rate = sat_length(sat) == SINGLE_LEN ? 0.511e6 : 1.023e6;
  return longint'(real'(sat_length(sat)) / chip_rate * loop_fs);
endfunction

function automatic int unsigned hz_word(input real hz);
  return 32'(longint'(hz / loop_fs * 4294967296.0));
endfunction

function automatic real word_hz(input int signed word);
  return real'(word) / 4294967296.0 * loop_fs;
endfunction

// Seeded draws: a frequency error in Hz and a code error in chips, each of either sign
function automatic real random_hz(input int span);
  return real'(int'(host.rand_below(2 * span + 1)) - span);
endfunction

function automatic real random_chips(input int span_hundredths);
  return real'(int'(host.rand_below(2 * span_hundredths + 1)) - span_hundredths) / 100.0;
endfunction

// Code phase of a satellite at sample count t, moved by chip_error chips, as
// chip x 2^32 + fraction
function automatic longint sat_phase(input int sat, input longint t, input real chip_error);
  int unsigned chip;
  int unsigned frac;
  longint span = longint'(sat_length(sat)) << 32;
  longint phase;
  kap_dpi_if_phase(sat, t + if_offset, chip, frac);
  phase = (longint'(chip) << 32) + longint'(frac) + longint'(chip_error * 4294967296.0);
  if (phase < 0) phase += span;
  if (phase >= span) phase -= span;
  return phase;
endfunction

// Staged start of channel ch on a satellite with a carrier error and a code phase
// error, either as a plain start or as a start from an acquisition result at T_s
int unsigned staged_dopp[64];
longint staged_phase[64];

task automatic stage_tracking(input int ch, input int sat, input longint t_start,
                              input longint unsigned params, input real freq_error_hz,
                              input real chip_error, input bit handoff);
  int unsigned dopp = kap_dpi_if_word(sat, WORD_DOPP) + hz_word(freq_error_hz);
  int unsigned carr_if = kap_dpi_if_word(sat, WORD_IF);
  int unsigned rate = kap_dpi_if_word(sat, WORD_RATE);
  int unsigned ratio = kap_dpi_if_word(sat, WORD_RATIO);
  longint t_s = t_start - 1500 - longint'(host.rand_below(3000));
  longint phase;
  int unsigned era;
  if (t_s < 0) t_s = 0;
  sync_if_offset();
  phase = sat_phase(sat, handoff ? t_s : t_start, chip_error);
  staged_dopp[ch] = dopp;
  staged_phase[ch] = phase;
  host.stage_sat_code(sat);
  host.stage_words(carr_if, dopp, rate, ratio);
  if (handoff) begin
    host.read_reg(REG_STATUS, era);
    host.write_reg(REG_STG_HO_CHIP, 32'(phase >> 32));
    host.write_reg(REG_STG_HO_FRAC, phase[31:0]);
    host.write_reg(REG_STG_HO_TS_LO, t_s[31:0]);
    host.write_reg(REG_STG_HO_TS_HI, {16'd0, t_s[47:32]});
    host.write_reg(REG_STG_HO_ERA, era & 32'hF);
  end else begin
    host.stage_phase(32'(phase >> 32), phase[31:0], 1'b0);
  end
  host.stage_t_start(t_start);
  host.stage_loop(params);
endtask

task automatic start_tracking(input int ch, input int sat, input longint t_start,
                              input longint unsigned params, input real freq_error_hz,
                              input real chip_error, input bit handoff);
  int kind = handoff ? KIND_START_HO : KIND_START;
  stage_tracking(ch, sat, t_start, params, freq_error_hz, chip_error, handoff);
  host.commit_expect(ch, kind, RESP_OKAY, "start in closed loop");
endtask

// Records of one channel among records[from] to records[upto - 1]
function automatic void channel_records(input int ch, input int from, input int upto,
                                        ref int index[$]);
  index.delete();
  for (int k = from; k < upto && k < records.size(); k++) begin
    if (rec_channel(records[k][0]) == ch) index.push_back(k);
  end
endfunction

// Watch irq with only the given interrupt bits enabled
bit irq_watch_on;

task automatic watch_irq(input int unsigned bits, input string what);
  host.write_reg(REG_IRQ_ENABLE, bits);
  irq_watch_on = 1'b1;
  fork
    begin
      while (irq_watch_on) begin
        @(negedge clk_core);
        if (irq_watch_on && irq) begin
          fail($sformatf("irq raised with only %s enabled", what));
          irq_watch_on = 1'b0;
        end
      end
    end
  join_none
endtask

// Tracking quality of a channel on a satellite
typedef struct {
  int  records;
  int  carr_lock_at;
  int  code_lock_at;
  int  bit_sync_at;
  int  nav_bits;
  int  nav_wrong;
  int  nav_gaps;
  int  lock_losses;
  real cn0_sum;
  int  cn0_count;
  real cn0_low;
  real cn0_high;
} track_report_t;

function automatic track_report_t track_report(input int ch, input int sat);
  track_report_t rep;
  int index[$];
  int polarity = -1;
  int last_nav_epoch = -1;
  longint half = period_samples(sat) / 2;
  rep = '{default: 0};
  rep.carr_lock_at = -1;
  rep.code_lock_at = -1;
  rep.bit_sync_at = -1;
  rep.cn0_low = 1.0e9;
  rep.cn0_high = -1.0e9;
  channel_records(ch, 0, records.size(), index);
  rep.records = index.size();
  foreach (index[n]) begin
    rec_view_t v = view(records[index[n]]);
    if (v.carr_lock && rep.carr_lock_at < 0) rep.carr_lock_at = n;
    if (v.code_lock && rep.code_lock_at < 0) rep.code_lock_at = n;
    if (v.bit_sync && rep.bit_sync_at < 0) rep.bit_sync_at = n;
    if (rep.carr_lock_at >= 0 && !v.carr_lock) rep.lock_losses++;
    if (rep.carr_lock_at >= 0) begin
      rep.cn0_sum += v.cn0;
      rep.cn0_count++;
      if (v.cn0 < rep.cn0_low) rep.cn0_low = v.cn0;
      if (v.cn0 > rep.cn0_high) rep.cn0_high = v.cn0;
    end

    // The data bit in the middle of the dump's code period, up to the Costas sign
    if (v.nav_valid) begin
      int data = kap_dpi_if_data(sat, v.epoch_sample - half + if_offset);
      int flip = int'(v.nav_bit) ^ data;
      if (polarity < 0) polarity = flip;
      else if (flip != polarity) rep.nav_wrong++;
      if (last_nav_epoch >= 0 && v.epochs - last_nav_epoch != 20) rep.nav_gaps++;
      last_nav_epoch = v.epochs;
      rep.nav_bits++;
    end
  end
  return rep;
endfunction

// Wait until channel ch has bit sync and nav_bits navigation bits, or until the
// sample count reaches limit
task automatic wait_bit_sync(input int ch, input int sat, input int nav_bits, input longint limit);
  track_report_t rep;
  while (host.now_count() < limit) begin
    host.wait_samples(longint'(loop_fs / 200.0));
    rep = track_report(ch, sat);
    if (rep.bit_sync_at >= 0 && rep.nav_bits >= nav_bits) break;
  end
endtask

// Code phase of the signal at an epoch of the channel, in chips from chip 0
function automatic real code_offset_chips(input int sat, input longint epoch_sample);
  int unsigned chip;
  int unsigned frac;
  real chips;
  kap_dpi_if_phase(sat, epoch_sample + if_offset, chip, frac);
  chips = real'(chip) + real'(frac) / 4294967296.0;
  if (chips > sat_length(sat) / 2) chips -= sat_length(sat);
  return chips;
endfunction

task automatic check_tracking(input int ch, input int sat, input real cn0_db, input int min_bits,
                              input string what);
  track_report_t rep = track_report(ch, sat);
  int index[$];
  rec_view_t last;
  real cn0_mean;
  real freq_error;
  real code_error;
  int unsigned wanted;
  int unsigned status;

  channel_records(ch, 0, records.size(), index);
  if (index.size() == 0) begin
    fail($sformatf("%s: channel %0d has no records", what, ch));
    return;
  end
  last = view(records[index[$]]);
  if (rep.carr_lock_at < 0 || rep.code_lock_at < 0 || rep.bit_sync_at < 0) begin
    fail($sformatf(
         "%s: channel %0d locks at records %0d, %0d, bit sync at %0d of %0d",
         what,
         ch,
         rep.carr_lock_at,
         rep.code_lock_at,
         rep.bit_sync_at,
         rep.records
         ));
  end
  if (!last.carr_lock || !last.code_lock || !last.bit_sync) begin
    fail($sformatf(
         "%s: channel %0d ends with carrier lock %0d, code lock %0d, bit sync %0d",
         what,
         ch,
         last.carr_lock,
         last.code_lock,
         last.bit_sync
         ));
  end
  if (rep.nav_bits < min_bits || rep.nav_wrong != 0 || rep.nav_gaps != 0) begin
    fail($sformatf(
         "%s: channel %0d gave %0d navigation bits, %0d wrong, %0d gaps",
         what,
         ch,
         rep.nav_bits,
         rep.nav_wrong,
         rep.nav_gaps
         ));
  end

  // C/N0 after carrier lock: the mean within 1 dB, every estimate within 4 dB
  cn0_mean = rep.cn0_count ? rep.cn0_sum / rep.cn0_count : 0.0;
  if (rep.cn0_count == 0 || cn0_mean < cn0_db - 1.0 || cn0_mean > cn0_db + 1.0 ||
      rep.cn0_low < cn0_db - 4.0 || rep.cn0_high > cn0_db + 4.0) begin
    fail($sformatf(
         "%s: channel %0d C/N0 mean %.2f, %.2f to %.2f dB-Hz, synthesized %.1f",
         what,
         ch,
         cn0_mean,
         rep.cn0_low,
         rep.cn0_high,
         cn0_db
         ));
  end

  // Carrier and code of the last dump against the synthesized signal
  wanted = kap_dpi_if_word(sat, WORD_IF) + kap_dpi_if_word(sat, WORD_DOPP);
  freq_error = word_hz(int'(last.carr_word - wanted));
  code_error = code_offset_chips(sat, last.epoch_sample);
  if (freq_error > 15.0 || freq_error < -15.0 || code_error > 0.25 || code_error < -0.25) begin
    fail($sformatf(
         "%s: channel %0d ends %.2f Hz and %.3f chips off the signal",
         what,
         ch,
         freq_error,
         code_error
         ));
  end

  // Status bits follow the last record
  host.read_reg(ch_status_addr(ch), status);
  if (status[10:8] != {last.bit_sync, last.code_lock, last.carr_lock}) begin
    fail($sformatf("%s: CH_STATUS 0x%08x against the last record", what, status));
  end
  result_detail = {
    result_detail,
    $sformatf(
        "; channel %0d: carrier lock at dump %0d (lost %0d times after), code lock %0d",
        ch,
        rep.carr_lock_at,
        rep.lock_losses,
        rep.code_lock_at
    ),
    $sformatf(
        ", bit sync %0d, %0d navigation bits, C/N0 %.2f dB-Hz (%.1f set), %.1f Hz, %.3f chips off",
        rep.bit_sync_at,
        rep.nav_bits,
        cn0_mean,
        cn0_db,
        freq_error,
        code_error
    )
  };
endtask

// ----------------------------------------------------------------------------
// Pull-in from a handoff min_hz to max_hz and a few tenths of a chip off, either
// sign, until bit sync and four navigation bits or limit_s of signal
// One signal, bring-up, and a start from a handoff off by min_hz to max_hz and by
// min_chips to min_chips + 19 hundredths of a chip, each with a random sign
task automatic pull_in_start(input real sample_mhz, input bit glonass, input real cn0_db,
                             input loop_set_t set, input int min_hz, input int max_hz,
                             input int min_chips, input real limit_s, output int sat,
                             output longint t_start, output real freq_error,
                             output real chip_error);
  real sign;

  loop_setup(sample_mhz, sample_mhz / 4.0, limit_s * 1000.0 + 40.0);
  if (glonass) begin
    sat = kap_dpi_if_add_glonass(-1800.0, 211.37, cn0_db, 1);
  end else begin
    real doppler = real'(int'(host.rand_below(8001)) - 4000);
    real phase = real'(host.rand_below(102300)) / 100.0;
    sat = kap_dpi_if_add_gps(1 + int'(host.rand_below(32)), doppler, phase, cn0_db, 1);
  end
  bring_up();

  sign = host.rand_below(2) ? 1.0 : -1.0;
  freq_error = sign * real'(min_hz + int'(host.rand_below(max_hz - min_hz + 1)));
  sign = host.rand_below(2) ? 1.0 : -1.0;
  chip_error = sign * real'(min_chips + int'(host.rand_below(20))) / 100.0;
  t_start = host.now_count() + 3000;
  start_tracking(0, sat, t_start, loop_word(set), freq_error, chip_error, 1'b1);
  host.note($sformatf("start from a handoff %.0f Hz and %.2f chips off", freq_error, chip_error));
endtask

// Bit sync, the tracking checks and the loop interrupts at the end of a pull-in
task automatic pull_in_finish(input int sat, input real cn0_db, input longint t_start,
                              input real limit_s, input string label);
  int unsigned value;

  wait_bit_sync(0, sat, 4, t_start + longint'(limit_s * loop_fs));
  quiesce();
  drain_stream();
  check_tracking(0, sat, cn0_db, 4, label);
  host.read_reg(REG_IRQ_STATUS, value);
  if (!value[IRQ_LOCK_CHANGE]) fail("LOCK_CHANGE not raised by the lock");
  if (value[IRQ_LOOP_LATE]) fail("LOOP_LATE raised in closed loop");
endtask

task automatic pull_in_run(input real sample_mhz, input bit glonass, input real cn0_db,
                           input loop_set_t set, input int min_hz, input int max_hz,
                           input int min_chips, input real limit_s);
  int sat;
  longint t_start;
  real freq_error;
  real chip_error;

  pull_in_start(sample_mhz, glonass, cn0_db, set, min_hz, max_hz, min_chips, limit_s, sat,
                t_start, freq_error, chip_error);
  pull_in_finish(sat, cn0_db, t_start, limit_s, "pull-in");
  result_detail = {
    result_detail,
    $sformatf(
        "; %s at %.2f MSPS from %.0f Hz and %.2f chips off",
        glonass ? "GLONASS" : "GPS",
        sample_mhz,
        freq_error,
        chip_error
    )
  };
  finish_test();
endtask

// GLONASS at 10 MSPS with the faster FLL of loop_tracking
task automatic test_loop_pull_in();
  pull_in_run(10.0, 1'b1, 45.0, loop_tracking(10000.0, 1'b1), 150, 249, 20, 0.40);
endtask

// GPS at 10 MSPS with the typical set, from what a search in 500 Hz bins hands over.
// Without the fine stage the error can reach the bin edge at 250 Hz, where the
// typical set alone loses the carrier; a start there takes the bin-edge procedure
// of test_gps_pull_in_bin_edge_wide.
task automatic test_gps_pull_in(input real cn0_db, input int min_hz, input int max_hz);
  pull_in_run(10.0, 1'b0, cn0_db, loop_typical(10000.0, 1'b0), min_hz, max_hz, 30, 1.20);
endtask

// Pull-in from a bin edge: the wide FLL with a faster FLL shift, then a retune to
// the typical set once carrier lock has held over two estimator periods
localparam int BIN_EDGE_FLL_STEP = 2;

function automatic loop_set_t loop_bin_edge(input real samples_per_epoch);
  loop_set_t s = loop_typical(samples_per_epoch, 1'b0);
  s.fll_kf   = s.fll_kf + BIN_EDGE_FLL_STEP;
  s.fll_wide = 1;
  return s;
endfunction

task automatic test_gps_pull_in_bin_edge_wide(input real cn0_db);
  real sample_mhz = 10.0;
  real limit_s = 1.20;
  loop_set_t pull = loop_bin_edge(10000.0);
  loop_set_t narrow = loop_typical(10000.0, 1'b0);
  longint period;
  real freq_error;
  real chip_error;
  int sat;
  longint t_start;
  int unsigned status;
  int scanned = 0;
  int seen = 0;
  int lock_from = -1;
  int locked = -1;
  int retune_seq = -1;
  int landed = -1;
  longint retune_count = -1;
  int index[$];

  pull_in_start(sample_mhz, 1'b0, cn0_db, pull, 235, 250, 30, limit_s, sat, t_start, freq_error,
                chip_error);
  period = period_samples(sat);

  // Retune to the typical set. A lock reported at the end of the first estimator
  // period can be false while the FLL is still pulling in, so we wait until the
  // next period end confirms it.
  while (locked < 0 && host.now_count() < t_start + longint'(limit_s * loop_fs)) begin
    host.wait_samples(period / 2);
    for (int k = scanned; k < records.size() && locked < 0; k++) begin
      if (rec_channel(records[k][0]) != 0) continue;
      if (!view(records[k]).carr_lock) lock_from = -1;
      else if (lock_from < 0) lock_from = seen;
      if (lock_from >= 0 && seen - lock_from >= (1 << pull.est_log)) locked = seen;
      seen++;
    end
    scanned = records.size();
  end
  if (locked < 0) begin
    fail("bin edge: no carrier lock held over two estimator periods");
  end else begin
    host.stage_loop(loop_word(narrow));
    host.commit_expect(0, KIND_RETUNE, RESP_OKAY, "retune to the typical set");
    retune_count = host.now_count();
    host.read_reg(ch_status_addr(0), status);
    retune_seq = int'(status[23:16]);
  end

  pull_in_finish(sat, cn0_db, t_start, limit_s, "bin edge");

  // The retune lands at the first epoch after its response, and the channel keeps
  // carrier lock from there on under the typical set
  channel_records(0, 0, records.size(), index);
  foreach (index[n]) begin
    rec_view_t v = view(records[index[n]]);
    if (landed < 0 && retune_seq >= 0 && v.seq == retune_seq) landed = n;
  end
  if (retune_seq >= 0 && landed <= 0) begin
    fail("bin edge: the retune never landed");
  end else if (retune_seq >= 0) begin
    rec_view_t closing = view(records[index[landed-1]]);
    longint bound = (retune_count - 1) & ~64'd7;
    for (int n = 0; n < landed - 1; n++) begin
      rec_view_t v = view(records[index[n]]);
      if (v.epoch_sample >= bound) begin
        fail($sformatf(
             "bin edge: retune answered at sample %0d landed at epoch %0d, not %0d",
             retune_count,
             closing.epoch_sample,
             v.epoch_sample
             ));
        break;
      end
    end
    for (int n = landed; n < index.size(); n++) begin
      rec_view_t v = view(records[index[n]]);
      if (!v.carr_lock) begin
        fail($sformatf("bin edge: carrier lock lost at dump %0d after the retune", n));
        break;
      end
    end
  end
  result_detail = {
    result_detail,
    $sformatf(
        "; GPS at %.2f MSPS from %.0f Hz and %.2f chips off, wide FLL_KF %0d, retune after dump %0d landed at dump %0d",
        sample_mhz,
        freq_error,
        chip_error,
        pull.fll_kf,
        locked,
        landed
    )
  };
  finish_test();
endtask

task automatic test_glonass_pull_in_10msps();
  pull_in_run(10.0, 1'b1, 45.0, loop_typical(10000.0, 1'b1), 50, 100, 20, 0.90);
endtask

// Short GPS pull-in for the coverage run, with the start and the checks of
// test_gps_pull_in. The typical set takes the FLL_KF of the bin-edge procedure (two
// above the typical shift) and a BS_K of 3, which at 42 dB-Hz reaches bit sync and
// four bits in about a third of the code periods of the typical set.
function automatic loop_set_t loop_short(input real samples_per_epoch);
  loop_set_t s = loop_typical(samples_per_epoch, 1'b0);
  s.fll_kf = s.fll_kf + BIN_EDGE_FLL_STEP;
  s.bs_k   = 3;
  return s;
endfunction

task automatic test_gps_pull_in_short(input real cn0_db, input int min_hz, input int max_hz);
  pull_in_run(10.0, 1'b0, cn0_db, loop_short(10000.0), min_hz, max_hz, 30, 0.60);
endtask

// Short bin-edge start for the coverage run: the typical set from 235 to 250 Hz off,
// as in gps_pull_in_bin_edge, stopped after 400 code periods instead of 1,200
task automatic test_gps_pull_in_bin_edge_short();
  pull_in_run(10.0, 1'b0, 45.0, loop_typical(10000.0, 1'b0), 235, 250, 30, 0.40);
endtask

// ----------------------------------------------------------------------------
// Retunes of locked, bit-synchronized channels: lock, bit sync and the navigation
// bits carry on across each landing
task automatic retune_run(input real sample_mhz, input bit glonass, input loop_set_t base,
                          input real limit_s);
  real cn0_db = 46.0;
  int sat;
  longint t_start;
  loop_set_t narrow;
  loop_set_t moved;
  longint period = longint'(sample_mhz * 1000.0);
  int unsigned value;
  int retune_ch[$];
  int retune_seq[$];
  longint retune_count[$];

  loop_setup(sample_mhz, sample_mhz / 4.0, limit_s * 1000.0 + 80.0);
  if (glonass) sat = kap_dpi_if_add_glonass(2300.0, 77.6, cn0_db, 1);
  else sat = kap_dpi_if_add_gps(12, 2300.0, 155.2, cn0_db, 1);
  bring_up();
  narrow = base;
  narrow.pll_k1 = base.pll_k1 - 1;
  narrow.pll_k2 = base.pll_k2 - 2;
  narrow.fll_kf = 0;
  narrow.dll_kd = base.dll_kd - 1;
  moved = narrow;
  moved.pll_k1 = base.pll_k1;
  moved.carr_off = 6;
  moved.code_on = 28;

  t_start = host.now_count() + 3000;
  start_tracking(0, sat, t_start, loop_word(base), 40.0, 0.1, 1'b1);
  start_tracking(1, sat, t_start + 1234, loop_word(base), -35.0, -0.15, 1'b1);
  wait_bit_sync(0, sat, 2, t_start + longint'(limit_s * loop_fs));
  wait_bit_sync(1, sat, 2, t_start + longint'(limit_s * loop_fs));

  // Retunes at random points of an epoch: channel 0 narrowed, channel 1 narrowed,
  // then channel 0 moved to other thresholds
  for (int step = 0; step < 3; step++) begin
    int ch = step == 1 ? 1 : 0;
    int unsigned status;
    host.wait_samples(longint'(host.rand_below(int'(period))));
    host.stage_loop(loop_word(step == 2 ? moved : narrow));
    host.commit_expect(ch, KIND_RETUNE, RESP_OKAY, "retune of a locked channel");
    retune_count.push_back(host.now_count());
    host.read_reg(ch_status_addr(ch), status);
    retune_ch.push_back(ch);
    retune_seq.push_back(int'(status[23:16]));
    host.wait_samples(period * 22);
  end
  quiesce();
  drain_stream();

  // Once synchronized, every later record keeps all three indicators and the run
  for (int ch = 0; ch < 2; ch++) begin
    track_report_t rep = track_report(ch, sat);
    int index[$];
    check_tracking(ch, sat, cn0_db, 3, "retune");
    channel_records(ch, 0, records.size(), index);
    for (int n = rep.bit_sync_at; n > 0 && n < index.size(); n++) begin
      rec_view_t v = view(records[index[n]]);
      rec_view_t u = view(records[index[n-1]]);
      if (!v.carr_lock || !v.code_lock || !v.bit_sync) begin
        fail($sformatf("retune: channel %0d lost an indicator at epoch %0d", ch, v.epochs));
        break;
      end
      if (v.run != u.run || v.epochs != u.epochs + 1) begin
        fail($sformatf(
             "retune: channel %0d run %0d epoch %0d follows run %0d epoch %0d",
             ch,
             v.run,
             v.epochs,
             u.run,
             u.epochs
             ));
        break;
      end
    end
  end

  // Each retune lands on a synchronized channel within one epoch of its response
  foreach (retune_ch[k]) begin
    int index[$];
    int landed = -1;
    channel_records(retune_ch[k], 0, records.size(), index);
    foreach (index[n]) begin
      rec_view_t v = view(records[index[n]]);
      if (landed < 0 && v.seq == retune_seq[k]) landed = n;
    end
    if (landed <= 0) begin
      fail($sformatf("retune %0d of channel %0d never landed", k, retune_ch[k]));
    end else begin
      rec_view_t closing = view(records[index[landed-1]]);
      rec_view_t opening = view(records[index[landed]]);
      longint bound = (retune_count[k] - 1) & ~64'd7;
      if (opening.gen != ((closing.gen + 1) & 'hFF) || !closing.bit_sync) begin
        fail($sformatf(
             "retune %0d: generation %0d after %0d, bit sync %0d",
             k,
             opening.gen,
             closing.gen,
             closing.bit_sync
             ));
      end
      for (int n = 0; n < landed; n++) begin
        rec_view_t v = view(records[index[n]]);
        longint x = v.epoch_sample;
        if (x >= bound && x < closing.epoch_sample) begin
          fail($sformatf(
               "retune %0d answered at sample %0d landed at epoch %0d, not %0d",
               k,
               retune_count[k],
               closing.epoch_sample,
               x
               ));
          break;
        end
      end
    end
  end
  host.read_reg(REG_IRQ_STATUS, value);
  if (value[IRQ_LOOP_LATE]) fail("LOOP_LATE raised in closed loop");
  result_detail = {
    result_detail,
    $sformatf(
        "; %0d retunes, %s at %.2f MSPS", retune_ch.size(), glonass ? "GLONASS" : "GPS", sample_mhz
    )
  };
  finish_test();
endtask

// GLONASS at 10 MSPS with loop_tracking
task automatic test_retune_locked();
  retune_run(10.0, 1'b1, loop_tracking(10000.0, 1'b1), 0.36);
endtask

task automatic test_gps_retune_locked();
  retune_run(10.0, 1'b0, loop_typical(10000.0, 1'b0), 0.70);
endtask

// ----------------------------------------------------------------------------
// Reconfiguration in operation. Run A tracks eight satellites in closed loop on the
// started channels and changes channels 4 to 7 many times. Run B, after a core reset,
// replays the same input and makes only the starts. Every other started channel must
// give the same records bit for bit, and channels 4 to 7 up to their first change.
typedef struct {
  int ch;
  int kind;
  int seq;
  longint count_a;
  longint count_b;
  longint t_start;
} change_t;

int  zd_prn  [8] = '{1, 2, 3, 4, 5, 6, 7, 8};
real zd_dopp [8] = '{-3100.0, 2450.0, -900.0, 1200.0, 3650.0, -2200.0, 300.0, -4100.0};
real zd_phase[8] = '{12.3, 250.8, 511.1, 733.4, 901.9, 64.2, 377.7, 1001.5};
real zd_cn0  [8] = '{46.0, 44.0, 47.0, 45.0, 48.0, 44.5, 46.5, 45.5};

task automatic zd_synthesizer();
  kap_dpi_if_init(loop_fs, loop_fs / 4.0, 2.0, 1, longint'(seed));
  for (int s = 0; s < 8; s++) begin
    void'(kap_dpi_if_add_gps(zd_prn[s], zd_dopp[s], zd_phase[s], zd_cn0[s], 1));
  end
endtask

// The starts of both runs: the same staged words and sample counts. Channels 4 to 7
// are disturbed, every other started channel is left alone.
longint zd_t_start[64];
int unsigned zd_dopp_word[64];
longint zd_code_phase[64];
longint unsigned zd_params;
int zd_count;

function automatic bit zd_disturbed(input int ch);
  return ch >= 4 && ch < 8;
endfunction

task automatic zd_starts(input bit first_run);
  for (int ch = 0; ch < zd_count; ch++) begin
    int sat = ch % 8;
    if (first_run) begin
      zd_t_start[ch] = host.now_count() + 2500 + 97 * ch;
      stage_tracking(ch, sat, zd_t_start[ch], zd_params, random_hz(50), random_chips(20), 1'b0);
      zd_dopp_word[ch]  = staged_dopp[ch];
      zd_code_phase[ch] = staged_phase[ch];
    end else begin
      int unsigned carr_if = kap_dpi_if_word(sat, WORD_IF);
      int unsigned rate = kap_dpi_if_word(sat, WORD_RATE);
      int unsigned ratio = kap_dpi_if_word(sat, WORD_RATIO);
      host.stage_sat_code(sat);
      host.stage_words(carr_if, zd_dopp_word[ch], rate, ratio);
      host.stage_phase(32'(zd_code_phase[ch] >> 32), zd_code_phase[ch][31:0], 1'b0);
      host.stage_t_start(zd_t_start[ch]);
      host.stage_loop(zd_params);
    end
    host.commit_expect(ch, KIND_START, RESP_OKAY, "start of a tracked channel");
  end
endtask

// A random change of a disturbed channel, staged; returns its kind
task automatic zd_stage_change(input int ch, input bit active, input longint period,
                               input int shift, inout loop_set_t tuned, output longint t_start,
                               output int kind);
  int sat = int'(host.rand_below(8));
  int choice = int'(host.rand_below(5));
  t_start = 0;
  if (!active) begin
    kind = KIND_START;
    t_start = host.now_count() + 600 + longint'(host.rand_below(2500));
    stage_tracking(ch, sat, t_start, zd_params, random_hz(150), random_chips(30), 1'b0);
  end else if (choice < 2) begin
    // To another satellite, continuing at chip 0 or jumping near its code phase
    kind = KIND_RECONF;
    stage_tracking(ch, sat, 0, zd_params, random_hz(100), 0.0, 1'b0);
    if (host.rand_below(2)) begin
      longint phase = sat_phase(sat, host.now_count() + period, 0.1);
      if ((phase >> 32) >= GOLD_LEN - 1) phase = 0;
      host.stage_phase(32'(phase >> 32), phase[31:0], 1'b1);
    end
  end else if (choice < 4) begin
    kind = KIND_RETUNE;
    tuned.pll_k1 = 14 + shift + int'(host.rand_below(3));
    tuned.pll_k2 = 10 + shift + int'(host.rand_below(3));
    tuned.fll_kf = host.rand_below(2) ? 0 : 13 + shift + int'(host.rand_below(2));
    tuned.dll_kd = 7 + shift + int'(host.rand_below(2));
    tuned.est_log = 3 + int'(host.rand_below(3));
    tuned.pld_log = int'(host.rand_below(4));
    tuned.bs_k = 2 + int'(host.rand_below(4));
    host.stage_loop(loop_word(tuned));
  end else begin
    kind = KIND_STOP;
  end
endtask

// Landing of a reconfigure, retune or stop in the records of run A: the index of
// the dump that closed at the landing epoch, or -1
function automatic int zd_landing(input change_t c, input int n_a, ref int index[$]);
  longint bound = (c.count_b - 1) & ~64'd7;
  channel_records(c.ch, 0, n_a, index);
  foreach (index[n]) begin
    rec_view_t v = view(records[index[n]]);
    if (v.epoch_sample < bound - 80) continue;
    if (c.kind == KIND_STOP && v.stop) return n;
    if (c.kind != KIND_STOP && v.seq == c.seq && n > 0) return n - 1;
  end
  return -1;
endfunction

// Run at sample_mhz with channels 0 to count - 1 in closed loop. The retune shifts
// move with the sample rate like the loop parameters do.
task automatic zd_run(input real sample_mhz, input int count);
  longint period = longint'(sample_mhz * 1000.0);
  int shift;
  longint end_a;
  longint ready[8];
  bit active[8];
  change_t changes[$];
  int n_a;
  int landed_max = 0;
  int kinds[5] = '{0, 0, 0, 0, 0};
  int compared = 0;
  loop_set_t tuned;

  loop_setup(sample_mhz, sample_mhz / 4.0, 200.0);
  zd_count = count;
  zd_synthesizer();
  zd_params = loop_word(loop_tracking(real'(period), 1'b0));
  tuned = loop_tracking(real'(period), 1'b0);
  shift = tuned.pll_k1 - loop_tracking(10000.0, 1'b0).pll_k1;
  bring_up();
  watch_irq(1 << IRQ_LOOP_LATE, "LOOP_LATE");

  // Run A. A channel is changed again only once its last change has surely landed,
  // so no change replaces another.
  zd_starts(1'b1);
  for (int ch = 0; ch < 8; ch++) begin
    active[ch] = 1'b1;
    ready[ch]  = zd_t_start[ch] + 4 * period;
  end
  host.wait_samples(4 * period);

  while (host.now_count() < zd_t_start[0] + 30 * period) begin
    int ch = 4 + int'(host.rand_below(4));
    int resp;
    int kind;
    longint t_start;
    int unsigned status;
    change_t c;
    host.wait_samples((200 + longint'(host.rand_below(2400))) * period / 10000);
    if (host.now_count() < ready[ch]) continue;
    zd_stage_change(ch, active[ch], period, shift, tuned, t_start, kind);
    c.ch = ch;
    c.kind = kind;
    c.t_start = t_start;
    c.count_a = host.now_count();
    host.commit(ch, c.kind, resp);
    c.count_b = host.now_count();
    if (resp != RESP_OKAY) begin
      fail($sformatf("change of channel %0d kind %0d refused", ch, c.kind));
      continue;
    end
    host.read_reg(ch_status_addr(ch), status);
    c.seq = int'(status[23:16]);
    changes.push_back(c);
    kinds[c.kind]++;
    active[ch] = c.kind != KIND_STOP;
    ready[ch]  = (c.kind == KIND_START ? c.t_start : c.count_b) + period + 400;
  end
  host.wait_samples(3 * period);
  quiesce();
  drain_stream();
  end_a = host.now_count();
  n_a = records.size();
  irq_watch_on = 1'b0;
  host.expect_reg(REG_IRQ_STATUS, 0, 1 << IRQ_LOOP_LATE, "LOOP_LATE in run A");

  // Every change lands within one code epoch of its response: no epoch of the
  // channel lies between the block the response fell in and the landing. The
  // response is taken at most one sample late, so the bound starts a sample early.
  foreach (changes[k]) begin
    change_t c = changes[k];
    int index[$];
    int landed;
    longint e;
    longint bound = (c.count_b - 1) & ~64'd7;
    if (c.kind == KIND_START) continue;
    landed = zd_landing(c, n_a, index);
    if (landed < 0) begin
      fail($sformatf("change %0d (channel %0d kind %0d) never landed", k, c.ch, c.kind));
      continue;
    end
    begin
      rec_view_t v = view(records[index[landed]]);
      e = v.epoch_sample;
    end
    if (e < (c.count_a & ~64'd7) - 80) begin
      fail($sformatf("change %0d landed at epoch %0d, before its write at %0d", k, e, c.count_a));
    end
    for (int n = 0; n < landed; n++) begin
      rec_view_t v = view(records[index[n]]);
      longint x = v.epoch_sample;
      if (x >= bound && x < e) begin
        fail($sformatf(
             "change %0d answered at sample %0d landed at epoch %0d, not %0d", k, c.count_b, e, x));
        break;
      end
    end
    if (e - c.count_b > landed_max) landed_max = int'(e - c.count_b);
  end

  // Run B: the same input from a core reset, starts only. Samples resume a few
  // sample edges after the release, as the specification leaves open when the
  // sample side sees the core out of reset.
  @(negedge clk_core);
  rst_core_n = 1'b0;
  kap_dpi_core_reset($time);
  host.core_wait(20);
  while (!host.idle()) @(negedge clk_core);
  sample_hold = 1'b1;
  zd_synthesizer();
  @(negedge clk_core);
  rst_core_n = 1'b1;
  kap_dpi_core_release($time);
  repeat (6) @(negedge clk_sample);
  sample_hold = 1'b0;
  feed_start();
  zd_starts(1'b0);
  host.wait_count(end_a);
  quiesce();
  drain_stream();

  // Records of both runs up to the end of run A
  for (int ch = 0; ch < zd_count; ch++) begin
    int index_a[$];
    int index_b[$];
    longint first_change = end_a;
    int n_match = 0;
    foreach (changes[k]) begin
      if (changes[k].ch == ch && changes[k].count_a < first_change) begin
        first_change = changes[k].count_a;
      end
    end
    channel_records(ch, 0, n_a, index_a);
    channel_records(ch, n_a, records.size(), index_b);
    while (index_b.size() > 0 && records[index_b[$]][1][47:0] >= end_a) begin
      void'(index_b.pop_back());
    end
    if (!zd_disturbed(ch) && index_a.size() != index_b.size()) begin
      fail($sformatf(
           "channel %0d: %0d records in run A, %0d in run B", ch, index_a.size(), index_b.size()));
    end
    for (int n = 0; n < index_a.size() && n < index_b.size(); n++) begin
      record_t ra = records[index_a[n]];
      record_t rb = records[index_b[n]];
      longint  e = rec_epoch_sample(ra[1]);
      if (zd_disturbed(ch) && e >= (first_change & ~64'd7) - 80) break;
      if (!records_equal(ra, rb)) begin
        int beat = 0;
        while (beat < 7 && ra[beat] === rb[beat]) beat++;
        fail($sformatf(
             "channel %0d record %0d (epoch %0d) differs in beat %0d: 0x%016h, 0x%016h",
             ch,
             n,
             e,
             beat,
             ra[beat],
             rb[beat]
             ));
        break;
      end
      n_match++;
    end
    if (!zd_disturbed(ch)) compared += n_match;
    if (!zd_disturbed(ch) && n_match < 30) begin
      fail($sformatf("channel %0d: %0d records compared", ch, n_match));
    end
  end
  result_detail = {
    $sformatf(
        ", %0d changes (%0d reconfigure, %0d retune, %0d start, %0d stop)",
        changes.size(),
        kinds[KIND_RECONF],
        kinds[KIND_RETUNE],
        kinds[KIND_START],
        kinds[KIND_STOP]
    ),
    $sformatf(
        ", latest landing %0d samples after the response, %0d records of others identical",
        landed_max,
        compared
    ),
    $sformatf(", %0d channels in closed loop at %.0f MSPS", zd_count, sample_mhz)
  };
  finish_test();
endtask

// ----------------------------------------------------------------------------
// LOOP_LATE through starts, reconfigures, retunes and stops on every channel
task automatic test_loop_late_closed();
  longint period = 10000;
  longint unsigned params;
  int unsigned value;
  int sats[10];
  int count[5] = '{0, 0, 0, 0, 0};
  bit active[64];

  loop_setup(10.0, 2.5, 60.0);
  for (int s = 0; s < 10; s++) begin
    sats[s] = kap_dpi_if_add_gps(s + 11, -4000.0 + 850.0 * s, 93.1 * s + 5.0, 44.0 + s % 5, 1);
  end
  params = loop_word(loop_tracking(10000.0, 1'b0));
  bring_up();
  watch_irq(1 << IRQ_LOOP_LATE, "LOOP_LATE");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint t_start = host.now_count() + 1500;
    start_tracking(ch, sats[ch%10], t_start, params, random_hz(100), random_chips(20), ch % 3 == 0);
    active[ch] = 1'b1;
  end
  host.wait_samples(3 * period);

  // Kinds 0 to 4: reconfigure, reconfigure with a jump, retune, stop, start
  for (int step = 0; step < 6; step++) begin
    for (int k = 0; k < 20; k++) begin
      int ch = int'(host.rand_below(CHANNELS));
      int sat = sats[host.rand_below(10)];
      int kind = active[ch] ? int'(host.rand_below(4)) : 4;
      int resp;
      host.wait_samples(longint'(host.rand_below(300)));
      stage_tracking(ch, sat, host.now_count() + 1500, params, random_hz(100), 0.1, 1'b0);
      case (kind)
        0: host.commit(ch, KIND_RECONF, resp);
        1: begin
          host.write_reg(REG_STG_CODE_CHIP, 32'h8000_0000 | host.rand_below(GOLD_LEN - 2));
          host.commit(ch, KIND_RECONF, resp);
        end
        2: host.commit(ch, KIND_RETUNE, resp);
        3: host.commit(ch, KIND_STOP, resp);
        default: host.commit(ch, KIND_START, resp);
      endcase
      if (resp == RESP_OKAY) begin
        count[kind]++;
        if (kind == 3) active[ch] = 1'b0;
        if (kind == 4) active[ch] = 1'b1;
      end
    end
    host.wait_samples(period + longint'(host.rand_below(int'(period))));
    host.read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_LOOP_LATE]) fail($sformatf("LOOP_LATE raised by round %0d", step));
  end
  host.wait_samples(2 * period);
  irq_watch_on = 1'b0;
  host.expect_reg(REG_IRQ_STATUS, 0, 1 << IRQ_LOOP_LATE, "LOOP_LATE never raised");
  result_detail = $sformatf(
      ", %0d channels; accepted %0d reconfigures, %0d jumps, %0d retunes, %0d stops, %0d starts",
      CHANNELS,
      count[0],
      count[1],
      count[2],
      count[3],
      count[4]
  );
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Every channel dumps in the same pass. The stream is always ready, so the spacing
// of the records shows the loop processor's time per dump.
task automatic test_loop_budget_64();
  longint unsigned params;
  longint t_start;
  int sat;
  longint cycle;
  int unsigned value;
  int unsigned watched;
  longint epochs[$];
  int passes = 0;
  int worst = 0;
  real mean_worst = 0.0;

  loop_setup(10.0, 2.5, 40.0);
  sat = kap_dpi_if_add_glonass(-700.0, 350.25, 45.0, 1);
  params = loop_word(loop_tracking(10000.0, 1'b1));
  bring_up();
  ready_percent = 100;
  stall_percent = 0;
  cycle = 2 * core_half;
  watched = (1 << IRQ_LOOP_LATE) | (1 << IRQ_DUMP_DROP) | (1 << IRQ_MEAS_DROP);
  watch_irq(watched, "LOOP_LATE, DUMP_DROP and MEAS_DROP");

  t_start = host.now_count() + 3000;
  stage_tracking(0, sat, t_start, params, 120.0, 0.2, 1'b0);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    host.commit_expect(ch, KIND_START, RESP_OKAY, "start of all channels");
  end
  host.wait_count(t_start + 9 * period_samples(sat));
  quiesce();
  drain_stream();
  irq_watch_on = 1'b0;

  if (loop_record_times.size() != records.size()) begin
    fail($sformatf("%0d record times for %0d records", loop_record_times.size(), records.size()));
  end

  // Passes of full dumps; the first pass closes the partial first dumps
  foreach (records[k]) begin
    longint e = rec_epoch_sample(records[k][1]);
    if (epochs.size() == 0 || epochs[$] != e) epochs.push_back(e);
  end
  foreach (epochs[p]) begin
    longint first_time = -1;
    longint previous = -1;
    int n = 0;
    int gap_max = 0;
    real mean;
    foreach (records[k]) begin
      if (rec_epoch_sample(records[k][1]) != epochs[p]) continue;
      if (first_time < 0) first_time = loop_record_times[k];
      if (previous >= 0 && (loop_record_times[k] - previous) / cycle > gap_max) begin
        gap_max = int'((loop_record_times[k] - previous) / cycle);
      end
      previous = loop_record_times[k];
      n++;
    end
    if (n != CHANNELS) begin
      fail($sformatf("pass at sample %0d closed %0d dumps, not %0d", epochs[p], n, CHANNELS));
    end
    if (p == 0 || n < 2) continue;
    passes++;
    mean = real'(previous - first_time) / cycle / (n - 1);
    if (gap_max > worst) worst = gap_max;
    if (mean > mean_worst) mean_worst = mean;
    if (gap_max > 300) begin
      fail($sformatf("pass at sample %0d: %0d cycles between two records", epochs[p], gap_max));
    end
  end
  if (passes < 6) fail($sformatf("only %0d passes of full dumps", passes));
  host.read_reg(REG_IRQ_STATUS, value);
  if ((value & watched) != 0) fail($sformatf("IRQ_STATUS 0x%03x after the passes", value));
  result_detail = $sformatf(
      ", %0d passes of %0d dumps: records at most %0d cycles apart, %.1f on average (budget 300)",
      passes,
      CHANNELS,
      worst,
      mean_worst
  );
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Core reset in mid-tracking with updates in flight, then the same channels on
// other codes and Doppler
task automatic test_core_reset_closed();
  longint period = 10000;
  longint unsigned params;
  int sats[8];

  loop_setup(10.0, 2.5, 30.0);
  for (int s = 0; s < 8; s++) begin
    sats[s] = kap_dpi_if_add_gps(s + 21, -3000.0 + 700.0 * s, 90.0 * s + 3.3, 46.0, 1);
  end
  params = loop_word(loop_tracking(10000.0, 1'b0));
  gap_percent = 5;
  bring_up();
  for (int ch = 0; ch < 6; ch++) begin
    longint t_start = host.now_count() + 1500;
    start_tracking(ch, sats[ch], t_start, params, random_hz(100), 0.2, ch % 2 == 1);
  end
  host.wait_samples(4 * period + longint'(host.rand_below(int'(period))));
  core_reset_pulse(20 + int'(host.rand_below(40)));
  host.core_wait(20);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    host.expect_reg(ch_status_addr(ch), 0, 32'hFFFF_FFFF, "channel after core reset");
  end
  watch_irq(1 << IRQ_LOOP_LATE, "LOOP_LATE");
  for (int ch = 0; ch < 6; ch++) begin
    longint t_start = host.now_count() + 1500;
    start_tracking(ch, sats[7-ch], t_start, params, random_hz(100), -0.2, ch % 2 == 0);
  end
  host.wait_samples(5 * period);
  irq_watch_on = 1'b0;
  host.expect_reg(REG_IRQ_STATUS, 0, 1 << IRQ_LOOP_LATE, "LOOP_LATE after the bring-up");
  finish_test();
endtask

// ----------------------------------------------------------------------------
function automatic bit is_loop_test(input string name);
  case (name)
    "loop_pull_in", "retune_locked", "reconfig_zero_disturbance": return 1'b1;
    "loop_late_closed", "loop_budget_64", "core_reset_closed": return 1'b1;
    "gps_pull_in_45dbhz", "gps_pull_in_42dbhz", "gps_pull_in_bin_edge": return 1'b1;
    "gps_pull_in_bin_edge_wide", "gps_retune_locked": return 1'b1;
    "glonass_pull_in_10msps", "reconfig_zero_disturbance_32msps": return 1'b1;
    "gps_pull_in_short", "gps_pull_in_bin_edge_short": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_loop_test(input string name);
  case (name)
    "loop_pull_in": test_loop_pull_in();
    "retune_locked": test_retune_locked();
    "gps_pull_in_45dbhz": test_gps_pull_in(45.0, 100, 200);
    "gps_pull_in_42dbhz": test_gps_pull_in(42.0, 100, 200);
    "gps_pull_in_bin_edge": test_gps_pull_in(45.0, 235, 250);
    "gps_pull_in_short": test_gps_pull_in_short(42.0, 100, 200);
    "gps_pull_in_bin_edge_short": test_gps_pull_in_bin_edge_short();
    "gps_pull_in_bin_edge_wide": test_gps_pull_in_bin_edge_wide(42.0);
    "gps_retune_locked": test_gps_retune_locked();
    "glonass_pull_in_10msps": test_glonass_pull_in_10msps();
    "reconfig_zero_disturbance": zd_run(10.0, 8);
    "reconfig_zero_disturbance_32msps": zd_run(32.0, CHANNELS);
    "loop_late_closed": test_loop_late_closed();
    "loop_budget_64": test_loop_budget_64();
    default: test_core_reset_closed();
  endcase
endtask
