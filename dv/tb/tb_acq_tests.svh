// Acquisition tests of the top-level testbench, one task each, selected by +TEST

// Acquisition registers
localparam int unsigned ACQ_IF = 32'h3000;
localparam int unsigned ACQ_RATE = 32'h3004;
localparam int unsigned ACQ_FE_SHIFT = 32'h3008;
localparam int unsigned ACQ_BIN_START = 32'h300C;
localparam int unsigned ACQ_BIN_STEP = 32'h3010;
localparam int unsigned ACQ_BIN_COUNT = 32'h3014;
localparam int unsigned ACQ_CODES = 32'h3018;
localparam int unsigned ACQ_NONCOH = 32'h301C;
localparam int unsigned ACQ_THRESHOLD = 32'h3020;
localparam int unsigned ACQ_OPTIONS = 32'h3024;
localparam int unsigned ACQ_PUSH = 32'h3040;
localparam int unsigned ACQ_ABORT = 32'h3044;
localparam int unsigned ACQ_SAT_CLEAR = 32'h3048;
localparam int unsigned ACQ_STATUS = 32'h3050;
localparam int unsigned ACQ_TAGS = 32'h3054;
localparam int unsigned ACQ_CYCLES = 32'h3058;
localparam int unsigned ACQ_RING_WAIT = 32'h305C;
localparam int unsigned ACQ_SNAP_TS_LO = 32'h3060;
localparam int unsigned ACQ_SNAP_TS_HI = 32'h3064;
localparam int unsigned ACQ_SNAP_START_LO = 32'h3068;
localparam int unsigned ACQ_SNAP_START_HI = 32'h306C;
localparam int unsigned ACQ_SNAP_POWER = 32'h3070;
localparam int unsigned ACQ_SNAP_INFO = 32'h3074;
localparam int unsigned ACQ_RES_W0 = 32'h3080;
localparam int unsigned ACQ_RES_POP = 32'h30A0;
localparam int unsigned ACQ_CORR_INDEX = 32'h30B0;
localparam int unsigned ACQ_CORR_DATA = 32'h30B4;
localparam int unsigned ACQ_CORR_INFO = 32'h30B8;
localparam int unsigned ACQ_TBL = 32'h3200;

// ACQ_STATUS bits and fields
localparam int ACQ_ST_BUSY = 0;
localparam int ACQ_ST_RING_VALID = 1;
localparam int ACQ_ST_RING_HELD = 2;
localparam int ACQ_ST_WAIT_RING = 3;
localparam int ACQ_ST_WAIT_QUEUE = 4;
localparam int ACQ_ST_ABORTED = 5;
localparam int ACQ_ST_FFT_SAT = 6;

// Interrupt bits of the acquisition engine
localparam int IRQ_ACQ_DONE = 8;
localparam int IRQ_ACQ_RESULT = 9;
localparam int IRQ_FFT_SAT = 10;
localparam int unsigned ACQ_IRQ_BITS = 32'h0000_0700;

// Reset values
localparam int unsigned ACQ_RATE_RESET = 32'h20C4_9BA6;
localparam int unsigned ACQ_BIN_START_RESET = 32'hFF20_0000;
localparam int unsigned ACQ_BIN_STEP_RESET = 32'h0010_0000;
localparam int unsigned ACQ_THRESHOLD_RESET = 32'h0000_01CD;

localparam int unsigned ACQ_FINE_STEP = 32'h0000_8000;
localparam real ACQ_WORD_HZ = 2048000.0 / 4294967296.0;
localparam real ACQ_FINE_STEP_HZ = 15.625;

// Acquisition model
import "DPI-C" function void kap_acq_dpi_init();
import "DPI-C" function void kap_acq_dpi_log_clear(input longint first_count);
import "DPI-C" function void kap_acq_dpi_log_resolve(input longint first_count);
import "DPI-C" function int kap_acq_dpi_log_resolved();
import "DPI-C" function void kap_acq_dpi_sample(
  input longint t,
  input int i,
  input int q,
  input int generator,
  input longint source_index
);
import "DPI-C" function longint kap_acq_dpi_logged();
import "DPI-C" function longint kap_acq_dpi_time_of(input longint count);
import "DPI-C" function void kap_acq_dpi_table(
  input int entry,
  input int mode,
  input int poly,
  input int init,
  input int taps
);
import "DPI-C" function int kap_acq_dpi_length(input int entry);
import "DPI-C" function int kap_acq_dpi_snapshot(
  input longint c0,
  input longint t_s,
  input int if_word,
  input int rate,
  input int shift
);
import "DPI-C" function string kap_acq_dpi_snapshot_error(input int code);
import "DPI-C" function longint kap_acq_dpi_snap_output();
import "DPI-C" function int kap_acq_dpi_snap_power();
import "DPI-C" function int kap_acq_dpi_snap_ef();
import "DPI-C" function longint kap_acq_dpi_snap_close(input int which);
import "DPI-C" function int kap_acq_dpi_snap_generator(input int generator);
import "DPI-C" function longint kap_acq_dpi_snap_source();
import "DPI-C" function int kap_acq_dpi_search(
  input int entry,
  input int bin_start,
  input int bin_step,
  input int bin_count,
  input int noncoh,
  input int e_c
);
import "DPI-C" function int kap_acq_dpi_search_best_bin();
import "DPI-C" function int kap_acq_dpi_search_tau(input int bin);
import "DPI-C" function real kap_acq_dpi_search_peak(input int bin);
import "DPI-C" function real kap_acq_dpi_search_second(input int bin);
import "DPI-C" function real kap_acq_dpi_search_sum(
  input int bin,
  input int tau
);
import "DPI-C" function real kap_acq_dpi_search_best_margin();
import "DPI-C" function real kap_acq_dpi_search_peak_margin();
import "DPI-C" function int kap_acq_dpi_search_ec();
import "DPI-C" function int kap_acq_dpi_search_ec_alt();
import "DPI-C" function void kap_acq_dpi_put_sum(
  input int index,
  input int value
);
import "DPI-C" function int kap_acq_dpi_compare_sums(
  input  int  bin,
  output real error_db,
  output real peak_error
);
import "DPI-C" function void kap_acq_dpi_published_peak(
  output int peak,
  output int tau,
  output int second
);
import "DPI-C" function int kap_acq_dpi_detect(
  input int peak,
  input int second,
  input int threshold
);
import "DPI-C" function void kap_acq_dpi_code_phase(
  input  int tau,
  input  int length,
  output int chip,
  output int frac
);
import "DPI-C" function int kap_acq_dpi_fine(
  input int entry,
  input int w_b,
  input int tau,
  input int e_f
);
import "DPI-C" function int kap_acq_dpi_fine_accepts(input int bin);
import "DPI-C" function int kap_acq_dpi_fine_flips();
import "DPI-C" function void kap_acq_dpi_put_word(
  input int index,
  input int value
);
import "DPI-C" function int kap_acq_dpi_numpy(
  input string script,
  input int entry,
  input int bin_start,
  input int bin_step,
  input int bin_count,
  input int noncoh,
  input int threshold,
  input int power,
  input int published_info
);
import "DPI-C" function void kap_acq_dpi_trial_seed(input longint seed);
import "DPI-C" function int kap_acq_dpi_trial_below(input int bound);
import "DPI-C" function real kap_acq_dpi_trial_uniform();
import "DPI-C" function longint kap_acq_dpi_flip_seed(
  input longint first,
  input real code_phase,
  input int length
);

typedef struct {
  int unsigned if_word;
  int unsigned rate;
  int unsigned shift;
  int unsigned bin_start;
  int unsigned bin_step;
  int unsigned bin_count;
  int unsigned codes;
  int unsigned noncoh;
  int unsigned threshold;
  int unsigned options;
} acq_settings_t;

typedef logic [31:0] acq_words_t[8];

// Every sample the block takes goes to the model's log with its place in the IF
// synthesizer. A core reset restarts the count; after a sample reset the count of the
// next block is taken from the block once it reports it.
int acq_generator;

always @(posedge clk_sample) begin
  if (sample_valid && rst_sample_n && rst_core_n) begin
    kap_acq_dpi_sample($time, int'($signed(sample_i)), int'($signed(sample_q)), acq_generator,
                       kap_dpi_if_index() - 1);
  end
end

always @(posedge rst_core_n) kap_acq_dpi_log_clear(0);

always @(negedge rst_sample_n) begin
  if (rst_core_n) kap_acq_dpi_log_clear(-1);
end

// Core cycles since time 0
longint acq_core_cycles;

always @(posedge clk_core) acq_core_cycles <= acq_core_cycles + 1;

// Test state
real acq_fs;
real acq_if_hz;
int acq_poll = 400;
acq_settings_t acq_regs;
acq_settings_t acq_req[int];
int acq_next_tag;
longint acq_push_time;
longint acq_front_from;
longint acq_front_to;
int unsigned acq_table_word[32][4];
int acq_table_prn[32];
int acq_era;
longint acq_snap_ts;
longint acq_snap_c0;
int acq_snap_ef;
int acq_checked;
int acq_fft_sat;

// ----------------------------------------------------------------------------
// Words and settings

function automatic int unsigned acq_word(input real cycles);
  longint scaled = longint'(cycles * 4294967296.0);
  return scaled[31:0];
endfunction

function automatic int unsigned acq_rate_word(input real sample_rate);
  return acq_word(2048000.0 / sample_rate);
endfunction

function automatic int unsigned acq_doppler_word(input real hz);
  return acq_word(hz / 2048000.0);
endfunction

function automatic real acq_word_hz(input int unsigned word);
  return real'($signed(word)) * ACQ_WORD_HZ;
endfunction

function automatic int acq_signed5(input logic [4:0] value);
  return int'($signed(value));
endfunction

function automatic acq_settings_t acq_reset_settings();
  acq_settings_t s;
  s.if_word = 0;
  s.rate = ACQ_RATE_RESET;
  s.shift = 5;
  s.bin_start = ACQ_BIN_START_RESET;
  s.bin_step = ACQ_BIN_STEP_RESET;
  s.bin_count = 29;
  s.codes = 0;
  s.noncoh = 4;
  s.threshold = ACQ_THRESHOLD_RESET;
  s.options = HAS_FINE_FREQ ? 1 : 0;
  return s;
endfunction

// Defaults with the front matched to the testbench's sample rate and IF
function automatic acq_settings_t acq_default_settings();
  acq_settings_t s = acq_reset_settings();
  s.if_word = acq_word(acq_if_hz / acq_fs);
  s.rate = acq_rate_word(acq_fs);
  s.codes = 1;
  s.options = 1;
  return s;
endfunction

// Bins centred on a Doppler range of +-span Hz in 500 Hz steps
function automatic acq_settings_t acq_span(input acq_settings_t s, input real span_hz);
  int half = int'(span_hz / 500.0);
  s.bin_count = 2 * half + 1;
  s.bin_start = acq_doppler_word(-500.0 * half);
  s.bin_step  = ACQ_BIN_STEP_RESET;
  return s;
endfunction

function automatic int acq_count_bits(input int unsigned value);
  int n = 0;
  for (int k = 0; k < 32; k++) n += value[k];
  return n;
endfunction

// ----------------------------------------------------------------------------
// Set-up

task automatic acq_setup(input real sample_mhz, input real core_mhz, input real if_mhz,
                         input real sigma, input real limit_ms);
  real mhz;
  if ($value$plusargs("ACQ_MSPS=%f", mhz)) sample_mhz = mhz;
  if ($value$plusargs("ACQ_CORE_MHZ=%f", mhz)) core_mhz = mhz;
  if (core_mhz < 10.0 * sample_mhz) core_mhz = 10.0 * sample_mhz;
  test_setup(sample_mhz, core_mhz, if_mhz, sigma, limit_ms);
  acq_fs = sample_mhz * 1.0e6;
  acq_if_hz = if_mhz * 1.0e6;
  acq_generator = 0;
  acq_regs = acq_reset_settings();
  acq_next_tag = 1;
  acq_era = 0;
  acq_checked = 0;
  acq_fft_sat = 0;
  for (int e = 0; e < 32; e++) begin
    acq_table_prn[e] = 0;
    for (int k = 0; k < 4; k++) acq_table_word[e][k] = 0;
  end
  kap_acq_dpi_init();
endtask

// A new sky: the IF synthesizer starts again between two samples, so every later
// sample comes from the new run
task automatic acq_new_sky(input real sigma, input longint sky_seed);
  @(posedge clk_sample);
  #1;
  kap_dpi_if_init(acq_fs, acq_if_hz, sigma, 1, sky_seed);
  acq_generator++;
endtask

// Settings registers; a change of the front configuration restarts the ring
task automatic acq_apply(input acq_settings_t s);
  bit front = s.if_word != acq_regs.if_word || s.rate != acq_regs.rate || s.shift != acq_regs.shift;
  longint first_accept;
  host.write_reg(ACQ_IF, s.if_word);
  first_accept = host.last_write_accept;
  host.write_reg(ACQ_RATE, s.rate);
  host.write_reg(ACQ_FE_SHIFT, s.shift);
  if (front) begin
    acq_front_from = first_accept;
    acq_front_to   = host.last_write_response;
  end
  host.write_reg(ACQ_BIN_START, s.bin_start);
  host.write_reg(ACQ_BIN_STEP, s.bin_step);
  host.write_reg(ACQ_BIN_COUNT, s.bin_count);
  host.write_reg(ACQ_CODES, s.codes);
  host.write_reg(ACQ_NONCOH, s.noncoh);
  host.write_reg(ACQ_THRESHOLD, s.threshold);
  host.write_reg(ACQ_OPTIONS, s.options);
  acq_regs = s;
endtask

// Restart the ring by a change of the IF word of one LSB, which moves the mix by a
// few millihertz
task automatic acq_restart_ring();
  acq_settings_t s = acq_regs;
  s.if_word = s.if_word ^ 1;
  acq_apply(s);
endtask

// Code table
task automatic acq_table_write(input int entry, input int unsigned mode, input int unsigned poly,
                               input int unsigned init, input int unsigned taps);
  host.write_reg(ACQ_TBL + 16 * entry, mode);
  host.write_reg(ACQ_TBL + 16 * entry + 4, poly);
  host.write_reg(ACQ_TBL + 16 * entry + 8, init);
  host.write_reg(ACQ_TBL + 16 * entry + 12, taps);
  acq_table_word[entry][0] = mode;
  acq_table_word[entry][1] = poly;
  acq_table_word[entry][2] = init;
  acq_table_word[entry][3] = taps;
  kap_acq_dpi_table(entry, int'(mode), int'(poly), int'(init), int'(taps));
endtask

task automatic acq_table_gps(input int entry, input int prn);
  acq_table_write(entry, kap_dpi_gps_word(prn, CODE_MODE), kap_dpi_gps_word(prn, CODE_POLY),
                  kap_dpi_gps_word(prn, CODE_INIT), kap_dpi_gps_word(prn, CODE_MASK));
  acq_table_prn[entry] = prn;
endtask

task automatic acq_table_glonass(input int entry);
  acq_table_write(entry, kap_dpi_glonass_word(CODE_MODE), kap_dpi_glonass_word(CODE_POLY),
                  kap_dpi_glonass_word(CODE_INIT), kap_dpi_glonass_word(CODE_MASK));
  acq_table_prn[entry] = -1;
endtask

// A Gold code outside the PRN set: G2 starts from another state
task automatic acq_table_gold(input int entry, input int prn, input int unsigned g2_init);
  int unsigned poly = kap_dpi_gps_word(prn, CODE_POLY);
  int unsigned init = kap_dpi_gps_word(prn, CODE_INIT);
  int unsigned taps = kap_dpi_gps_word(prn, CODE_MASK);
  init[25:16] = g2_init[9:0];
  acq_table_write(entry, 0, poly, init, taps);
  acq_table_prn[entry] = 0;
endtask

task automatic acq_table_all_gps();
  for (int e = 0; e < 32; e++) acq_table_gps(e, e + 1);
endtask

// ----------------------------------------------------------------------------
// Requests

task automatic acq_push(output int tag, output int resp);
  host.axi_write(ACQ_PUSH, 32'h0, 4'hF, resp);
  tag = 0;
  if (resp == RESP_OKAY) begin
    tag = acq_next_tag;
    acq_next_tag = acq_next_tag == 255 ? 1 : acq_next_tag + 1;
    acq_req[tag] = acq_regs;
    acq_push_time = host.last_write_accept;
  end
endtask

task automatic acq_push_ok(output int tag, input string what);
  int resp;
  acq_push(tag, resp);
  if (resp != RESP_OKAY) fail($sformatf("%s: ACQ_PUSH got response %0d", what, resp));
  else host.expect_reg(ACQ_TAGS, tag, 32'h0000_00FF, {what, ": ACQ_TAGS last accepted push"});
endtask

task automatic acq_push_refused(input string what);
  int resp;
  int unsigned tags_before;
  int unsigned tags_after;
  int unsigned status_before;
  int unsigned status_after;
  host.read_reg(ACQ_TAGS, tags_before);
  host.read_reg(ACQ_STATUS, status_before);
  host.axi_write(ACQ_PUSH, 32'h0, 4'hF, resp);
  if (resp != RESP_SLVERR)
    fail($sformatf("%s: ACQ_PUSH got response %0d, expected SLVERR", what, resp));
  host.read_reg(ACQ_TAGS, tags_after);
  host.read_reg(ACQ_STATUS, status_after);
  if (tags_after[7:0] != tags_before[7:0])
    fail($sformatf("%s: a refused push moved the tag to %0d", what, tags_after[7:0]));
  if (status_after[10:8] != status_before[10:8]) begin
    fail($sformatf(
         "%s: a refused push changed the queue from %0d to %0d",
         what,
         status_before[10:8],
         status_after[10:8]
         ));
  end
endtask

task automatic acq_status(output int unsigned status);
  host.read_reg(ACQ_STATUS, status);
endtask

// Polls ACQ_TAGS until the request with this tag has completed
task automatic acq_wait_done(input int tag, input longint limit_cycles, input string what,
                             output longint done_time);
  int unsigned tags;
  longint start = acq_core_cycles;
  done_time = -1;
  forever begin
    host.read_reg(ACQ_TAGS, tags);
    if (tags[23:16] == tag[7:0] && tags[15:8] != tag[7:0]) begin
      done_time = $time;
      break;
    end
    if (acq_core_cycles - start > limit_cycles) begin
      fail($sformatf(
           "%s: request %0d not complete after %0d cycles (ACQ_TAGS 0x%08x)",
           what,
           tag,
           acq_core_cycles - start,
           tags
           ));
      break;
    end
    host.core_wait(acq_poll);
  end
endtask

task automatic acq_wait_idle(input longint limit_cycles, input string what);
  int unsigned status;
  longint start = acq_core_cycles;
  forever begin
    acq_status(status);
    if (!status[ACQ_ST_BUSY] && status[10:8] == 0) break;
    if (acq_core_cycles - start > limit_cycles) begin
      fail($sformatf(
           "%s: engine still busy after %0d cycles (ACQ_STATUS 0x%08x)",
           what,
           acq_core_cycles - start,
           status
           ));
      break;
    end
    host.core_wait(acq_poll);
  end
endtask

task automatic acq_wait_status(input int bit_index, input bit level, input longint limit_cycles,
                               input string what);
  int unsigned status;
  longint start = acq_core_cycles;
  forever begin
    acq_status(status);
    if (status[bit_index] == level) break;
    if (acq_core_cycles - start > limit_cycles) begin
      fail($sformatf(
           "%s: ACQ_STATUS bit %0d not %0d after %0d cycles (0x%08x)",
           what,
           bit_index,
           level,
           acq_core_cycles - start,
           status
           ));
      break;
    end
    host.core_wait(acq_poll);
  end
endtask

// Interrupt bits are seen on the irq pin with only that bit enabled; IRQ_STATUS is
// not read while acquisition bits may be set
task automatic acq_irq_pending(input int bit_index, output bit pending);
  host.write_reg(REG_IRQ_ENABLE, 1 << bit_index);
  host.core_wait(2);
  pending = irq;
  host.write_reg(REG_IRQ_ENABLE, 0);
endtask

task automatic acq_irq_clear(input int unsigned bits);
  host.write_reg(REG_IRQ_STATUS, bits);
endtask

// ----------------------------------------------------------------------------
// Results

task automatic acq_read_head(output acq_words_t w);
  for (int k = 0; k < 8; k++) host.read_reg(ACQ_RES_W0 + 4 * k, w[k]);
endtask

task automatic acq_pop();
  host.write_reg(ACQ_RES_POP, 32'h0);
endtask

// Takes results from the queue until count have arrived
task automatic acq_take_results(input int count, input longint limit_cycles, input string what,
                                ref acq_words_t taken[$]);
  int unsigned status;
  acq_words_t w;
  longint start = acq_core_cycles;
  while (count > 0) begin
    acq_status(status);
    if (status[21:16] != 0) begin
      acq_read_head(w);
      acq_pop();
      taken.push_back(w);
      count--;
    end else if (acq_core_cycles - start > limit_cycles) begin
      fail($sformatf(
           "%s: %0d results missing after %0d cycles", what, count, acq_core_cycles - start));
      break;
    end else begin
      host.core_wait(acq_poll);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Snapshot against the model, bit-exact. The hold window brackets the cycle in which
// the request started, for the check that the ring froze at the first segment
// boundary after it.
task automatic acq_check_snapshot(input acq_settings_t s, input int era, input longint hold_from,
                                  input longint hold_to, input string what, output bit ok);
  int unsigned lo;
  int unsigned hi;
  int unsigned power;
  int unsigned info;
  int code;
  longint t_close;
  longint t_segment;

  ok = 1'b0;
  host.read_reg(ACQ_SNAP_TS_LO, lo);
  host.read_reg(ACQ_SNAP_TS_HI, hi);
  acq_snap_ts = {hi[15:0], lo};
  if (hi[31:16] != 0) fail($sformatf("%s: ACQ_SNAP_TS_HI reserved bits 0x%08x", what, hi));
  host.read_reg(ACQ_SNAP_START_LO, lo);
  host.read_reg(ACQ_SNAP_START_HI, hi);
  acq_snap_c0 = {hi[15:0], lo};
  host.read_reg(ACQ_SNAP_POWER, power);
  host.read_reg(ACQ_SNAP_INFO, info);
  acq_snap_ef = acq_signed5(info[12:8]);

  if (!info[16]) fail($sformatf("%s: ACQ_SNAP_INFO says no snapshot was frozen", what));
  if (info[3:0] != era) fail($sformatf("%s: snapshot era %0d, expected %0d", what, info[3:0], era));
  if (power[31:30] != 0 || info[31:17] != 0 || info[7:4] != 0) begin
    fail($sformatf(
         "%s: reserved bits set in ACQ_SNAP_POWER 0x%08x or ACQ_SNAP_INFO 0x%08x", what, power, info
         ));
  end
  if (acq_snap_c0 % 8 != 0)
    fail($sformatf("%s: ring start %0d is not a block tag", what, acq_snap_c0));
  if (!kap_acq_dpi_log_resolved()) kap_acq_dpi_log_resolve(acq_snap_c0);

  code =
      kap_acq_dpi_snapshot(acq_snap_c0, acq_snap_ts, int'(s.if_word), int'(s.rate), int'(s.shift));
  if (code != 0) begin
    fail($sformatf(
         "%s: snapshot C0 %0d T_s %0d: %s",
         what,
         acq_snap_c0,
         acq_snap_ts,
         kap_acq_dpi_snapshot_error(
             code
         )
         ));
    return;
  end
  if (power[29:0] != kap_acq_dpi_snap_power()) begin
    fail($sformatf("%s: snapshot power %0d, model %0d", what, power[29:0], kap_acq_dpi_snap_power()
         ));
  end
  if (acq_snap_ef != kap_acq_dpi_snap_ef()) begin
    fail($sformatf("%s: search exponent %0d, model %0d", what, acq_snap_ef, kap_acq_dpi_snap_ef()));
  end

  if (hold_from >= 0) begin
    t_close = kap_acq_dpi_time_of(kap_acq_dpi_snap_close(0));
    if (t_close >= 0 && t_close < hold_from - latency_ps) begin
      fail($sformatf(
           "%s: snapshot closed at %0d ps, before the request held the ring at %0d ps",
           what,
           t_close,
           hold_from
           ));
    end
    if (kap_acq_dpi_snap_output() > 0) begin
      t_segment = kap_acq_dpi_time_of(kap_acq_dpi_snap_close(1));
      if (t_segment > hold_to) begin
        fail($sformatf(
             "%s: the ring was valid at the boundary fed at %0d ps after the hold at %0d ps, but froze a segment later",
             what,
             t_segment,
             hold_to
             ));
      end
    end
  end
  acq_checked++;
  ok = 1'b1;
endtask

// The ring restarted at the first block after a front configuration change
task automatic acq_check_restart(input string what);
  longint t_last = kap_acq_dpi_time_of(acq_snap_c0 + 7);
  longint t_before = kap_acq_dpi_time_of(acq_snap_c0 - 1);
  if (t_last >= 0 && t_last < acq_front_from - latency_ps) begin
    fail($sformatf(
         "%s: ring start %0d fed at %0d ps, before the configuration change at %0d ps",
         what,
         acq_snap_c0,
         t_last,
         acq_front_from
         ));
  end
  if (t_before > acq_front_to) begin
    fail($sformatf(
         "%s: ring start %0d is not the first block after the configuration change",
         what,
         acq_snap_c0
         ));
  end
endtask

// One result against the model. Exact where the specification is exact; the FFT path
// is held to 2 % of the floating-point peak, and where the reference itself does not
// separate two answers by twice that, either answer is accepted.
localparam real ACQ_CLEAR = 0.04;

typedef struct {
  bit  detected;
  bit  fine;
  int  bin;
  int  tau;
  real chips;
  real doppler_hz;
  int  errors;
} acq_outcome_t;

task automatic acq_check_result(input acq_words_t w, input int tag, input int entry,
                                input string what, output acq_outcome_t out);
  acq_settings_t s = acq_req[tag];
  int errors = host.errors;
  int bin = int'(w[0][20:16]);
  int tau = int'(w[7][10:0]);
  int e_c = int'(w[7][15:11]);
  int e_f = acq_signed5(w[7][28:24]);
  int fine_bin = int'($signed(w[7][23:16]));
  int length = kap_acq_dpi_length(entry);
  int best;
  int chip;
  int frac;
  real peak_ref;
  real second_ref;
  real ratio;
  bit fine_expected;
  int unsigned w_b;
  string label = $sformatf("%s, request %0d entry %0d", what, tag, entry);

  if (!w[0][0]) fail({label, ": VALID clear"});
  if (w[0][31:24] != tag[7:0]) fail($sformatf("%s: tag %0d", label, w[0][31:24]));
  if (w[0][12:8] != entry[4:0]) fail($sformatf("%s: code entry %0d", label, w[0][12:8]));
  if (w[0][7:4] != acq_era[3:0])
    fail($sformatf("%s: era %0d, expected %0d", label, w[0][7:4], acq_era));
  if ({w[2][15:0], w[1]} != acq_snap_ts[47:0]) begin
    fail($sformatf("%s: T_s %0d, snapshot T_s %0d", label, {w[2][15:0], w[1]}, acq_snap_ts));
  end
  if (w[0][3] || w[0][15:13] || w[0][23:21] || w[2][31:26] || w[7][31:29]) begin
    fail($sformatf(
         "%s: reserved result bits set (W0 0x%08x W2 0x%08x W7 0x%08x)", label, w[0], w[2], w[7]));
  end
  if (e_f != kap_acq_dpi_snap_ef())
    fail($sformatf("%s: E_f %0d, model %0d", label, e_f, kap_acq_dpi_snap_ef()));
  if (bin >= int'(s.bin_count)) fail($sformatf("%s: bin %0d of %0d", label, bin, s.bin_count));

  // Reference search on the block's own code exponent, which is checked against the
  // model's own
  void'(kap_acq_dpi_search(
      entry, int'(s.bin_start), int'(s.bin_step), int'(s.bin_count), int'(s.noncoh), e_c
  ));
  if (e_c != kap_acq_dpi_search_ec() && e_c != kap_acq_dpi_search_ec_alt()) begin
    fail($sformatf("%s: E_c %0d, model %0d", label, e_c, kap_acq_dpi_search_ec()));
  end
  best = kap_acq_dpi_search_best_bin();
  if (bin < int'(s.bin_count)) begin
    if (kap_acq_dpi_search_best_margin() > ACQ_CLEAR) begin
      if (bin != best) fail($sformatf("%s: best bin %0d, model %0d", label, bin, best));
    end else if (kap_acq_dpi_search_peak(
            bin
        ) < (1.0 - ACQ_CLEAR) * kap_acq_dpi_search_peak(
            best
        )) begin
      fail($sformatf("%s: best bin %0d, model %0d with no close rival", label, bin, best));
    end

    peak_ref = kap_acq_dpi_search_peak(bin);
    if (bin == best && kap_acq_dpi_search_peak_margin() > ACQ_CLEAR) begin
      if (tau != kap_acq_dpi_search_tau(bin)) begin
        fail($sformatf("%s: peak index %0d, model %0d", label, tau, kap_acq_dpi_search_tau(bin)));
      end
    end else if (kap_acq_dpi_search_sum(bin, tau) < (1.0 - ACQ_CLEAR) * peak_ref) begin
      fail($sformatf(
           "%s: peak index %0d holds %.0f of the model peak %.0f",
           label,
           tau,
           kap_acq_dpi_search_sum(
               bin, tau
           ),
           peak_ref
           ));
    end

    // Second peak of the reference, away from the block's own peak index
    second_ref = 0.0;
    for (int t = 0; t < 2048; t++) begin
      int d = t > tau ? t - tau : tau - t;
      if (2048 - d < d) d = 2048 - d;
      if (d > 2 && kap_acq_dpi_search_sum(bin, t) > second_ref)
        second_ref = kap_acq_dpi_search_sum(bin, t);
    end
    if ((real'(w[5]) - peak_ref) > 0.02 * peak_ref || (peak_ref - real'(w[5])) > 0.02 * peak_ref) begin
      fail($sformatf("%s: PEAK %0d, model %.0f", label, w[5], peak_ref));
    end
    if ((real'(w[6]) - second_ref) > 0.02 * peak_ref || (second_ref - real'(w[6])) > 0.02 * peak_ref) begin
      fail($sformatf("%s: SECOND %0d, model %.0f", label, w[6], second_ref));
    end
    if (w[0][1] != kap_acq_dpi_detect(int'(w[5]), int'(w[6]), int'(s.threshold))) begin
      fail($sformatf("%s: DETECTED %0d against PEAK %0d, SECOND %0d", label, w[0][1], w[5], w[6]));
    end
    ratio = peak_ref * 256.0 / (second_ref > 0.0 ? second_ref : 1.0e-9) / real'(s.threshold);
    if ((ratio > 1.0 + ACQ_CLEAR || ratio < 1.0 - ACQ_CLEAR) && w[0][1] != (ratio >= 1.0)) begin
      fail($sformatf("%s: DETECTED %0d, model ratio %.3f of the threshold", label, w[0][1], ratio));
    end
  end

  kap_acq_dpi_code_phase(tau, length, chip, frac);
  if (w[2][25:16] != chip[9:0] || w[3] != frac) begin
    fail($sformatf(
         "%s: code phase %0d + 0x%08x, expected %0d + 0x%08x for tau %0d",
         label,
         w[2][25:16],
         w[3],
         chip,
         frac,
         tau
         ));
  end

  // Doppler and the fine stage
  w_b = s.bin_start + bin * s.bin_step;
  fine_expected = HAS_FINE_FREQ && s.options[0] && w[0][1];
  if (w[0][2] != fine_expected)
    fail($sformatf("%s: FINE %0d, expected %0d", label, w[0][2], fine_expected));
  if (w[0][2]) begin
    int model_bin = kap_acq_dpi_fine(entry, int'(w_b), tau, e_f);
    if (w[4] != w_b + fine_bin * ACQ_FINE_STEP) begin
      fail(
          $sformatf(
          "%s: Doppler word 0x%08x for bin word 0x%08x and fine bin %0d", label, w[4], w_b, fine_bin
          ));
    end
    if (!kap_acq_dpi_fine_accepts(fine_bin)) begin
      fail($sformatf("%s: fine bin %0d, model %0d", label, fine_bin, model_bin));
    end
  end else begin
    if (w[4] != w_b) fail($sformatf("%s: Doppler word 0x%08x, bin word 0x%08x", label, w[4], w_b));
    if (fine_bin != 0) fail($sformatf("%s: fine bin %0d without the fine stage", label, fine_bin));
  end

  out.detected = w[0][1];
  out.fine = w[0][2];
  out.bin = bin;
  out.tau = tau;
  out.chips = real'(w[2][25:16]) + real'(w[3]) / 4294967296.0;
  out.doppler_hz = acq_word_hz(w[4]);
  out.errors = host.errors - errors;
endtask

// Published sums of the last code against the model's reference of the same bin;
// the model search of that code must be the last one run
// Sums of one code against the model search run last, and the result's peak words
// against the peak rules on those sums
task automatic acq_compare_sums(input acq_words_t w, input int unsigned sums[2048],
                                input string what, input string source);
  real error_db;
  real peak_error;
  int peak;
  int tau;
  int second;

  for (int t = 0; t < 2048; t++) kap_acq_dpi_put_sum(t, int'(sums[t]));
  if (!kap_acq_dpi_compare_sums(int'(w[0][20:16]), error_db, peak_error)) begin
    fail($sformatf(
         "%s: %s %.1f dB below the reference (limit 40), peak %.2f %% off (limit 2)",
         what,
         source,
         error_db,
         100.0 * peak_error
         ));
  end
  host.note($sformatf(
            "%s: %s: error %.1f dB below the reference, peak %.3f %% off",
            what,
            source,
            error_db,
            100.0 * peak_error
            ));

  kap_acq_dpi_published_peak(peak, tau, second);
  if (w[5] != peak || w[7][10:0] != tau || w[6] != second) begin
    fail($sformatf(
         "%s: result PEAK %0d tau %0d SECOND %0d, %s give %0d, %0d, %0d",
         what,
         w[5],
         w[7][10:0],
         w[6],
         source,
         peak,
         tau,
         second
         ));
  end
endtask

task automatic acq_check_published(input acq_words_t w, input string what);
  int unsigned info;
  int unsigned index;
  int unsigned sums[2048];

  host.read_reg(ACQ_CORR_INFO, info);
  if (!info[0] || info[12:8] != w[0][12:8] || info[20:16] != w[0][20:16] || info[31:24] != w[0][31:24]) begin
    fail($sformatf(
         "%s: ACQ_CORR_INFO 0x%08x does not name the result's code, bin and tag", what, info));
  end
  host.write_reg(ACQ_CORR_INDEX, 0);
  for (int t = 0; t < 2048; t++) host.read_reg(ACQ_CORR_DATA, sums[t]);
  host.read_reg(ACQ_CORR_INDEX, index);
  if (index != 0) fail($sformatf("%s: ACQ_CORR_INDEX %0d after 2,048 reads", what, index));
  acq_compare_sums(w, sums, what, "published sums");
endtask

// Truth of a synthesizer satellite at the snapshot: code phase in chips at T_s and the
// frequency the rotator sees
function automatic real acq_true_chips(input int sat);
  int unsigned chip;
  int unsigned frac;
  kap_dpi_if_phase(sat, kap_acq_dpi_snap_source(), chip, frac);
  return real'(chip) + real'(frac) / 4294967296.0;
endfunction

function automatic real acq_chip_error(input real got, input real want, input int length);
  real d = got - want;
  while (d > length / 2.0) d -= length;
  while (d < -length / 2.0) d += length;
  return d;
endfunction

function automatic real acq_true_doppler(input real doppler_hz, input acq_settings_t s);
  return doppler_hz + acq_if_hz - real'($signed(s.if_word)) * acq_fs / 4294967296.0;
endfunction

// Closing steps: the engine idle, its interrupt bits cleared so that the tracking
// checks see none of them, then the common checks and the result line
task automatic acq_finish();
  int unsigned status;
  acq_wait_idle(2_000_000, "finish");
  acq_status(status);
  if (status[ACQ_ST_FFT_SAT]) fail("FFT_SAT set: an FFT stage saturated");
  acq_irq_clear(ACQ_IRQ_BITS);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Register file of the acquisition engine

task automatic acq_check_registers();
  int unsigned value;
  int resp;
  int unsigned unmapped[10] = '{
      32'h3028,
      32'h302C,
      32'h304C,
      32'h3078,
      32'h30A4,
      32'h30BC,
      32'h3100,
      32'h31FC,
      32'h3400,
      32'h3FFC
  };
  int unsigned wo[4] = '{ACQ_PUSH, ACQ_ABORT, ACQ_SAT_CLEAR, ACQ_RES_POP};
  int unsigned ro[6] = '{
      ACQ_STATUS,
      ACQ_TAGS,
      ACQ_CYCLES,
      ACQ_SNAP_POWER,
      ACQ_RES_W0,
      ACQ_CORR_INFO
  };
  int unsigned settings[11] = '{
      ACQ_IF,
      ACQ_RATE,
      ACQ_FE_SHIFT,
      ACQ_BIN_START,
      ACQ_BIN_STEP,
      ACQ_BIN_COUNT,
      ACQ_CODES,
      ACQ_NONCOH,
      ACQ_THRESHOLD,
      ACQ_OPTIONS,
      ACQ_CORR_INDEX
  };
  int unsigned masks[11] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_000F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_003F,
      32'hFFFF_FFFF,
      32'h0000_000F,
      32'h0000_FFFF,
      32'h0000_0003,
      32'h0000_07FF
  };
  masks[9] = HAS_FINE_FREQ ? 32'h3 : 32'h2;

  // Reset values
  host.expect_reg(ACQ_IF, 0, 32'hFFFF_FFFF, "ACQ_IF after reset");
  host.expect_reg(ACQ_RATE, ACQ_RATE_RESET, 32'hFFFF_FFFF, "ACQ_RATE after reset");
  host.expect_reg(ACQ_FE_SHIFT, 5, 32'hFFFF_FFFF, "ACQ_FE_SHIFT after reset");
  host.expect_reg(ACQ_BIN_START, ACQ_BIN_START_RESET, 32'hFFFF_FFFF, "ACQ_BIN_START after reset");
  host.expect_reg(ACQ_BIN_STEP, ACQ_BIN_STEP_RESET, 32'hFFFF_FFFF, "ACQ_BIN_STEP after reset");
  host.expect_reg(ACQ_BIN_COUNT, 29, 32'hFFFF_FFFF, "ACQ_BIN_COUNT after reset");
  host.expect_reg(ACQ_CODES, 0, 32'hFFFF_FFFF, "ACQ_CODES after reset");
  host.expect_reg(ACQ_NONCOH, 4, 32'hFFFF_FFFF, "ACQ_NONCOH after reset");
  host.expect_reg(ACQ_THRESHOLD, ACQ_THRESHOLD_RESET, 32'hFFFF_FFFF, "ACQ_THRESHOLD after reset");
  host.expect_reg(ACQ_OPTIONS, HAS_FINE_FREQ ? 1 : 0, 32'hFFFF_FFFF, "ACQ_OPTIONS after reset");
  host.expect_reg(ACQ_STATUS, 0, 32'hFFFF_FFFD, "ACQ_STATUS after reset");
  host.expect_reg(ACQ_TAGS, 0, 32'hFFFF_FFFF, "ACQ_TAGS after reset");
  host.expect_reg(ACQ_CYCLES, 0, 32'hFFFF_FFFF, "ACQ_CYCLES after reset");
  host.expect_reg(ACQ_RING_WAIT, 0, 32'hFFFF_FFFF, "ACQ_RING_WAIT after reset");
  for (int a = ACQ_SNAP_TS_LO; a <= ACQ_SNAP_INFO; a += 4)
    host.expect_reg(a, 0, 32'hFFFF_FFFF, "snapshot register after reset");
  for (int k = 0; k < 8; k++)
    host.expect_reg(ACQ_RES_W0 + 4 * k, 0, 32'hFFFF_FFFF, "result word with the queue empty");
  host.expect_reg(ACQ_CORR_INFO, 0, 32'hFFFF_FFFF, "ACQ_CORR_INFO after reset");
  host.expect_reg(ACQ_CORR_DATA, 0, 32'hFFFF_FFFF, "ACQ_CORR_DATA with no published sums");
  for (int e = 0; e < 32; e++) begin
    for (int k = 0; k < 4; k++)
    host.expect_reg(ACQ_TBL + 16 * e + 4 * k, 0, 32'hFFFF_FFFF, "code table after reset");
  end
  foreach (wo[k]) host.expect_reg(wo[k], 0, 32'hFFFF_FFFF, "write-only register reads 0");

  // Read-back of every settings field; reserved bits read 0
  foreach (settings[k]) begin
    host.write_reg(settings[k], 32'hFFFF_FFFF);
    host.expect_reg(settings[k], masks[k], 32'hFFFF_FFFF, $sformatf(
                    "read-back of 0x%04x", settings[k]));
    host.write_reg(settings[k], 32'h0);
    host.expect_reg(settings[k], 0, 32'hFFFF_FFFF, $sformatf("read-back of 0 at 0x%04x", settings[k]
                    ));
  end
  host.axi_write(ACQ_TBL + 16 * 31, 32'hFFFF_FFFF, 4'hF, resp);
  if (resp != (HAS_GLONASS ? RESP_OKAY : RESP_SLVERR))
    fail($sformatf("code table mode 1 write got %0d", resp));
  host.expect_reg(ACQ_TBL + 16 * 31, HAS_GLONASS ? 1 : 0, 32'hFFFF_FFFF,
                  "code table mode read-back");
  for (int k = 1; k < 4; k++) begin
    host.write_reg(ACQ_TBL + 16 * 31 + 4 * k, 32'hFFFF_FFFF);
    host.expect_reg(ACQ_TBL + 16 * 31 + 4 * k, 32'h03FF_03FF, 32'hFFFF_FFFF,
                    "code table field read-back");
  end
  acq_table_write(31, 0, 0, 0, 0);

  // Read-only registers ignore writes; a partial strobe is refused
  foreach (ro[k]) begin
    host.read_reg(ro[k], value);
    host.axi_write(ro[k], ~value, 4'hF, resp);
    if (resp != RESP_OKAY) fail($sformatf("write to read-only 0x%04x got %0d", ro[k], resp));
    host.expect_reg(ro[k], value, 32'hFFFF_FFFF, "read-only register after a write");
  end
  host.axi_write(ACQ_THRESHOLD, 32'h0000_0100, 4'h3, resp);
  if (resp != RESP_SLVERR) fail("ACQ_THRESHOLD write with a partial strobe not refused");
  host.expect_reg(ACQ_THRESHOLD, 0, 32'hFFFF_FFFF, "ACQ_THRESHOLD after a refused write");
  foreach (unmapped[k]) begin
    host.axi_read(unmapped[k], value, resp);
    if (resp != RESP_SLVERR || value != 0)
      fail($sformatf("read of unmapped 0x%04x: %0d 0x%08x", unmapped[k], resp, value));
    host.axi_write(unmapped[k], 32'hFFFF_FFFF, 4'hF, resp);
    if (resp != RESP_SLVERR) fail($sformatf("write to unmapped 0x%04x not refused", unmapped[k]));
  end

  acq_regs.if_word = 32'h1;
  acq_apply(acq_reset_settings());
endtask

// ----------------------------------------------------------------------------
task automatic test_acq_front_snapshot();
  acq_settings_t s;
  int tag[4];
  bit ok;
  longint done_time;
  longint push_time[4];
  acq_words_t results[$];
  acq_outcome_t out;
  int unsigned value;
  int unsigned cycles;

  acq_setup(16.0, 160.0, 4.092, 2.0, 45.0);
  void'(kap_dpi_if_add_gps(7, 1750.0, 311.4, 50.0, 1));
  void'(kap_dpi_if_add_gps(30, -3300.0, 12.9, 44.0, 1));
  bring_up();
  acq_check_registers();
  acq_table_gps(0, 7);
  acq_table_gps(1, 21);
  acq_table_gps(2, 7);

  // Default front at 16 MSPS; a second request reuses the snapshot with other bins
  s = acq_span(acq_default_settings(), 2500.0);
  s.noncoh = 2;
  acq_apply(s);
  acq_push_ok(tag[0], "snapshot 1");
  push_time[0] = acq_push_time;
  s = acq_span(s, 1000.0);
  s.codes = 32'h6;
  s.options = 32'h3;
  s.noncoh = 1;
  acq_apply(s);
  acq_push_ok(tag[1], "snapshot 1 reused");
  acq_wait_done(tag[0], 3_000_000, "snapshot 1", done_time);
  acq_check_snapshot(acq_req[tag[0]], 0, push_time[0], push_time[0] + 6 * core_half, "snapshot 1",
                     ok);
  acq_check_restart("snapshot 1");
  acq_wait_done(tag[1], 200_000, "snapshot 1 reused", done_time);
  host.expect_reg(ACQ_RING_WAIT, 0, 32'hFFFF_FFFF, "a reused snapshot has no ring wait");
  host.expect_reg(ACQ_SNAP_TS_LO, acq_snap_ts[31:0], 32'hFFFF_FFFF, "a reused snapshot keeps T_s");
  acq_take_results(3, 100_000, "snapshot 1", results);
  if (results.size() == 3) begin
    acq_check_result(results[0], tag[0], 0, "snapshot 1", out);
    if (!out.detected) fail("snapshot 1: PRN 7 at 50 dB-Hz not detected");
    acq_check_result(results[1], tag[1], 1, "snapshot 1 reused", out);
    acq_check_result(results[2], tag[1], 2, "snapshot 1 reused", out);
    acq_check_published(results[2], "snapshot 1 reused");
  end

  // Another resampler word and a shift of 1, which saturates most outputs
  s = acq_default_settings();
  s.if_word = acq_word((acq_if_hz + 1234.5) / acq_fs);
  s.rate = 32'h5A5A_5A5A;
  s.shift = 1;
  s.bin_count = 3;
  s.noncoh = 1;
  acq_apply(s);
  acq_push_ok(tag[2], "snapshot 2");
  push_time[2] = acq_push_time;
  acq_wait_done(tag[2], 2_000_000, "snapshot 2", done_time);
  acq_check_snapshot(acq_req[tag[2]], 0, push_time[2], push_time[2] + 6 * core_half, "snapshot 2",
                     ok);
  acq_check_restart("snapshot 2");
  host.read_reg(ACQ_RING_WAIT, value);
  host.read_reg(ACQ_CYCLES, cycles);
  if (value == 0 || value > cycles) begin
    fail($sformatf(
         "snapshot 2: ACQ_RING_WAIT %0d of ACQ_CYCLES %0d for a request pushed onto a restarted ring",
         value,
         cycles
         ));
  end
  results.delete();
  acq_take_results(1, 100_000, "snapshot 2", results);
  if (results.size() == 1) acq_check_result(results[0], tag[2], 0, "snapshot 2", out);

  // A sample reset restarts the ring in a new era
  s.rate = 32'h8000_0000;
  s.shift = 3;
  s.if_word = acq_word(-1.5e6 / acq_fs);
  acq_apply(s);
  host.core_wait(2000);
  sample_reset_pulse(12);
  acq_era = 1;
  acq_push_ok(tag[3], "snapshot 3");
  push_time[3] = acq_push_time;
  acq_wait_done(tag[3], 2_000_000, "snapshot 3", done_time);
  host.expect_reg(REG_STATUS, 1, 32'h0000_000F, "era after a sample reset");
  acq_check_snapshot(acq_req[tag[3]], 1, push_time[3], push_time[3] + 6 * core_half, "snapshot 3",
                     ok);
  results.delete();
  acq_take_results(1, 100_000, "snapshot 3", results);
  if (results.size() == 1) acq_check_result(results[0], tag[3], 0, "snapshot 3", out);

  host.expect_reg(ACQ_TAGS, {8'd0, 8'(tag[3]), 8'd0, 8'(tag[3])}, 32'hFFFF_FFFF,
                  "ACQ_TAGS when idle");
  host.expect_reg(ACQ_STATUS, 0, 32'hFFFF_FFFD, "ACQ_STATUS when idle");
  result_detail = $sformatf(", %0d snapshots bit-exact", acq_checked);
  acq_finish();
endtask

// ----------------------------------------------------------------------------
task automatic test_acq_numpy_correlation();
  acq_settings_t s;
  int tag[2];
  int entry_b = HAS_GLONASS ? 9 : 5;
  longint push_time;
  longint done_time;
  bit ok;
  acq_words_t results[$];
  acq_outcome_t out;
  int unsigned info;
  int status;

  acq_setup(16.0, 160.0, 4.092, 2.0, 30.0);
  void'(kap_dpi_if_add_gps(12, -2320.0, 777.3, 47.0, 1));
  if (HAS_GLONASS) void'(kap_dpi_if_add_glonass(1400.0, 123.7, 49.0, 1));
  bring_up();
  acq_table_gps(4, 12);
  acq_table_gps(5, 25);
  if (HAS_GLONASS) acq_table_glonass(9);

  s = acq_span(acq_default_settings(), 3000.0);
  s.codes = 32'h10;
  s.noncoh = 3;
  acq_apply(s);
  acq_push_ok(tag[0], "GPS code");
  push_time = acq_push_time;
  s.codes   = 32'(1) << entry_b;
  s.options = 32'h3;
  acq_apply(s);
  acq_push_ok(tag[1], HAS_GLONASS ? "GLONASS code" : "absent code");

  // The published sums of the first code stay until the second code finishes, which
  // takes far longer than reading them
  acq_poll = 100;
  acq_wait_done(tag[0], 3_000_000, "GPS code", done_time);
  acq_check_snapshot(acq_req[tag[0]], 0, push_time, push_time + 6 * core_half, "GPS code", ok);
  acq_take_results(1, 100_000, "GPS code", results);
  if (results.size() == 1) begin
    acq_check_result(results[0], tag[0], 4, "GPS code", out);
    acq_check_published(results[0], "GPS code");
    host.read_reg(ACQ_CORR_INFO, info);
    if (info[31:24] != tag[0]) fail("the second code finished while the published sums were read");
    for (int k = 0; k < 8; k++) kap_acq_dpi_put_word(k, int'(results[0][k]));
    status = kap_acq_dpi_numpy(
        "dv/tests/acq_numpy_check.py",
        4,
        int'(s.bin_start),
        int'(s.bin_step),
        int'(s.bin_count),
        int'(s.noncoh),
        int'(s.threshold),
        kap_acq_dpi_snap_power(),
        int'(info)
    );
    if (status != 0) fail("GPS code: NumPy circular correlation disagrees");
  end

  results.delete();
  acq_wait_done(tag[1], 2_000_000, "second code", done_time);
  acq_take_results(1, 100_000, "second code", results);
  if (results.size() == 1) begin
    acq_check_result(results[0], tag[1], entry_b, "second code", out);
    if (HAS_GLONASS && !out.detected) fail("GLONASS code at 49 dB-Hz not detected");
    acq_check_published(results[0], "second code");
    host.read_reg(ACQ_CORR_INFO, info);
    for (int k = 0; k < 8; k++) kap_acq_dpi_put_word(k, int'(results[0][k]));
    status = kap_acq_dpi_numpy(
        "dv/tests/acq_numpy_check.py",
        entry_b,
        int'(s.bin_start),
        int'(s.bin_step),
        int'(s.bin_count),
        int'(s.noncoh),
        int'(s.threshold),
        kap_acq_dpi_snap_power(),
        int'(info)
    );
    if (status != 0) fail("second code: NumPy circular correlation disagrees");
  end
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Detection trials: snapshots of up to 16 satellites at 42 dB-Hz, each with a random
// code phase and a Doppler drawn evenly over the searched range. The trials run at
// 16 MSPS unless +ACQ_MSPS gives another rate.
//
// A trial counts as detected when its result is DETECTED, with the code phase within
// one chip and the reported Doppler within 300 Hz of the truth. The reported Doppler is
// the fine one whenever the fine stage ran, so a detection whose best bin is the farther
// of the two bins around the true Doppler still counts when the fine stage puts it
// right. The count judged on the best bin alone is printed beside it.

int  acq_trial_snapshots = 4;
int  acq_trial_codes = 16;
real acq_trial_span = 7000.0;
real acq_trial_cn0 = 42.0;

task automatic acq_trial_options();
  int  value;
  real number;
  if ($value$plusargs("ACQ_SNAPSHOTS=%d", value)) acq_trial_snapshots = value;
  if ($value$plusargs("ACQ_TRIAL_CODES=%d", value)) acq_trial_codes = value;
  if ($value$plusargs("ACQ_SPAN_HZ=%f", number)) acq_trial_span = number;
  if ($value$plusargs("ACQ_CN0=%f", number)) acq_trial_cn0 = number;
endtask

// Codes 1 to 32 in an order drawn from the trial generator
task automatic acq_trial_prns(ref int prns[$]);
  prns.delete();
  for (int p = 1; p <= 32; p++) prns.push_back(p);
  for (int k = 31; k > 0; k--) begin
    int pick = kap_acq_dpi_trial_below(k + 1);
    int held = prns[k];
    prns[k] = prns[pick];
    prns[pick] = held;
  end
endtask

// Simulated time for a number of captures and coarse frames, with room to spare
function automatic longint acq_time_for(input int captures, input longint frames);
  return longint'(captures) * 64'd12_000_000_000 + frames * 2048 * 3 * core_half + 64'd20_000_000_000;
endfunction

// The sticky saturation flag, cleared after each look so that every request counts
task automatic acq_check_sat(input string what);
  int unsigned status;
  acq_status(status);
  if (status[ACQ_ST_FFT_SAT]) begin
    acq_fft_sat++;
    fail({what, ": FFT_SAT set"});
    host.write_reg(ACQ_SAT_CLEAR, 0);
  end
endtask

// Runs one request and checks its snapshot and every result against the model
task automatic acq_run_checked(input acq_settings_t s, input int era, input string what,
                               input longint limit_cycles, output int tag,
                               output acq_outcome_t outcomes[32], output bit ok);
  longint push_time;
  longint done_time;
  acq_words_t results[$];
  int entry = 0;
  int unsigned status;

  ok = 1'b0;
  acq_apply(s);
  acq_push_ok(tag, what);
  push_time = acq_push_time;
  acq_wait_done(tag, limit_cycles, what, done_time);
  acq_check_snapshot(acq_req[tag], era, push_time, push_time + 6 * core_half, what, ok);
  if (!ok) return;
  if (!kap_acq_dpi_snap_generator(acq_generator))
    fail({what, ": the snapshot holds samples of an earlier sky"});
  acq_take_results(acq_count_bits(s.codes), 200_000, what, results);
  foreach (results[k]) begin
    while (entry < 32 && !s.codes[entry]) entry++;
    acq_check_result(results[k], tag, entry, what, outcomes[entry]);
    entry++;
  end
  acq_check_sat(what);
  ok = results.size() == acq_count_bits(s.codes);
endtask

task automatic test_acq_detection_42dbhz();
  acq_settings_t s;
  int tag;
  bit ok;
  acq_outcome_t outcomes[32];
  int sat_of[32];
  real doppler_of[32];
  int trials = 0;
  int detected = 0;
  int fine_good = 0;
  int fine_ran = 0;
  int coarse_good = 0;
  real worst_fine = 0.0;
  longint start_cycles;

  acq_trial_options();
  acq_setup(16.0, 160.0, 4.092, 2.0, 1.0);
  kap_acq_dpi_trial_seed(longint'(seed));
  s = acq_span(acq_default_settings(), acq_trial_span);
  time_limit_ps = acq_time_for(acq_trial_snapshots, longint
                               '(acq_trial_snapshots * acq_trial_codes) * s.bin_count * s.noncoh);
  bring_up();
  acq_table_all_gps();
  start_cycles = acq_core_cycles;

  for (int snap = 0; snap < acq_trial_snapshots; snap++) begin
    int prns[$];
    int unsigned codes = 0;
    acq_trial_prns(prns);
    acq_new_sky(2.0, longint'(seed) * 977 + snap);
    for (int k = 0; k < acq_trial_codes; k++) begin
      real doppler = (kap_acq_dpi_trial_uniform() * 2.0 - 1.0) * acq_trial_span;
      real phase = kap_acq_dpi_trial_uniform() * 1023.0;
      int  entry = prns[k] - 1;
      sat_of[entry] = kap_dpi_if_add_gps(prns[k], doppler, phase, acq_trial_cn0, 1);
      doppler_of[entry] = doppler;
      codes[entry] = 1'b1;
    end
    #(latency_ps);
    s = acq_span(acq_default_settings(), acq_trial_span);
    if (s.if_word == acq_regs.if_word) s.if_word = s.if_word ^ 1;
    s.codes = codes;
    acq_run_checked(s, 0, $sformatf("snapshot %0d", snap), 40_000_000, tag, outcomes, ok);
    if (!ok) continue;

    for (int entry = 0; entry < 32; entry++) begin
      real chip_error;
      real true_hz;
      real fine_error;
      real bin_error;
      bit  code_right;
      bit  hit;
      if (!codes[entry]) continue;
      trials++;
      true_hz = acq_true_doppler(doppler_of[entry], s);
      chip_error = acq_chip_error(outcomes[entry].chips, acq_true_chips(sat_of[entry]), 1023);
      bin_error = acq_word_hz(s.bin_start + outcomes[entry].bin * s.bin_step) - true_hz;
      fine_error = outcomes[entry].doppler_hz - true_hz;
      code_right = outcomes[entry].detected && chip_error <= 1.0 && chip_error >= -1.0;
      hit = code_right && fine_error <= 300.0 && fine_error >= -300.0;
      if (code_right && bin_error <= 300.0 && bin_error >= -300.0) coarse_good++;
      if (hit) detected++;
      if (hit && outcomes[entry].fine) begin
        fine_ran++;
        if (fine_error < 0.0) fine_error = -fine_error;
        if (fine_error > worst_fine) worst_fine = fine_error;
        if (fine_error <= 50.0) fine_good++;
      end
      $display(
          "trial %0d: PRN %0d Doppler %8.1f Hz phase error %6.3f chips: %s, bin error %7.1f Hz, fine error %7.1f Hz",
          trials, entry + 1, true_hz, chip_error, hit ? "detected" : "missed", bin_error,
          outcomes[entry].doppler_hz - true_hz);
    end
  end

  $display("FIGURE detection probability %0.3f (%0d of %0d trials at %.1f dB-Hz), target >= 0.9",
           trials ? real'(detected) / trials : 0.0, detected, trials, acq_trial_cn0);
  $display("FIGURE detected with the best bin within 300 Hz of the truth in %0d of %0d trials",
           coarse_good, trials);
  if (HAS_FINE_FREQ) begin
    $display(
        "FIGURE fine-frequency error <= 50 Hz in %0.3f of trials (%0d of %0d, worst %.1f Hz among fine results), target >= 0.9",
        trials ? real'(fine_good) / trials : 0.0, fine_good, trials, worst_fine);
  end
  $display(
      "FIGURE FFT saturation in %0d requests, target 0; %.3f MSPS, %0d bins of 500 Hz, K = %0d, threshold 0x%03x, %0d core cycles",
      acq_fft_sat, acq_fs / 1.0e6, s.bin_count, s.noncoh, s.threshold,
      acq_core_cycles - start_cycles);
  if (trials < acq_trial_snapshots * acq_trial_codes) begin
    fail($sformatf("only %0d trials ran, %0d needed", trials, acq_trial_snapshots * acq_trial_codes
         ));
  end
  if (real'(detected) < 0.9 * trials) fail("detection probability below 0.9");
  if (HAS_FINE_FREQ && real'(fine_good) < 0.9 * trials)
    fail("fine-frequency error above 50 Hz in more than 10 % of trials");
  result_detail = $sformatf(
      ", detection %0d of %0d, fine within 50 Hz %0d of %0d, best bin within 300 Hz %0d of %0d",
      detected, trials, fine_good, trials, coarse_good, trials);
  acq_finish();
endtask

// Noise-only trials: one snapshot of noise searched for 64 codes, four requests of 16
// codes that reuse it while the idle half of the code table is rewritten
task automatic test_acq_false_alarm();
  acq_settings_t s;
  int tag[4];
  bit ok;
  acq_outcome_t outcomes[32];
  int declared = 0;
  int trials = 0;
  longint push_time;
  longint done_time;
  acq_words_t results[$];
  longint start_cycles;
  int entry;

  acq_trial_options();
  acq_setup(16.0, 160.0, 4.092, 2.0, 1.0);
  s = acq_span(acq_default_settings(), acq_trial_span);
  time_limit_ps = acq_time_for(1, 64 * s.bin_count * s.noncoh);
  bring_up();
  acq_table_all_gps();
  start_cycles = acq_core_cycles;

  for (int r = 0; r < 4; r++) begin
    s.codes   = r % 2 ? 32'hFFFF_0000 : 32'h0000_FFFF;
    s.options = r == 0 ? 32'h1 : 32'h3;
    acq_apply(s);
    acq_push_ok(tag[r], $sformatf("noise request %0d", r));
    if (r == 0) push_time = acq_push_time;
    if (r == 0) continue;

    // Results of the request before, then the code table half it used gets new codes
    acq_wait_done(tag[r-1], 40_000_000, $sformatf("noise request %0d", r - 1), done_time);
    if (r == 1) begin
      acq_check_snapshot(acq_req[tag[0]], 0, push_time, push_time + 6 * core_half, "noise snapshot",
                         ok);
    end
    results.delete();
    acq_take_results(16, 400_000, $sformatf("noise request %0d", r - 1), results);
    entry = (r - 1) % 2 ? 16 : 0;
    foreach (results[k]) begin
      acq_check_result(results[k], tag[r-1], entry + k, "noise", outcomes[entry+k]);
      trials++;
      if (outcomes[entry+k].detected) declared++;
      $display("noise trial %0d: entry %0d %s, PEAK/SECOND %.3f", trials, entry + k,
               outcomes[entry+k].detected ? "declared present" : "absent",
               real'(results[k][5]) / (results[k][6] ? real'(results[k][6]) : 1.0));
    end
    acq_check_sat($sformatf("noise request %0d", r - 1));
    if (r < 3) begin
      for (int e = 0; e < 16; e++) acq_table_gold(entry + e, 1 + e, 32'h155 + 37 * (16 * r + e));
    end
  end
  acq_wait_done(tag[3], 40_000_000, "noise request 3", done_time);
  host.expect_reg(ACQ_SNAP_TS_LO, acq_snap_ts[31:0], 32'hFFFF_FFFF,
                  "all noise requests on one snapshot");
  results.delete();
  acq_take_results(16, 400_000, "noise request 3", results);
  foreach (results[k]) begin
    acq_check_result(results[k], tag[3], 16 + k, "noise", outcomes[16+k]);
    trials++;
    if (outcomes[16+k].detected) declared++;
    $display("noise trial %0d: entry %0d %s, PEAK/SECOND %.3f", trials, 16 + k,
             outcomes[16+k].detected ? "declared present" : "absent",
             real'(results[k][5]) / (results[k][6] ? real'(results[k][6]) : 1.0));
  end

  acq_check_sat("noise request 3");
  $display("FIGURE false detections %0d of %0d noise-only trials, target <= 2 of 64", declared,
           trials);
  $display(
      "FIGURE FFT saturation in %0d requests, target 0; %.3f MSPS, %0d bins of 500 Hz, K = %0d, threshold 0x%03x, %0d core cycles",
      acq_fft_sat, acq_fs / 1.0e6, s.bin_count, s.noncoh, s.threshold,
      acq_core_cycles - start_cycles);
  if (trials < 64) fail($sformatf("only %0d trials ran, 64 needed", trials));
  if (declared > 2) fail($sformatf("%0d codes declared present in noise", declared));
  result_detail = $sformatf(", %0d of %0d noise-only trials declared present", declared, trials);
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Cold search of 32 codes, 29 bins and K = 4, counted from a request pushed onto a
// valid ring
task automatic test_acq_cold_search();
  acq_settings_t s;
  int tag;
  bit ok;
  int prns[$];
  int sat_of[32];
  bit present[32];
  int unsigned value;
  int unsigned cycles;
  int unsigned ring_wait;
  longint restart_time;
  longint valid_time;
  longint push_time;
  longint done_time;
  longint capture_cycles;
  longint measured;
  acq_words_t results[$];
  acq_outcome_t out;
  int found = 0;
  int false_hits = 0;
  int count = 10;

  acq_setup(16.0, 400.0, 4.092, 2.0, 60.0);
  kap_acq_dpi_trial_seed(longint'(seed));
  acq_trial_prns(prns);
  for (int k = 0; k < count; k++) begin
    real doppler = (kap_acq_dpi_trial_uniform() * 2.0 - 1.0) * 6500.0;
    real phase = kap_acq_dpi_trial_uniform() * 1023.0;
    sat_of[prns[k]-1]  = kap_dpi_if_add_gps(prns[k], doppler, phase, 45.0, 1);
    present[prns[k]-1] = 1'b1;
  end
  bring_up();
  acq_table_all_gps();
  s = acq_default_settings();
  s.codes = 32'hFFFF_FFFF;
  acq_apply(s);
  restart_time = acq_front_to;

  // Capture: from the ring restart to RING_VALID
  acq_poll = 2000;
  acq_wait_status(ACQ_ST_RING_VALID, 1'b1, 6_000_000, "capture");
  valid_time = $time;
  capture_cycles = (valid_time - restart_time) / (2 * core_half);

  acq_poll = 50;
  acq_push_ok(tag, "cold search");
  push_time = acq_push_time;
  acq_wait_done(tag, 12_000_000, "cold search", done_time);
  measured = (done_time - push_time) / (2 * core_half);
  host.read_reg(ACQ_CYCLES, cycles);
  host.read_reg(ACQ_RING_WAIT, ring_wait);
  acq_check_snapshot(acq_req[tag], 0, push_time, push_time + 6 * core_half, "cold search", ok);
  acq_take_results(32, 200_000, "cold search", results);
  foreach (results[k]) begin
    acq_check_result(results[k], tag, k, "cold search", out);
    if (present[k] && out.detected) found++;
    if (!present[k] && out.detected) false_hits++;
  end

  $display(
      "FIGURE cold search: ACQ_CYCLES %0d (target <= 9000000), of which ring wait %0d; %0d cycles seen from the push to the completion poll",
      cycles, ring_wait, measured);
  $display(
      "FIGURE capture beside it: %0d core cycles from the ring restart to RING_VALID (10 ms at %.0f MHz)",
      capture_cycles, 1.0e6 / (2.0 * core_half));
  $display(
      "FIGURE %0d of %0d present codes detected at 45 dB-Hz, %0d of %0d absent codes declared present",
      found, count, false_hits, 32 - count);
  if (cycles > 9_000_000) fail($sformatf("cold search took %0d cycles", cycles));
  if (longint'(cycles) > measured || longint'(cycles) + 200 < measured - 2 * acq_poll) begin
    fail($sformatf("ACQ_CYCLES %0d does not match the %0d cycles seen", cycles, measured));
  end
  // From a valid ring the wait is at most one segment of 512 outputs
  if (real'(ring_wait) > 512.0 * 1.0e6 / (2.0 * core_half) / 2.048 + 2000.0) begin
    fail($sformatf("ring wait %0d cycles from a valid ring, more than a segment", ring_wait));
  end
  if (found != count) fail($sformatf("%0d of %0d present codes detected", found, count));
  result_detail = $sformatf(", ACQ_CYCLES %0d, capture %0d cycles", cycles, capture_cycles);
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Abort helpers. Only ACQ_DONE is enabled on the pin from the write until the
// completion, so the rise of irq times the aborted completion to the cycle. The
// limits count from the cycle that accepts the write.
localparam longint ACQ_ABORT_LIMIT = 10_000;
localparam longint ACQ_ABORT_IDLE_LIMIT = 10;

longint acq_irq_rise = -1;

always @(posedge irq) acq_irq_rise = $time;

task automatic acq_abort_start(input string what, output longint accept,
                               output int unsigned status_at_ack);
  acq_irq_clear(ACQ_IRQ_BITS);
  host.write_reg(REG_IRQ_ENABLE, 1 << IRQ_ACQ_DONE);
  host.core_wait(2);
  if (irq) fail({what, ": ACQ_DONE pending before the abort"});
  acq_irq_rise = -1;
  host.write_reg(ACQ_ABORT, 0);
  accept = host.last_write_accept;
  acq_status(status_at_ack);
endtask

// Returns the cycles from the abort write's acceptance to ACQ_DONE on the pin
task automatic acq_abort_finish(input string what, input longint accept, input longint limit,
                                output longint cycles);
  longint start = acq_core_cycles;
  while (acq_irq_rise < 0 && acq_core_cycles - start < 2 * ACQ_ABORT_LIMIT) host.core_wait(1);
  host.write_reg(REG_IRQ_ENABLE, 0);
  cycles = acq_irq_rise < 0 ? -1 : (acq_irq_rise - accept) / (2 * core_half);
  if (cycles < 0) begin
    fail($sformatf(
         "%s: no ACQ_DONE interrupt within %0d cycles of the abort", what, 2 * ACQ_ABORT_LIMIT));
  end else if (cycles > limit) begin
    fail($sformatf("%s: ACQ_DONE %0d cycles after the abort, limit %0d", what, cycles, limit));
  end
endtask

// The aborted request has completed and the next one is running
task automatic acq_check_aborted(input int tag, input int next_tag, input string what);
  int unsigned status;
  int unsigned tags;
  acq_status(status);
  host.read_reg(ACQ_TAGS, tags);
  if (!status[ACQ_ST_ABORTED])
    fail($sformatf("%s: ABORTED clear (ACQ_STATUS 0x%08x)", what, status));
  if (tags[23:16] != tag[7:0] || tags[15:8] != next_tag[7:0]) begin
    fail($sformatf(
         "%s: ACQ_TAGS 0x%08x, expected request %0d completed and %0d running",
         what,
         tags,
         tag,
         next_tag
         ));
  end
endtask

// Every expected result has been taken, so the queue must stay empty
task automatic acq_expect_queue_empty(input string what);
  int unsigned status;
  int unsigned w0;
  acq_status(status);
  if (status[21:16] == 0) return;
  host.read_reg(ACQ_RES_W0, w0);
  fail($sformatf(
       "%s: %0d unexpected results, the first of request %0d entry %0d",
       what,
       status[21:16],
       w0[31:24],
       w0[12:8]
       ));
endtask

// The sample clock stops low between two blocks, so no sample reaches the front end
task automatic acq_sample_clock_stop();
  feed_stop();
  @(negedge clk_sample);
  force clk_sample = 1'b0;
endtask

task automatic acq_sample_clock_start();
  release clk_sample;
  feed_start();
endtask

// ----------------------------------------------------------------------------
// Abort in mid-search with samples flowing and two requests queued behind it
task automatic test_acq_abort_queued();
  acq_settings_t s;
  int tag_a;
  int tag_b;
  int tag_c;
  int unsigned status;
  int unsigned tags;
  int unsigned status_at_ack;
  longint abort_accept;
  longint done_time;
  longint abort_cycles;
  longint push_a;
  bit ok;
  bit pending;
  bit pushed_during_abort;
  acq_words_t results[$];
  acq_outcome_t out;
  int from_a = 0;

  acq_setup(10.0, 100.0, 2.5, 2.0, 80.0);
  void'(kap_dpi_if_add_gps(3, 800.0, 500.5, 48.0, 1));
  bring_up();
  acq_table_all_gps();

  // A searches eight codes; B waits behind it
  s = acq_span(acq_default_settings(), 1000.0);
  s.codes = 32'h0000_00FF;
  acq_apply(s);
  acq_push_ok(tag_a, "request A");
  push_a = acq_push_time;
  s.codes = 32'h0000_0004;
  s.bin_count = 1;
  s.bin_start = acq_doppler_word(1000.0);
  s.noncoh = 1;
  acq_apply(s);
  acq_push_ok(tag_b, "request B");
  host.expect_reg(ACQ_STATUS, 32'h0000_0101, 32'h0000_0701, "A running, B waiting");

  // Abort in mid-search, once A has pushed some results
  acq_poll = 100;
  forever begin
    acq_status(status);
    if (status[21:16] >= 2) break;
    if ($time > time_limit_ps / 2) break;
    host.core_wait(acq_poll);
  end
  acq_abort_start("abort in mid-search", abort_accept, status_at_ack);
  if (!status_at_ack[ACQ_ST_BUSY] || status_at_ack[ACQ_ST_WAIT_RING] ||
      status_at_ack[ACQ_ST_WAIT_QUEUE]) begin
    fail($sformatf("ACQ_STATUS 0x%08x at the abort, expected A in mid-search", status_at_ack));
  end

  // C is pushed while A is being aborted; it reuses B's snapshot
  s.codes   = 32'h0000_000C;
  s.options = 32'h3;
  acq_apply(s);
  acq_push_ok(tag_c, "request C");
  host.read_reg(ACQ_TAGS, tags);
  pushed_during_abort = tags[15:8] == tag_a;
  acq_abort_finish("abort in mid-search", abort_accept, ACQ_ABORT_LIMIT, abort_cycles);
  acq_check_aborted(tag_a, tag_b, "abort in mid-search");

  // A keeps the results it pushed before the abort was acknowledged
  acq_check_snapshot(acq_req[tag_a], 0, push_a, push_a + 6 * core_half, "request A", ok);
  acq_status(status);
  if (status[21:16] != status_at_ack[21:16]) begin
    fail($sformatf(
         "%0d results after the abort, %0d when it was acknowledged",
         status[21:16],
         status_at_ack[21:16]
         ));
  end
  acq_take_results(int'(status[21:16]), 10_000, "request A", results);
  foreach (results[k]) begin
    if (results[k][0][31:24] == tag_a) begin
      acq_check_result(results[k], tag_a, from_a, "request A", out);
      from_a++;
    end else begin
      fail($sformatf("result of request %0d before B could freeze a snapshot", results[k][0][31:24]
           ));
    end
  end
  if (from_a == 8) fail("every code of A finished before the abort: nothing was aborted");

  // B and C complete normally on B's snapshot, and nothing more of A arrives
  acq_poll = 400;
  results.delete();
  acq_wait_done(tag_b, 2_000_000, "request B", done_time);
  acq_status(status);
  if (status[ACQ_ST_ABORTED]) fail("ABORTED still set after B completed normally");
  acq_check_snapshot(acq_req[tag_b], 0, -1, -1, "request B", ok);
  acq_wait_done(tag_c, 400_000, "request C", done_time);
  acq_take_results(3, 100_000, "requests B and C", results);
  if (results.size() == 3) begin
    acq_check_result(results[0], tag_b, 2, "request B", out);
    if (!out.detected) fail("request B: PRN 3 at 48 dB-Hz not detected");
    acq_check_result(results[1], tag_c, 2, "request C", out);
    acq_check_result(results[2], tag_c, 3, "request C", out);
  end
  host.core_wait(2000);
  acq_expect_queue_empty("after B and C");

  // An abort with nothing running changes nothing
  acq_irq_clear(ACQ_IRQ_BITS);
  host.read_reg(ACQ_TAGS, tags);
  host.write_reg(ACQ_ABORT, 0);
  host.core_wait(20);
  host.expect_reg(ACQ_TAGS, tags, 32'hFFFF_FFFF, "abort with nothing running");
  host.expect_reg(ACQ_STATUS, 0, 32'hFFFF_FFFD, "abort with nothing running");
  acq_irq_pending(IRQ_ACQ_DONE, pending);
  if (pending) fail("ACQ_DONE raised by an abort with nothing running");
  result_detail = $sformatf(
      ", ACQ_DONE %0d cycles after the abort (limit %0d), %0d results of A kept, C pushed %s",
      abort_cycles,
      ACQ_ABORT_LIMIT,
      from_a,
      pushed_during_abort ? "during the abort" : "after the abort"
  );
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Abort of a request that waits for room in a full result queue. A fills the queue
// with 32 results. B, on the same snapshot, waits to push its first result and is
// aborted with nothing behind it while the frame of its second code is still in the
// engines. C then waits for room in turn and is aborted long after its last frame,
// with D queued behind it; D reuses C's snapshot and completes once the queue is
// emptied. A, B and C search one bin far from the signal, so every code is one frame
// and no fine stage runs; D searches the signal's bin.
task automatic test_acq_abort_waiting();
  acq_settings_t s;
  int tag[4];
  int unsigned status;
  int unsigned status_at_ack;
  longint abort_accept;
  longint cycles_alone;
  longint cycles_queued;
  longint done_time;
  bit ok;
  acq_words_t head;
  acq_words_t results[$];
  acq_outcome_t out;
  int from_d = 0;

  acq_setup(10.0, 100.0, 2.5, 2.0, 80.0);
  void'(kap_dpi_if_add_gps(11, -1500.0, 77.7, 46.0, 1));
  bring_up();
  acq_table_all_gps();

  s = acq_default_settings();
  s.bin_count = 1;
  s.noncoh = 1;
  s.codes = 32'hFFFF_FFFF;
  acq_apply(s);
  acq_push_ok(tag[0], "request filling the queue");
  s.codes   = 32'h0000_0C00;
  s.options = 32'h3;
  acq_apply(s);
  acq_push_ok(tag[1], "first request waiting for room");
  acq_wait_done(tag[0], 2_000_000, "request filling the queue", done_time);
  acq_check_snapshot(acq_req[tag[0]], 0, -1, -1, "request filling the queue", ok);
  acq_poll = 10;
  acq_wait_status(ACQ_ST_WAIT_QUEUE, 1'b1, 50_000, "first request waiting for room");
  host.expect_reg(ACQ_STATUS, 32'h0020_0015, 32'h003F_073D, "queue full, B waiting for room");
  host.core_wait(500);

  // Nothing queued: the engine goes idle with the queue untouched and WAIT_QUEUE clear
  acq_abort_start("abort of B", abort_accept, status_at_ack);
  acq_abort_finish("abort of B", abort_accept, ACQ_ABORT_LIMIT, cycles_alone);
  acq_check_aborted(tag[1], 0, "abort of B");
  host.expect_reg(ACQ_STATUS, 32'h0020_0020, 32'h003F_073D, "B aborted, nothing queued");

  // C takes a new snapshot and waits for room; D waits behind it
  acq_poll  = 400;
  s.codes   = 32'h0000_0C00;
  s.options = 32'h1;
  acq_apply(s);
  acq_push_ok(tag[2], "second request waiting for room");
  s.codes     = 32'h0000_0400;
  s.options   = 32'h3;
  s.bin_start = acq_doppler_word(-1500.0);
  acq_apply(s);
  acq_push_ok(tag[3], "request after the abort");
  acq_wait_status(ACQ_ST_WAIT_QUEUE, 1'b1, 2_000_000, "second request waiting for room");
  host.core_wait(20_000);
  host.expect_reg(ACQ_STATUS, 32'h0020_0135, 32'h003F_073D,
                  "queue full, C waiting for room and D queued");
  host.expect_reg(ACQ_TAGS, {8'(tag[1]), 8'(tag[2]), 8'd0}, 32'h00FF_FF00, "C running");

  // With D queued, D starts at once on C's snapshot
  acq_poll = 10;
  acq_abort_start("abort of C", abort_accept, status_at_ack);
  acq_abort_finish("abort of C", abort_accept, ACQ_ABORT_LIMIT, cycles_queued);
  acq_check_aborted(tag[2], tag[3], "abort of C");
  acq_status(status);
  if (status[21:16] != 32)
    fail($sformatf("%0d results after the abort of C, 32 before", status[21:16]));

  // A's results come out in order, then D's alone
  acq_poll = 50;
  acq_take_results(32, 20_000, "full queue", results);
  foreach (results[k]) acq_check_result(results[k], tag[0], k, "full queue", out);
  acq_wait_done(tag[3], 400_000, "request after the abort", done_time);
  acq_status(status);
  if (status[ACQ_ST_ABORTED]) fail("ABORTED still set after D completed normally");
  acq_check_snapshot(acq_req[tag[2]], 0, -1, -1, "snapshot of C and D", ok);
  host.core_wait(2000);
  acq_status(status);
  while (status[21:16] != 0) begin
    acq_read_head(head);
    acq_pop();
    if (head[0][31:24] == tag[3] && from_d == 0) begin
      acq_check_result(head, tag[3], 10, "request after the abort", out);
      if (!out.detected) fail("request after the abort: PRN 11 at 46 dB-Hz not detected");
      from_d++;
    end else begin
      fail($sformatf(
           "unexpected result of request %0d entry %0d after the aborts of %0d and %0d",
           head[0][31:24],
           head[0][12:8],
           tag[1],
           tag[2]
           ));
    end
    acq_status(status);
  end
  if (from_d != 1)
    fail($sformatf("%0d results of the request after the abort, 1 expected", from_d));
  result_detail = $sformatf(
      ", ACQ_DONE %0d and %0d cycles after the aborts while waiting for room (limit %0d)",
      cycles_alone,
      cycles_queued,
      ACQ_ABORT_LIMIT
  );
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Abort of a request that waits for a valid ring while the sample clock is stopped.
// B waits behind it, starts at once on the still invalid ring and completes once the
// clock runs again.
task automatic test_acq_abort_ring_wait();
  acq_settings_t s;
  int tag[2];
  int unsigned status;
  int unsigned status_at_ack;
  int unsigned value;
  longint abort_accept;
  longint abort_cycles;
  longint done_time;
  bit ok;
  acq_words_t results[$];
  acq_outcome_t out;

  acq_setup(10.0, 100.0, 2.5, 2.0, 60.0);
  void'(kap_dpi_if_add_gps(11, -1500.0, 77.7, 46.0, 1));
  bring_up();
  acq_table_all_gps();

  s = acq_default_settings();
  s.bin_count = 3;
  s.bin_start = acq_doppler_word(-2000.0);
  s.noncoh = 1;
  s.codes = 32'h0000_0400;
  acq_apply(s);
  acq_push_ok(tag[0], "request waiting for the ring");
  acq_push_ok(tag[1], "request after the abort");

  // Two milliseconds of samples, then none
  host.core_wait(200_000);
  acq_sample_clock_stop();
  host.core_wait(3000);
  host.expect_reg(ACQ_STATUS, 32'h0000_0109, 32'h003F_073B,
                  "waiting for the ring with the sample clock stopped");
  host.read_reg(ACQ_RING_WAIT, value);
  if (value < 200_000) fail($sformatf("ACQ_RING_WAIT %0d after 200,000 cycles of waiting", value));

  acq_poll = 10;
  acq_abort_start("abort while waiting for the ring", abort_accept, status_at_ack);
  acq_abort_finish("abort while waiting for the ring", abort_accept, ACQ_ABORT_IDLE_LIMIT,
                   abort_cycles);
  acq_check_aborted(tag[0], tag[1], "abort while waiting for the ring");
  host.expect_reg(ACQ_STATUS, 32'h0000_0029, 32'h003F_073B,
                  "B waiting for the ring after the abort, no result");

  // B keeps waiting until the clock runs again, then completes on a new capture
  host.core_wait(5000);
  host.expect_reg(ACQ_STATUS, 32'h0000_0029, 32'h003F_073B, "B still waiting, clock stopped");
  acq_sample_clock_start();
  acq_poll = 400;
  acq_wait_done(tag[1], 2_000_000, "request after the abort", done_time);
  acq_status(status);
  if (status[ACQ_ST_ABORTED]) fail("ABORTED still set after B completed normally");
  acq_check_snapshot(acq_req[tag[1]], 0, abort_accept, done_time, "request after the abort", ok);
  acq_take_results(1, 100_000, "request after the abort", results);
  if (results.size() == 1) begin
    acq_check_result(results[0], tag[1], 10, "request after the abort", out);
    if (!out.detected) fail("request after the abort: PRN 11 at 46 dB-Hz not detected");
  end
  host.core_wait(2000);
  host.expect_reg(ACQ_STATUS, 0, 32'h003F_073D, "idle with an empty queue");
  result_detail = $sformatf(
      ", ACQ_DONE %0d cycles after the abort while waiting for the ring (limit %0d)",
      abort_cycles,
      ACQ_ABORT_IDLE_LIMIT
  );
  acq_finish();
endtask
// ----------------------------------------------------------------------------
// A data-bit flip inside the 10 ms window leaves the fine Doppler within its step
task automatic test_acq_bitflip_fine();
  acq_settings_t s;
  int tag;
  int sat;
  bit ok;
  longint sky;
  real doppler = 1180.0;
  real phase = 20.0 * 1023.0 - 5.0 * 1023.0;
  real true_hz;
  real error_hz;
  real model_error;
  int model_bin;
  int flips;
  acq_outcome_t outcomes[32];

  acq_setup(16.0, 160.0, 4.092, 2.0, 40.0);
  bring_up();
  acq_table_gps(0, 17);
  sky = kap_acq_dpi_flip_seed(longint'(seed), phase, 1023);
  if (sky < 0) fail("no synthesizer seed gives a data-bit flip");
  acq_new_sky(2.0, sky);
  sat = kap_dpi_if_add_gps(17, doppler, phase, 47.0, 1);
  #(latency_ps);
  s = acq_span(acq_default_settings(), 1500.0);
  if (s.if_word == acq_regs.if_word) s.if_word = s.if_word ^ 1;
  acq_run_checked(s, 0, "bit flip", 3_000_000, tag, outcomes, ok);

  true_hz = acq_true_doppler(doppler, s);
  error_hz = outcomes[0].doppler_hz - true_hz;
  model_bin = kap_acq_dpi_fine(0, int'(s.bin_start + outcomes[0].bin * s.bin_step), outcomes[0].tau,
                               kap_acq_dpi_snap_ef());
  flips = kap_acq_dpi_fine_flips();
  model_error =
      acq_word_hz(s.bin_start + outcomes[0].bin * s.bin_step + model_bin * ACQ_FINE_STEP) - true_hz;
  if (flips < 1) begin
    fail($sformatf(
         "the snapshot holds no data-bit flip (synthesizer sample %0d at T_s %0d)",
         kap_acq_dpi_snap_source(),
         acq_snap_ts
         ));
  end
  if (!outcomes[0].detected) fail("PRN 17 at 47 dB-Hz not detected");
  if (HAS_FINE_FREQ) begin
    if (!outcomes[0].fine) fail("the fine stage did not run");
    if (error_hz > ACQ_FINE_STEP_HZ || error_hz < -ACQ_FINE_STEP_HZ) begin
      fail($sformatf("fine Doppler %.2f Hz off the true %.2f Hz with a bit flip", error_hz, true_hz
           ));
    end
    if (model_error > ACQ_FINE_STEP_HZ || model_error < -ACQ_FINE_STEP_HZ) begin
      fail($sformatf("the model's own fine Doppler is %.2f Hz off", model_error));
    end
  end
  $display(
      "FIGURE bit flip: %0d phase reversals in the fine dumps, fine error %.2f Hz (step %.3f Hz), model %.2f Hz",
      flips, error_hz, ACQ_FINE_STEP_HZ, model_error);
  result_detail = $sformatf(", fine error %.2f Hz across a data-bit flip", error_hz);
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// The result queue fills; the sequencer waits and drops nothing
task automatic test_acq_result_queue_full();
  acq_settings_t s;
  int tag[2];
  int unsigned status;
  int unsigned cycles_before;
  int unsigned cycles_after;
  longint done_time;
  bit ok;
  bit pending;
  acq_words_t head;
  acq_words_t next;
  acq_words_t results[$];
  acq_outcome_t out;
  int taken = 0;

  acq_setup(10.0, 100.0, 0.5, 2.0, 60.0);
  void'(kap_dpi_if_add_gps(20, 2200.0, 999.1, 46.0, 1));
  bring_up();
  acq_table_all_gps();

  // The empty queue: every word reads 0 and a pop does nothing
  acq_pop();
  acq_read_head(head);
  foreach (head[k])
    if (head[k] != 0)
      fail($sformatf("result word %0d reads 0x%08x with the queue empty", k, head[k]));

  s = acq_default_settings();
  s.bin_count = 2;
  s.bin_start = acq_doppler_word(2000.0);
  s.noncoh = 1;
  s.codes = 32'hFFFF_FFFF;
  acq_apply(s);
  acq_push_ok(tag[0], "32 codes");
  s.codes   = 32'h0008_0013;
  s.options = 32'h3;
  acq_apply(s);
  acq_push_ok(tag[1], "4 more codes");
  acq_wait_done(tag[0], 2_000_000, "32 codes", done_time);
  acq_check_snapshot(acq_req[tag[0]], 0, -1, -1, "full queue", ok);

  // The second request waits for room, and its cycle count keeps running
  acq_wait_status(ACQ_ST_WAIT_QUEUE, 1'b1, 50_000, "waiting for room");
  host.read_reg(ACQ_CYCLES, cycles_before);
  host.core_wait(20_000);
  acq_status(status);
  host.read_reg(ACQ_CYCLES, cycles_after);
  if (status[21:16] != 32 || !status[ACQ_ST_WAIT_QUEUE] || !status[ACQ_ST_BUSY]) begin
    fail($sformatf("ACQ_STATUS 0x%08x while the queue is full", status));
  end
  if (cycles_after < cycles_before + 20_000) fail("ACQ_CYCLES stopped while waiting for room");

  // Pop one at a time; each pop makes room for one waiting result
  acq_irq_clear(ACQ_IRQ_BITS);
  acq_poll = 50;
  for (int n = 0; n < 36; n++) begin
    int entries[4] = '{0, 1, 4, 19};
    int entry = n < 32 ? n : entries[n-32];
    int want_tag = n < 32 ? tag[0] : tag[1];
    longint start = acq_core_cycles;
    forever begin
      acq_status(status);
      if (status[21:16] != 0) break;
      if (acq_core_cycles - start > 100_000) begin
        fail($sformatf("queue entry %0d never arrived", n));
        break;
      end
      host.core_wait(acq_poll);
    end
    acq_read_head(head);
    acq_pop();
    acq_check_result(head, want_tag, entry, $sformatf("queue entry %0d", n), out);
    taken++;

    // A read after a pop returns the new head
    if (n < 31) begin
      host.read_reg(ACQ_RES_W0, next[0]);
      if (next[0][12:8] != n + 1 || next[0][31:24] != tag[0]) begin
        fail($sformatf("W0 0x%08x after pop %0d, expected entry %0d", next[0], n, n + 1));
      end
    end
    if (n == 0) begin
      host.core_wait(20);
      acq_irq_pending(IRQ_ACQ_RESULT, pending);
      if (!pending) fail("ACQ_RESULT not raised by the push into the freed room");
    end
  end
  acq_wait_done(tag[1], 100_000, "4 more codes", done_time);
  acq_status(status);
  if (status[21:16] != 0)
    fail($sformatf("%0d results left after all 36 were taken", status[21:16]));
  acq_pop();
  acq_read_head(head);
  if (head[0] != 0) fail("pop of an empty queue changed it");
  result_detail = $sformatf(", %0d results taken in order through a full queue", taken);
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Push limits and the four-deep request queue
task automatic test_acq_request_queue_full();
  acq_settings_t s;
  acq_settings_t bad;
  int tag[5];
  int unsigned status;
  longint done_time;
  bit ok;
  acq_words_t results[$];
  acq_outcome_t out;

  acq_setup(10.0, 100.0, 0.5, 2.0, 60.0);
  void'(kap_dpi_if_add_gps(5, -600.0, 400.0, 48.0, 1));
  bring_up();
  acq_table_all_gps();
  s = acq_default_settings();
  s.bin_count = 3;
  s.bin_start = acq_doppler_word(-1500.0);
  s.noncoh = 1;
  s.codes = 32'h0000_0010;

  // Settings a push refuses
  bad = s;
  bad.codes = 0;
  acq_apply(bad);
  acq_push_refused("ACQ_CODES 0");
  bad = s;
  bad.bin_count = 0;
  acq_apply(bad);
  acq_push_refused("ACQ_BIN_COUNT 0");
  bad.bin_count = 33;
  acq_apply(bad);
  acq_push_refused("ACQ_BIN_COUNT 33");
  bad = s;
  bad.noncoh = 0;
  acq_apply(bad);
  acq_push_refused("ACQ_NONCOH 0");
  bad.noncoh = 11;
  acq_apply(bad);
  acq_push_refused("ACQ_NONCOH 11");
  bad = s;
  bad.rate = 32'h03FF_FFFF;
  acq_apply(bad);
  acq_push_refused("ACQ_RATE below 0x04000000");
  host.expect_reg(ACQ_STATUS, 0, 32'h0000_0701, "nothing queued by refused pushes");

  // One running (waiting for the ring) and four queued; the fifth is refused. The
  // queued ones take settings at the limits and reuse one snapshot.
  acq_apply(s);
  acq_push_ok(tag[0], "running request");
  for (int k = 1; k < 5; k++) begin
    s.options = 32'h3;
    s.codes = 32'h1 << (k + 4);
    s.bin_count = k == 1 ? 32 : 3;
    s.bin_start = acq_doppler_word(k == 1 ? -8000.0 : -1500.0);
    s.noncoh = k == 2 ? 10 : 1;
    acq_apply(s);
    acq_push_ok(tag[k], $sformatf("queued request %0d", k));
  end
  host.expect_reg(ACQ_STATUS, 32'h0000_0409, 32'h0000_0709,
                  "four requests waiting beside one waiting for the ring");
  acq_push_refused("push to a full request queue");

  // Register writes now change no queued request
  bad = acq_default_settings();
  bad.bin_count = 7;
  bad.noncoh = 2;
  bad.codes = 32'hFFFF_FFFF;
  bad.threshold = 32'hFFFF;
  bad.if_word = s.if_word;
  bad.rate = s.rate;
  bad.shift = s.shift;
  acq_apply(bad);

  acq_wait_done(tag[0], 2_000_000, "running request", done_time);
  acq_check_snapshot(acq_req[tag[0]], 0, -1, -1, "request queue", ok);
  for (int k = 1; k < 5; k++)
    acq_wait_done(tag[k], 2_000_000, $sformatf("queued request %0d", k), done_time);
  host.expect_reg(ACQ_SNAP_TS_LO, acq_snap_ts[31:0], 32'hFFFF_FFFF,
                  "queued requests reused the snapshot");
  acq_take_results(5, 100_000, "request queue", results);
  if (results.size() == 5) begin
    for (int k = 0; k < 5; k++)
    acq_check_result(results[k], tag[k], k + 4, $sformatf("request %0d", k), out);
  end
  result_detail = ", six refused pushes, four queued requests with captured settings";
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Code table entries in use by a running or queued request refuse writes
task automatic test_acq_code_table_in_use();
  acq_settings_t s;
  int tag[2];
  int resp;
  int unsigned value;
  longint done_time;
  bit ok;
  acq_words_t results[$];
  acq_outcome_t out;

  acq_setup(10.0, 100.0, 0.5, 2.0, 40.0);
  void'(kap_dpi_if_add_gps(2, 300.0, 4.5, 48.0, 1));
  bring_up();
  acq_table_all_gps();
  if (HAS_GLONASS) acq_table_glonass(12);

  s = acq_default_settings();
  s.bin_count = 3;
  s.bin_start = acq_doppler_word(-500.0);
  s.noncoh = 1;
  s.codes = 32'h0000_0003;
  acq_apply(s);
  acq_push_ok(tag[0], "running request");
  s.codes   = 32'h0000_1020;
  s.options = 32'h3;
  acq_apply(s);
  acq_push_ok(tag[1], "queued request");

  // Entries 0 and 1 (running), 5 and 12 (queued) refuse every register; 7 takes writes
  foreach (tag[r]) begin
    int entries[2];
    if (r == 0) entries = '{0, 1};
    else entries = '{5, 12};
    foreach (entries[k]) begin
      for (int reg_index = 0; reg_index < 4; reg_index++) begin
        int unsigned address = ACQ_TBL + 16 * entries[k] + 4 * reg_index;
        host.axi_write(address, reg_index == 0 ? 32'h0 : 32'h0123_0321, 4'hF, resp);
        if (resp != RESP_SLVERR)
          fail($sformatf("write to entry %0d in use got %0d", entries[k], resp));
        host.expect_reg(address, acq_table_word[entries[k]][reg_index], 32'hFFFF_FFFF,
                        "entry in use unchanged");
      end
    end
  end
  acq_table_gps(7, 31);
  host.expect_reg(ACQ_TBL + 16 * 7 + 12, acq_table_word[7][3], 32'hFFFF_FFFF, "free entry written");
  if (!HAS_GLONASS) begin
    host.axi_write(ACQ_TBL + 16 * 7, 32'h1, 4'hF, resp);
    if (resp != RESP_SLVERR) fail("mode 1 accepted in a build without GLONASS");
    host.expect_reg(ACQ_TBL + 16 * 7, 0, 32'hFFFF_FFFF, "mode unchanged after a refused write");
  end

  acq_wait_done(tag[0], 2_000_000, "running request", done_time);
  acq_check_snapshot(acq_req[tag[0]], 0, -1, -1, "code table", ok);

  // Entries of the finished request are free again; the queued one's are not
  acq_table_gps(0, 2);
  host.axi_write(ACQ_TBL + 16 * 5 + 4, 32'h0, 4'hF, resp);
  host.read_reg(ACQ_TAGS, value);
  if (value[15:8] == tag[1] && resp != RESP_SLVERR)
    fail("entry 5 of the running request took a write");

  acq_wait_done(tag[1], 400_000, "queued request", done_time);
  acq_take_results(4, 100_000, "code table", results);
  if (results.size() == 4) begin
    kap_acq_dpi_table(0, int'(kap_dpi_gps_word(1, CODE_MODE)), int'(kap_dpi_gps_word(1, CODE_POLY)),
                      int'(kap_dpi_gps_word(1, CODE_INIT)), int'(kap_dpi_gps_word(1, CODE_MASK)));
    acq_check_result(results[0], tag[0], 0, "entry 0", out);
    acq_check_result(results[1], tag[0], 1, "entry 1", out);
    if (!out.detected) fail("PRN 2 at 48 dB-Hz not detected");
    acq_check_result(results[2], tag[1], 5, "entry 5", out);
    acq_check_result(results[3], tag[1], 12, "entry 12", out);
  end
  result_detail = ", writes to entries in use refused";
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// A search beside 64 tracking channels at 32 MSPS. The tracking scoreboard holds every
// dump to the tracking model, which knows nothing of the search, so the dumps match a
// run without it bit for bit.
task automatic test_acq_with_tracking();
  acq_settings_t s;
  int sats[$];
  int tag;
  int unsigned drops;
  longint push_time;
  longint done_time;
  bit ok;
  acq_words_t results[$];
  acq_outcome_t out;

  acq_setup(32.0, 400.0, 6.0, 2.0, 30.0);
  for (int prn = 1; prn <= 10; prn++) begin
    sats.push_back(kap_dpi_if_add_gps(prn, -4000.0 + 800.0 * prn, 37.0 * prn, 42.0 + prn % 8, 1));
  end
  if (HAS_GLONASS) sats.push_back(kap_dpi_if_add_glonass(2000.0, 123.5, 46.0, 1));
  bring_up();
  host.write_reg(REG_IRQ_ENABLE, 32'h0000_0001);
  acq_table_gps(0, 4);
  acq_table_gps(1, 27);
  s = acq_span(acq_default_settings(), 1000.0);
  s.codes = 32'h3;
  s.noncoh = 2;
  acq_apply(s);

  for (int ch = 0; ch < CHANNELS; ch++)
    host.start_on_sat(ch, sats[ch%sats.size()], host.now_count() + 3000);
  acq_push_ok(tag, "search beside tracking");
  push_time = acq_push_time;
  acq_poll  = 2000;
  acq_wait_done(tag, 8_000_000, "search beside tracking", done_time);
  acq_check_snapshot(acq_req[tag], 0, push_time, push_time + 6 * core_half,
                     "search beside tracking", ok);
  acq_take_results(2, 100_000, "search beside tracking", results);
  if (results.size() == 2) begin
    acq_check_result(results[0], tag, 0, "PRN 4", out);
    if (!out.detected) fail("PRN 4 at 46 dB-Hz not detected beside tracking");
    acq_check_result(results[1], tag, 1, "PRN 27", out);
  end
  host.wait_samples(32000);
  host.read_reg(REG_SAMPLE_DROPS, drops);
  if (drops != 0)
    fail($sformatf("%0d blocks dropped with a search beside %0d channels", drops, CHANNELS));
  result_detail = $sformatf(", search beside %0d channels at 32 MSPS", CHANNELS);
  acq_finish();
endtask

// Loop parameters: the typical set of the specification's Loops section for GPS at
// 16 MSPS, each shift one higher for every halving of the samples per code period
function automatic longint unsigned acq_loop_word(input real samples_per_epoch, input bit glonass);
  longint unsigned w = 0;
  int offset = 0;
  real ratio = 16000.0 / samples_per_epoch;
  while (ratio >= 1.414) begin
    ratio = ratio / 2.0;
    offset++;
  end
  w[4:0]   = 5'(15 + offset);
  w[9:5]   = 5'(8 + offset);
  w[14:10] = 5'(10 + offset);
  w[18:15] = 4'(7 + offset);
  w[21:19] = 3'd5;
  w[25:22] = 4'd13;
  w[29:26] = 4'd10;
  w[31:30] = 2'd2;
  w[47:32] = glonass ? 16'd21406 : 16'd43577;
  w[53:48] = 6'd30;
  w[58:55] = 4'd8;
  return w;
endfunction

// ----------------------------------------------------------------------------
// A detected result handed to an idle channel with a start with handoff. GLONASS
// where the build has it, else GPS, at 10 MSPS, the lowest specified rate, because
// the loops need a few hundred epochs.
task automatic test_acq_handoff();
  acq_settings_t s;
  bit glonass = HAS_GLONASS != 0;
  int sat;
  int tag;
  int length;
  longint push_time;
  longint done_time;
  longint t_start;
  longint lock_limit;
  bit ok;
  acq_words_t results[$];
  acq_outcome_t out;
  acq_words_t w;
  int unsigned carr_if;
  int unsigned dopp;
  int unsigned rate;
  int unsigned ratio;
  int unsigned inc;
  real handoff_chips;
  real true_chips;
  real chip_error;
  real prompt = 0.0;
  real noise = 0.0;
  real lock_ms;
  int dumps = 0;
  int carr_lock_at = -1;
  int code_lock_at = -1;

  acq_setup(10.0, 100.0, 2.5, 2.0, 1.0);
  if (!$value$plusargs("ACQ_LOCK_MS=%f", lock_ms)) lock_ms = 300.0;
  time_limit_ps = longint'((lock_ms + 60.0) * 1.0e9);
  if (glonass) sat = kap_dpi_if_add_glonass(2345.0, 300.3, 47.0, 1);
  else sat = kap_dpi_if_add_gps(9, 2345.0, 600.6, 47.0, 1);
  length = glonass ? SINGLE_LEN : GOLD_LEN;
  bring_up();
  if (glonass) acq_table_glonass(0);
  else acq_table_gps(0, 9);
  s = acq_span(acq_default_settings(), 3000.0);
  s.noncoh = 2;
  acq_apply(s);
  acq_push_ok(tag, "search");
  push_time = acq_push_time;
  acq_wait_done(tag, 3_000_000, "search", done_time);
  acq_check_snapshot(acq_req[tag], 0, push_time, push_time + 6 * core_half, "search", ok);
  acq_take_results(1, 100_000, "search", results);
  if (results.size() != 1) begin
    acq_finish();
    return;
  end
  w = results[0];
  acq_check_result(w, tag, 0, "search", out);
  if (!out.detected) fail("the satellite at 47 dB-Hz was not detected");

  // The Doppler in Hz goes to the channel as a word at the tracking sample rate
  carr_if = kap_dpi_if_word(sat, WORD_IF);
  dopp = acq_word(out.doppler_hz / acq_fs);
  rate = kap_dpi_if_word(sat, WORD_RATE);
  ratio = kap_dpi_if_word(sat, WORD_RATIO);
  inc = kap_dpi_derived_inc(rate, dopp, ratio);
  host.stage_sat_code(sat);
  host.stage_words(carr_if, dopp, rate, ratio);
  host.stage_phase(0, 0, 1'b0);
  host.stage_loop(acq_loop_word(acq_fs / 1000.0, glonass));
  host.write_reg(REG_STG_HO_CHIP, w[2][25:16]);
  host.write_reg(REG_STG_HO_FRAC, w[3]);
  host.write_reg(REG_STG_HO_TS_LO, w[1]);
  host.write_reg(REG_STG_HO_TS_HI, w[2][15:0]);
  host.write_reg(REG_STG_HO_ERA, w[0][7:4]);
  t_start = host.now_count() + 4000;
  host.stage_t_start(t_start);
  host.commit_expect(0, KIND_START_HO, RESP_OKAY, "start with handoff");

  // Code phase the channel starts with against the synthesizer's own
  handoff_chips = out.chips + real'(t_start - acq_snap_ts) * real'(inc) / 4294967296.0;
  handoff_chips = handoff_chips - length * $floor(handoff_chips / length);
  begin
    int unsigned chip;
    int unsigned frac;
    kap_dpi_if_phase(sat, kap_acq_dpi_snap_source() + (t_start - acq_snap_ts), chip, frac);
    true_chips = real'(chip) + real'(frac) / 4294967296.0;
  end
  chip_error = acq_chip_error(handoff_chips, true_chips, length);

  // The first full dumps show the code aligned; the loops then lock
  lock_limit = t_start + longint'(lock_ms * 1.0e-3 * acq_fs);
  while (host.now_count() < lock_limit && (carr_lock_at < 0 || code_lock_at < 0)) begin
    int n = 0;
    host.wait_samples(longint'(acq_fs / 100.0));
    foreach (records[k]) begin
      rec_view_t v = view(records[k]);
      if (v.ch != 0) continue;
      if (v.carr_lock && carr_lock_at < 0) carr_lock_at = n;
      if (v.code_lock && code_lock_at < 0) code_lock_at = n;
      n++;
    end
  end
  foreach (records[k]) begin
    if (rec_channel(records[k][0]) != 0 || records[k][0][48] || dumps >= 10) continue;
    prompt += real'($signed(records[k][4][23:0])) ** 2 + real'($signed(records[k][4][47:24])) ** 2;
    noise += real'($signed(records[k][7][23:0])) ** 2 + real'($signed(records[k][7][47:24])) ** 2;
    dumps++;
  end
  if (dumps < 10) fail($sformatf("only %0d full dumps after the handoff", dumps));
  $display(
      "FIGURE handoff: code phase %.3f chips from the true one at T_start; prompt power %.1f dB over the noise correlator in the first %0d full dumps",
      chip_error, 10.0 * $log10(prompt / (noise > 0.0 ? noise : 1.0)), dumps);
  $display("FIGURE handoff: carrier lock at dump %0d, code lock at dump %0d (limit %.0f ms)",
           carr_lock_at, code_lock_at, lock_ms);
  if (prompt < 4.0 * noise) fail("the first dumps after the handoff show no aligned code");
  if (chip_error > 1.0 || chip_error < -1.0)
    fail($sformatf("handed-off code phase %.3f chips off", chip_error));
  if (carr_lock_at < 0 || code_lock_at < 0)
    fail($sformatf("no carrier and code lock within %.0f ms", lock_ms));
  result_detail = $sformatf(
      ", handoff %.3f chips off, carrier lock at dump %0d, code lock at dump %0d",
      chip_error,
      carr_lock_at,
      code_lock_at
  );
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Handshakes at the bus ports. They are sampled halfway through the low phase, after the
// host has driven at the falling edge and before the registered readies change, so that
// neither races the sample. A handshake seen there completes at the next rising edge.
int acq_aw_handshakes;
int acq_w_handshakes;
int acq_ar_handshakes;
longint acq_aw_cycle;
longint acq_w_cycle;
longint acq_ar_cycle;

always begin
  @(negedge clk_core);
  #(core_half / 2);
  if (bus.awvalid && bus.awready) begin
    acq_aw_handshakes++;
    acq_aw_cycle = acq_core_cycles;
  end
  if (bus.wvalid && bus.wready) begin
    acq_w_handshakes++;
    acq_w_cycle = acq_core_cycles;
  end
  if (bus.arvalid && bus.arready) begin
    acq_ar_handshakes++;
    acq_ar_cycle = acq_core_cycles;
  end
end

// ----------------------------------------------------------------------------
// Writes to the read-only acquisition registers are answered OKAY and change nothing,
// right after reset and again with a result at the head and published sums
localparam int unsigned ACQ_PROBE_WORD = 32'h1234_5678;

function automatic void acq_read_only_list(ref int unsigned list[$]);
  list.delete();
  for (int unsigned a = ACQ_STATUS; a <= ACQ_SNAP_INFO; a += 4) list.push_back(a);
  for (int k = 0; k < 8; k++) list.push_back(ACQ_RES_W0 + 4 * k);
  list.push_back(ACQ_CORR_INFO);
endfunction

// RING_VALID may rise at any time while the front end fills the ring
function automatic int unsigned acq_read_only_mask(input int unsigned address);
  return address == ACQ_STATUS ? 32'hFFFF_FFFD : 32'hFFFF_FFFF;
endfunction

task automatic acq_read_settings(output int unsigned values[10]);
  for (int k = 0; k < 10; k++) host.read_reg(ACQ_IF + 4 * k, values[k]);
endtask

// A write to ACQ_CORR_DATA moves neither the index nor the sums. With valid sums a
// read returns S[index] and moves the index on.
task automatic acq_write_corr_data(input string what, input int unsigned address,
                                   input bit valid, input int unsigned index,
                                   input int unsigned want);
  int unsigned first;
  int unsigned again;
  int resp;

  host.write_reg(ACQ_CORR_INDEX, index);
  host.read_reg(ACQ_CORR_DATA, first);
  host.write_reg(ACQ_CORR_INDEX, index);
  host.axi_write(address, ~first, 4'hF, resp);
  if (resp != RESP_OKAY) begin
    fail($sformatf(
         "%s: write of 0x%08x to ACQ_CORR_DATA at 0x%04x got response %0d, expected OKAY",
         what,
         ~first,
         address,
         resp
         ));
  end
  host.expect_reg(ACQ_CORR_INDEX, index, 32'hFFFF_FFFF, {
                  what, ": ACQ_CORR_INDEX after a write to ACQ_CORR_DATA"});
  host.read_reg(ACQ_CORR_DATA, again);
  if (again != first || again != want) begin
    fail($sformatf(
         "%s: ACQ_CORR_DATA at index %0d read 0x%08x before a write and 0x%08x after it, expected 0x%08x",
         what,
         index,
         first,
         again,
         want
         ));
  end
  if (valid) begin
    host.expect_reg(ACQ_CORR_INDEX, (index + 1) % 2048, 32'hFFFF_FFFF, {
                    what, ": ACQ_CORR_INDEX after a read of ACQ_CORR_DATA"});
  end
endtask

task automatic acq_read_only_pass(input string what, input bit valid, input int unsigned index,
                                  input int unsigned want);
  int unsigned ro[$];
  int unsigned held[$];
  int unsigned settings_before[10];
  int unsigned settings_after[10];
  int unsigned value;
  int resp;
  int unsigned wo[4] = '{ACQ_PUSH, ACQ_ABORT, ACQ_SAT_CLEAR, ACQ_RES_POP};
  int unsigned unmapped[13] = '{
      32'h3028,
      32'h303C,
      32'h304C,
      32'h3078,
      32'h307C,
      32'h30A4,
      32'h30AC,
      32'h30BC,
      32'h30C0,
      32'h31FC,
      32'h3400,
      32'h3800,
      32'h3FFC
  };

  acq_read_only_list(ro);
  foreach (ro[k]) begin
    host.read_reg(ro[k], value);
    held.push_back(value);
    if (!valid && (value & acq_read_only_mask(ro[k])) != 0)
      fail($sformatf("%s: read-only 0x%04x reads 0x%08x, expected 0", what, ro[k], value));
  end
  acq_read_settings(settings_before);

  // Every bit of each register is written inverted
  foreach (ro[k]) begin
    host.axi_write(ro[k], ~held[k], 4'hF, resp);
    if (resp != RESP_OKAY) begin
      fail($sformatf(
           "%s: write of 0x%08x to read-only 0x%04x got response %0d, expected OKAY",
           what,
           ~held[k],
           ro[k],
           resp
           ));
    end
    host.read_reg(ro[k], value);
    if (((value ^ held[k]) & acq_read_only_mask(ro[k])) != 0) begin
      fail($sformatf(
           "%s: read-only 0x%04x read 0x%08x before a write and 0x%08x after it",
           what,
           ro[k],
           held[k],
           value
           ));
    end
  end
  acq_write_corr_data(what, ACQ_CORR_DATA, valid, index, want);
  acq_write_corr_data({what, ", address bits [1:0] set"}, ACQ_CORR_DATA | 3, valid, index, want);

  foreach (wo[k]) host.expect_reg(wo[k], 0, 32'hFFFF_FFFF, {what, ": write-only register reads 0"});
  foreach (unmapped[k]) begin
    host.axi_read(unmapped[k], value, resp);
    if (resp != RESP_SLVERR || value != 0) begin
      fail($sformatf(
           "%s: read of unmapped 0x%04x got response %0d and 0x%08x, expected SLVERR and 0",
           what,
           unmapped[k],
           resp,
           value
           ));
    end
    host.axi_write(unmapped[k], ACQ_PROBE_WORD, 4'hF, resp);
    if (resp != RESP_SLVERR) begin
      fail($sformatf(
           "%s: write to unmapped 0x%04x got response %0d, expected SLVERR", what, unmapped[k], resp
           ));
    end
  end

  // Nothing moved, neither the registers written nor the settings
  foreach (ro[k]) begin
    host.read_reg(ro[k], value);
    if (((value ^ held[k]) & acq_read_only_mask(ro[k])) != 0) begin
      fail($sformatf(
           "%s: read-only 0x%04x read 0x%08x before the writes and 0x%08x after them",
           what,
           ro[k],
           held[k],
           value
           ));
    end
  end
  acq_read_settings(settings_after);
  foreach (settings_before[k]) begin
    if (settings_after[k] != settings_before[k]) begin
      fail($sformatf(
           "%s: setting 0x%04x changed from 0x%08x to 0x%08x",
           what,
           ACQ_IF + 4 * k,
           settings_before[k],
           settings_after[k]
           ));
    end
  end
endtask

task automatic test_acq_read_only_writes();
  acq_settings_t s;
  int tag;
  int resp;
  bit ok;
  longint push_time;
  longint done_time;
  int unsigned info;
  acq_words_t head;
  acq_words_t results[$];
  acq_outcome_t out;

  acq_setup(10.0, 100.0, 0.5, 2.0, 40.0);
  void'(kap_dpi_if_add_gps(11, 800.0, 321.7, 48.0, 1));
  bring_up();

  // The first access after reset
  host.axi_write(ACQ_CORR_DATA, ACQ_PROBE_WORD, 4'hF, resp);
  if (resp != RESP_OKAY) begin
    fail($sformatf(
         "after reset: write of 0x%08x to ACQ_CORR_DATA got response %0d, expected OKAY",
         ACQ_PROBE_WORD,
         resp
         ));
  end
  host.expect_reg(ACQ_CORR_INDEX, 0, 32'hFFFF_FFFF,
                  "after reset: ACQ_CORR_INDEX after a write to ACQ_CORR_DATA");
  host.expect_reg(ACQ_CORR_DATA, 0, 32'hFFFF_FFFF,
                  "after reset: ACQ_CORR_DATA after a write, with no published sums");
  acq_read_only_pass("after reset", 1'b0, 37, 0);

  // One code leaves a result at the head and publishes the sums of its best bin
  acq_table_gps(0, 11);
  s = acq_default_settings();
  s.bin_count = 2;
  s.bin_start = acq_doppler_word(500.0);
  s.noncoh = 1;
  acq_apply(s);
  acq_push_ok(tag, "one code");
  push_time = acq_push_time;
  acq_wait_done(tag, 2_000_000, "one code", done_time);
  acq_check_snapshot(acq_req[tag], 0, push_time, push_time + 6 * core_half, "one code", ok);
  acq_read_head(head);
  host.read_reg(ACQ_CORR_INFO, info);
  if (!head[0][0] || !info[0]) begin
    fail($sformatf(
         "one code: no result (W0 0x%08x) or no published sums (ACQ_CORR_INFO 0x%08x)",
         head[0],
         info
         ));
  end

  // The published sum at the peak index is the result's PEAK
  acq_read_only_pass("with a result", 1'b1, head[7][10:0], head[5]);
  acq_take_results(1, 100_000, "one code", results);
  if (results.size() == 1) begin
    foreach (head[k]) begin
      if (results[0][k] != head[k]) begin
        fail($sformatf(
             "result word %0d read 0x%08x before the writes and 0x%08x after them",
             k,
             head[k],
             results[0][k]
             ));
      end
    end
    acq_check_result(results[0], tag, 0, "one code", out);
  end
  acq_expect_queue_empty("one code");
  result_detail = ", writes to read-only registers answered OKAY and ignored";
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// A read accepted in the same cycle as a write of that register returns the value
// before the write. The handshakes at the ports must show all three accepted together.
task automatic acq_read_with_write(input int unsigned address, input int unsigned old_value,
                                   input int unsigned new_value, input int unsigned mask,
                                   input string what);
  int aw_before = acq_aw_handshakes;
  int w_before = acq_w_handshakes;
  int ar_before = acq_ar_handshakes;
  int write_resp;
  int read_resp;
  int unsigned seen;

  fork
    host.axi_write(address, new_value, 4'hF, write_resp);
    host.axi_read(address, seen, read_resp);
  join
  if (acq_aw_handshakes != aw_before + 1 || acq_w_handshakes != w_before + 1 ||
      acq_ar_handshakes != ar_before + 1) begin
    fail($sformatf(
         "%s: %0d AW, %0d W and %0d AR handshakes for one write and one read",
         what,
         acq_aw_handshakes - aw_before,
         acq_w_handshakes - w_before,
         acq_ar_handshakes - ar_before
         ));
  end else if (acq_aw_cycle != acq_ar_cycle || acq_w_cycle != acq_ar_cycle) begin
    fail($sformatf(
         "%s: AW accepted in cycle %0d, W in %0d and AR in %0d, not together",
         what,
         acq_aw_cycle,
         acq_w_cycle,
         acq_ar_cycle
         ));
  end
  if (write_resp != RESP_OKAY || read_resp != RESP_OKAY) begin
    fail($sformatf("%s: write got response %0d, read %0d", what, write_resp, read_resp));
  end
  if (seen != (old_value & mask)) begin
    fail($sformatf(
         "%s: read accepted with the write of 0x%08x to 0x%04x returned 0x%08x, expected the old value 0x%08x",
         what,
         new_value,
         address,
         seen,
         old_value & mask
         ));
  end
  host.expect_reg(address, new_value & mask, 32'hFFFF_FFFF, {what, ": read-back after the write"});
endtask

task automatic test_acq_read_during_write();
  int unsigned table_init = ACQ_TBL + 16 * 3 + 8;
  int unsigned imf_zero = 32'h4014;

  acq_setup(10.0, 100.0, 0.5, 2.0, 5.0);
  bring_up();

  // Acquisition registers from their reset values, then from the value just written
  acq_read_with_write(ACQ_IF, 0, 32'h0001_3001, 32'hFFFF_FFFF, "ACQ_IF");
  acq_read_with_write(ACQ_IF, 32'h0001_3001, 32'hFEDC_BA98, 32'hFFFF_FFFF, "ACQ_IF again");
  acq_read_with_write(ACQ_BIN_START, ACQ_BIN_START_RESET, 32'h0012_3456, 32'hFFFF_FFFF,
                      "ACQ_BIN_START");
  acq_read_with_write(ACQ_BIN_START, 32'h0012_3456, 32'hFFF0_0000, 32'hFFFF_FFFF,
                      "ACQ_BIN_START again");
  acq_read_with_write(ACQ_CODES, 0, 32'h8000_0101, 32'hFFFF_FFFF, "ACQ_CODES");
  acq_read_with_write(ACQ_CODES, 32'h8000_0101, 32'h0000_0006, 32'hFFFF_FFFF, "ACQ_CODES again");
  acq_read_with_write(table_init, 0, 32'h0155_02AA, 32'h03FF_03FF, "ACQ_TBL_INIT[3]");
  acq_read_with_write(table_init, 32'h0155_02AA, 32'h02AA_0155, 32'h03FF_03FF,
                      "ACQ_TBL_INIT[3] again");

  // One register of each other range
  acq_read_with_write(REG_STG_CODE_FRAC, 0, 32'h89AB_CDEF, 32'hFFFF_FFFF, "STG_CODE_FRAC");
  acq_read_with_write(REG_STG_CODE_FRAC, 32'h89AB_CDEF, 32'h1357_9BDF, 32'hFFFF_FFFF,
                      "STG_CODE_FRAC again");
  acq_read_with_write(REG_LATCH_T_LO, 0, 32'h0246_8ACE, 32'hFFFF_FFFF, "LATCH_T_LO");
  acq_read_with_write(REG_IRQ_ENABLE, 0, 32'h0000_2A55, 32'h0000_3FFF, "IRQ_ENABLE");
  acq_read_with_write(REG_IRQ_ENABLE, 32'h0000_2A55, 0, 32'h0000_3FFF, "IRQ_ENABLE again");
  acq_read_with_write(imf_zero, 32'h0000_4000, 32'h1234_2345, 32'hFFFF_FFFF, "IMF_N1_Z");
  acq_read_with_write(imf_zero, 32'h1234_2345, 32'h0000_4000, 32'hFFFF_FFFF, "IMF_N1_Z again");

  result_detail = ", 15 reads accepted with a write of the same register";
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// A snapshot without energy has every sum at 0, so PEAK and SECOND are 0, no code is
// detected and the fine stage does not run. With every sum tied, the best bin is bin 0
// and the peak index 0. Every field is held to the model as well.
task automatic acq_check_silent(input acq_settings_t s, input int tag, input string what);
  acq_words_t results[$];
  acq_outcome_t out;
  int entry = 0;
  int last_entry = -1;
  int count = acq_count_bits(s.codes);
  int model_bin;
  int model_tau;
  int model_peak;
  int model_second;
  int want_detected;
  int unsigned info;
  int unsigned sum;
  int nonzero = 0;

  if (kap_acq_dpi_snap_power() != 0) begin
    fail($sformatf(
         "%s: the stimulus gives the model a snapshot power of %0d, not 0",
         what,
         kap_acq_dpi_snap_power()
         ));
  end
  acq_take_results(count, 200_000, what, results);
  foreach (results[k]) begin
    acq_words_t w = results[k];
    string label;
    while (entry < 32 && !s.codes[entry]) entry++;
    label = $sformatf("%s, entry %0d", what, entry);
    acq_check_result(w, tag, entry, what, out);

    // The model's search of this entry is the last one run
    model_bin = kap_acq_dpi_search_best_bin();
    model_tau = kap_acq_dpi_search_tau(model_bin);
    model_peak = int'(kap_acq_dpi_search_peak(model_bin));
    model_second = int'(kap_acq_dpi_search_second(model_bin));
    want_detected = kap_acq_dpi_detect(model_peak, model_second, int'(s.threshold));
    if (w[0][1] != want_detected || w[0][2] != (want_detected && HAS_FINE_FREQ && s.options[0]) ||
        w[5] != model_peak || w[6] != model_second) begin
      fail($sformatf(
           "%s: DETECTED %0d, FINE %0d, PEAK %0d, SECOND %0d, model %0d, %0d, %0d, %0d",
           label,
           w[0][1],
           w[0][2],
           w[5],
           w[6],
           want_detected,
           want_detected && HAS_FINE_FREQ && s.options[0],
           model_peak,
           model_second
           ));
    end
    if (w[0][20:16] != model_bin || w[7][10:0] != model_tau || w[7][23:16] != 0 ||
        w[4] != s.bin_start + model_bin * s.bin_step) begin
      fail($sformatf(
           "%s: bin %0d, index %0d, fine bin %0d, Doppler word 0x%08x, model bin %0d, index %0d, fine bin 0, word 0x%08x",
           label,
           w[0][20:16],
           w[7][10:0],
           $signed(w[7][23:16]),
           w[4],
           model_bin,
           model_tau,
           s.bin_start + model_bin * s.bin_step
           ));
    end
    last_entry = entry;
    entry++;
  end
  if (results.size() != count) return;

  // The published sums of the last code are all 0
  host.read_reg(ACQ_CORR_INFO, info);
  if (!info[0] || info[12:8] != last_entry[4:0] || info[31:24] != tag[7:0]) begin
    fail($sformatf(
         "%s: ACQ_CORR_INFO 0x%08x does not name entry %0d of request %0d",
         what,
         info,
         last_entry,
         tag
         ));
  end
  host.write_reg(ACQ_CORR_INDEX, 0);
  for (int t = 0; t < 2048; t++) begin
    host.read_reg(ACQ_CORR_DATA, sum);
    if (sum != 0) nonzero++;
  end
  if (nonzero != 0) fail($sformatf("%s: %0d of the 2,048 published sums are not 0", what, nonzero));
endtask

task automatic acq_run_silent(input acq_settings_t s, input string what);
  int tag;
  bit ok;
  longint push_time;
  longint done_time;

  acq_apply(s);
  acq_push_ok(tag, what);
  push_time = acq_push_time;
  acq_wait_done(tag, 2_000_000, what, done_time);
  acq_check_snapshot(acq_req[tag], 0, push_time, push_time + 6 * core_half, what, ok);
  if (ok) acq_check_silent(s, tag, what);
endtask

// No noise and no satellite, so every sample is (0, 0)
task automatic test_acq_zero_snapshot();
  acq_settings_t s;

  acq_setup(10.0, 100.0, 0.5, 0.0, 40.0);
  bring_up();
  for (int e = 0; e < 4; e++) acq_table_gps(e, 5 * e + 2);
  s = acq_default_settings();
  s.codes = 32'h0000_000F;
  s.bin_count = 2;
  s.bin_start = acq_doppler_word(-500.0);
  s.noncoh = 1;
  s.threshold = ACQ_THRESHOLD_RESET;
  s.options = 32'h1;
  acq_run_silent(s, "zero input");
  result_detail = ", four codes of a snapshot without energy, none detected";
  acq_finish();
endtask

// Ordinary noise and a satellite, with an output shift so large that every resampled
// sample rounds to 0
task automatic test_acq_fe_shift_13();
  acq_settings_t s;

  acq_setup(10.0, 100.0, 0.5, 2.0, 40.0);
  void'(kap_dpi_if_add_gps(6, 1200.0, 512.3, 48.0, 1));
  bring_up();
  acq_table_gps(0, 6);
  acq_table_gps(1, 13);
  s = acq_default_settings();
  s.shift = 13;
  s.codes = 32'h0000_0003;
  s.bin_count = 2;
  s.bin_start = acq_doppler_word(1000.0);
  s.noncoh = 1;
  s.options = 32'h1;
  acq_run_silent(s, "shift 13");
  result_detail = ", two codes behind ACQ_FE_SHIFT 13, snapshot power 0, none detected";
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// Host reads of the correlation registers all through the first search after a core
// reset. The reset cuts a request whose first code has already published its sums, so
// the search after it starts with nothing published. Until an INFO read shows valid,
// every DATA read before it must return 0. A later DATA read belongs to a code when the
// INFO reads on both sides of it name that code, and its index is known once INDEX has
// been read after the first publication.
bit acq_stream_on;
bit acq_stream_done;
int acq_stream_reads;
int acq_stream_data;
int acq_stream_early;
int acq_stream_errors;
longint acq_stream_first_valid;
int acq_seen_entry[$];
int unsigned acq_seen_index[$];
int unsigned acq_seen_value[$];
int unsigned acq_seen_info[$];

// A broken design fails on nearly every read, so only the first few are printed
function automatic void acq_stream_fail(input string text);
  acq_stream_errors++;
  if (acq_stream_errors <= 10) fail({"read stream: ", text});
endfunction

task automatic acq_corr_stream();
  int unsigned address;
  int unsigned value;
  int resp;
  bit published = 1'b0;
  bit last = 1'b0;
  int entry = -1;
  bit index_known = 1'b0;
  int unsigned index = 0;
  int unsigned held_index[$];
  int unsigned held_value[$];
  int nonzero = 0;
  int unsigned first_nonzero = 0;

  acq_stream_reads = 0;
  acq_stream_data = 0;
  acq_stream_early = 0;
  acq_stream_errors = 0;
  acq_stream_first_valid = -1;
  acq_seen_entry.delete();
  acq_seen_index.delete();
  acq_seen_value.delete();
  acq_seen_info.delete();

  // The stream ends on an INFO read, which places the DATA reads before it
  while (!last) begin
    last = !acq_stream_on;
    if (last || host.rand_below(16) == 0) address = ACQ_CORR_INFO;
    else if ((published && !index_known) || host.rand_below(64) == 0) address = ACQ_CORR_INDEX;
    else address = ACQ_CORR_DATA;
    host.axi_read(address, value, resp);
    acq_stream_reads++;
    if (resp != RESP_OKAY) begin
      acq_stream_fail($sformatf("read of 0x%04x got response %0d", address, resp));
      continue;
    end

    if (address == ACQ_CORR_DATA) begin
      acq_stream_data++;
      if (!published) begin
        acq_stream_early++;
        if (value != 0 && nonzero++ == 0) first_nonzero = value;
      end else if (index_known) begin
        held_index.push_back(index);
        held_value.push_back(value);
      end
      index = (index + 1) % 2048;
    end else if (address == ACQ_CORR_INDEX) begin
      if (index_known && value != index) begin
        acq_stream_fail($sformatf(
                        "ACQ_CORR_INDEX %0d, expected %0d from the reads of ACQ_CORR_DATA since the last read of it",
                        value,
                        index
                        ));
      end else if (value > 2047) begin
        acq_stream_fail($sformatf("ACQ_CORR_INDEX 0x%08x has reserved bits set", value));
      end
      index = value % 2048;
      index_known = published;
    end else if (!value[0]) begin
      if (published) acq_stream_fail($sformatf("ACQ_CORR_INFO 0x%08x, valid cleared again", value));
      else if (value != 0)
        acq_stream_fail($sformatf("ACQ_CORR_INFO 0x%08x with valid clear, expected 0", value));
      if (nonzero > 0) begin
        acq_stream_fail($sformatf(
                        "%0d reads of ACQ_CORR_DATA with no sums published returned other than 0, the first 0x%08x",
                        nonzero,
                        first_nonzero
                        ));
      end
    end else begin
      if (!published) begin
        acq_stream_first_valid = host.last_read_accept;
      end else if (int'(value[12:8]) == entry) begin
        foreach (held_index[k]) begin
          acq_seen_entry.push_back(entry);
          acq_seen_index.push_back(held_index[k]);
          acq_seen_value.push_back(held_value[k]);
        end
      end else if (int'(value[12:8]) < entry) begin
        acq_stream_fail($sformatf(
                        "ACQ_CORR_INFO 0x%08x names entry %0d after entry %0d", value, value[12:8], entry
                        ));
      end
      published = 1'b1;
      entry = int'(value[12:8]);
      acq_seen_info.push_back(value);
    end

    // INFO closes a window of DATA reads
    if (address == ACQ_CORR_INFO) begin
      nonzero = 0;
      held_index.delete();
      held_value.delete();
    end
  end
  if (acq_stream_errors > 10)
    fail($sformatf("read stream: %0d errors in all, the first 10 shown", acq_stream_errors));
endtask

// The stream's reads of one code against its result. With all 2,048 sums read they
// go through acq_compare_sums as the published readout does, so the model search of the
// code must be the last one run.
task automatic acq_check_stream_code(input acq_words_t w, input int entry, input string what,
                                     output int covered);
  int unsigned sums[2048];
  bit seen[2048];
  int unsigned want_info = {w[0][31:24], 3'd0, w[0][20:16], 3'd0, w[0][12:8], 7'd0, 1'b1};
  int tau = int'(w[7][10:0]);
  int reads = 0;
  int moved = 0;
  int above = 0;
  int wrong_info = 0;
  string first = "";
  string label = $sformatf("%s, entry %0d", what, entry);

  foreach (acq_seen_info[k]) begin
    if (int'(acq_seen_info[k][12:8]) == entry && acq_seen_info[k] != want_info) begin
      if (wrong_info++ == 0) first = $sformatf("0x%08x", acq_seen_info[k]);
    end
  end
  if (wrong_info > 0) begin
    fail($sformatf(
         "%s: %0d reads of ACQ_CORR_INFO for this code, the first %s, expected 0x%08x",
         label,
         wrong_info,
         first,
         want_info
         ));
  end

  // Every read of an index gives one value, and the result's peak rules hold
  covered = 0;
  foreach (acq_seen_entry[k]) begin
    int index = int'(acq_seen_index[k]);
    int unsigned value = acq_seen_value[k];
    int d = index > tau ? index - tau : tau - index;
    if (acq_seen_entry[k] != entry) continue;
    if (2048 - d < d) d = 2048 - d;
    reads++;
    if (seen[index] && sums[index] != value) begin
      if (moved++ == 0) begin
        first = $sformatf("index %0d read 0x%08x, then 0x%08x", index, sums[index], value);
      end
    end else if (value > w[5] || (index == tau && value != w[5]) || (d > 2 && value > w[6])) begin
      if (above++ == 0) begin
        first = $sformatf("index %0d read %0d against PEAK %0d at %0d, SECOND %0d", index, value,
                          w[5], tau, w[6]);
      end
    end
    if (!seen[index]) covered++;
    seen[index] = 1'b1;
    sums[index] = value;
  end
  if (moved > 0)
    fail($sformatf("%s: the published sums changed under %0d reads, %s", label, moved, first));
  if (above > 0) begin
    fail($sformatf("%s: %0d published sums break the result's peak words, %s", label, above, first
         ));
  end
  host.note($sformatf("%s: %0d reads of its published sums cover %0d of 2,048", label, reads,
                      covered));
  if (covered < 2048) return;
  acq_compare_sums(w, sums, label, "sums read during the search");
endtask

task automatic test_acq_corr_reads_after_reset();
  acq_settings_t s;
  int tag;
  int cut_tag;
  bit ok;
  longint start;
  longint push_time;
  longint done_time;
  longint t_close;
  int unsigned info;
  int unsigned status;
  int unsigned final_sums[2048];
  int covered;
  int mismatches = 0;
  int checked = 0;
  int host_reads;
  acq_words_t results[$];
  acq_outcome_t out;

  acq_setup(10.0, 100.0, 0.5, 2.0, 40.0);
  void'(kap_dpi_if_add_gps(11, 800.0, 321.7, 48.0, 1));
  void'(kap_dpi_if_add_gps(24, 300.0, 655.2, 48.0, 1));
  bring_up();
  acq_table_gps(0, 11);
  acq_table_gps(1, 17);
  acq_table_gps(2, 24);
  s = acq_default_settings();
  s.codes = 32'h7;
  s.bin_count = 4;
  s.bin_start = acq_doppler_word(0.0);
  s.noncoh = 4;

  // A request cut by the reset while its second code runs
  acq_apply(s);
  acq_push_ok(cut_tag, "cut request");
  start = acq_core_cycles;
  do begin
    host.core_wait(200);
    host.read_reg(ACQ_CORR_INFO, info);
  end while (!info[0] && acq_core_cycles - start < 2_000_000);
  if (!info[0]) fail("cut request: no sums published before the reset");
  host.core_wait(2000 + int'(host.rand_below(4000)));
  acq_status(status);
  if (!status[ACQ_ST_BUSY]) fail("cut request: complete before the reset");
  core_reset_pulse(40 + int'(host.rand_below(40)));
  acq_regs = acq_reset_settings();
  acq_next_tag = 1;
  acq_era = 0;

  // Reads back to back from the release to the last result
  acq_stream_on = 1'b1;
  acq_stream_done = 1'b0;
  host.ready_delay_max = 0;
  host_reads = int'(host.read_count);
  fork
    begin
      acq_corr_stream();
      acq_stream_done = 1'b1;
    end
  join_none
  acq_table_gps(0, 11);
  acq_table_gps(1, 17);
  acq_table_gps(2, 24);
  acq_apply(s);
  acq_push_ok(tag, "first search");
  push_time = acq_push_time;
  acq_poll = 100;
  acq_wait_done(tag, 2_000_000, "first search", done_time);
  acq_stream_on = 1'b0;
  wait (acq_stream_done);
  host_reads = int'(host.read_count) - host_reads;
  host.ready_delay_max = 3;
  if (acq_stream_reads < 1000)
    fail($sformatf("first search: only %0d reads during the search", acq_stream_reads));

  // Results, each followed by the stream's reads of its published sums
  acq_check_snapshot(acq_req[tag], 0, push_time, push_time + 6 * core_half, "first search", ok);
  t_close = kap_acq_dpi_time_of(kap_acq_dpi_snap_close(0));
  if (acq_stream_first_valid < 0) begin
    fail("first search: no read of ACQ_CORR_INFO showed published sums");
  end else if (t_close >= 0 && acq_stream_first_valid < t_close) begin
    fail($sformatf(
         "first search: ACQ_CORR_INFO valid at %0d ps, before the snapshot closed at %0d ps",
         acq_stream_first_valid,
         t_close
         ));
  end
  if (ok) begin
    acq_take_results(3, 200_000, "first search", results);
    foreach (results[k]) begin
      acq_check_result(results[k], tag, k, "first search", out);
      if (k != 1 && !out.detected)
        fail($sformatf("first search: entry %0d at 48 dB-Hz not detected", k));
      acq_check_stream_code(results[k], k, "first search", covered);
      if (k == 0 && covered < 2048)
        fail($sformatf("first search: the reads covered %0d of the first code's sums", covered));
      checked++;
    end
  end

  foreach (acq_seen_info[k]) begin
    if (!s.codes[acq_seen_info[k][12:8]] || acq_seen_info[k][31:24] != tag[7:0]) begin
      fail($sformatf("first search: ACQ_CORR_INFO 0x%08x names no code of the request",
                     acq_seen_info[k]));
      break;
    end
  end

  // The last code's sums, read out now, against the reads of them during the search
  if (results.size() == 3) begin
    acq_check_published(results[2], "first search");
    host.write_reg(ACQ_CORR_INDEX, 0);
    for (int t = 0; t < 2048; t++) host.read_reg(ACQ_CORR_DATA, final_sums[t]);
    foreach (acq_seen_entry[k]) begin
      if (acq_seen_entry[k] == 2 && acq_seen_value[k] != final_sums[acq_seen_index[k]])
        mismatches++;
    end
    if (mismatches > 0) begin
      fail($sformatf("first search: %0d reads of the last code's sums differ from the readout",
                     mismatches));
    end
  end
  acq_expect_queue_empty("first search");

  $display(
      "acq_corr_reads_after_reset: %0d host reads during the first search, %0d of the correlation registers (%0d of ACQ_CORR_DATA, %0d before any sums were published), %0d results checked",
      host_reads, acq_stream_reads, acq_stream_data, acq_stream_early, checked);
  result_detail = $sformatf(
      ", %0d reads of the correlation registers during the search, %0d results checked",
      acq_stream_reads, checked);
  acq_finish();
endtask

// ----------------------------------------------------------------------------
function automatic bit is_acq_test(input string name);
  return name.len() > 4 && name.substr(0, 3) == "acq_";
endfunction

task automatic run_acq_test(input string name);
  case (name)
    "acq_front_snapshot": test_acq_front_snapshot();
    "acq_numpy_correlation": test_acq_numpy_correlation();
    "acq_detection_42dbhz": test_acq_detection_42dbhz();
    "acq_false_alarm": test_acq_false_alarm();
    "acq_cold_search": test_acq_cold_search();
    "acq_abort_queued": test_acq_abort_queued();
    "acq_abort_waiting": test_acq_abort_waiting();
    "acq_abort_ring_wait": test_acq_abort_ring_wait();
    "acq_bitflip_fine": test_acq_bitflip_fine();
    "acq_result_queue_full": test_acq_result_queue_full();
    "acq_request_queue_full": test_acq_request_queue_full();
    "acq_code_table_in_use": test_acq_code_table_in_use();
    "acq_with_tracking": test_acq_with_tracking();
    "acq_handoff": test_acq_handoff();
    "acq_read_only_writes": test_acq_read_only_writes();
    "acq_read_during_write": test_acq_read_during_write();
    "acq_zero_snapshot": test_acq_zero_snapshot();
    "acq_fe_shift_13": test_acq_fe_shift_13();
    "acq_corr_reads_after_reset": test_acq_corr_reads_after_reset();
    default: begin
      $display("FAIL %s seed %0d: no such test", name, seed);
      $error("unknown test");
      $finish;
    end
  endcase
endtask
