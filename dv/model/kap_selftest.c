// Self-test of the reference model against independent facts

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kap_model.h"
#include "kap_regs.h"
#include "kap_selftest.h"

// GPS PRN first chips, IS-GPS-200 Table 3-Ia
static void test_prn_chips(void) {
  begin("GPS PRN first ten chips");
  for (int prn = 1; prn <= 32; prn++) {
    kap_code_cfg cfg;
    kap_code_table table;
    kap_code_gps(prn, &cfg);
    kap_code_build(&cfg, &table);
    unsigned value = 0;
    for (int n = 0; n < 10; n++) value = (value << 1) | table.chip[n];
    CHECK(value == kap_gps_first_chips_octal[prn - 1], "PRN %d first chips %04o, table %04o", prn,
          value, kap_gps_first_chips_octal[prn - 1]);
  }
  // The specification's own example
  kap_code_cfg cfg;
  kap_code_table table;
  memset(&cfg, 0, sizeof cfg);
  cfg.g1_poly = 0x204;
  cfg.g2_poly = 0x3A6;
  cfg.g1_init = 0x3FF;
  cfg.g2_init = 0x3FF;
  cfg.g1_mask = 0x200;
  cfg.g2_mask = 0x022;
  kap_code_build(&cfg, &table);
  const char *expect = "1100100000";
  for (int n = 0; n < 10; n++) CHECK(table.chip[n] == expect[n] - '0', "PRN 1 chip %d", n);
  end("GPS PRN first ten chips");
}

static int register_period(uint32_t init, uint32_t poly, uint32_t mode) {
  uint32_t state = init;
  for (int n = 1; n <= 2048; n++) {
    state = kap_lfsr_step(state, poly, mode);
    if (state == init) return n;
  }
  return -1;
}

static int correlate(const kap_code_table *a, const kap_code_table *b, int shift) {
  int length = a->length;
  int sum = 0;
  for (int n = 0; n < length; n++) {
    int x = a->chip[n] ? -1 : 1;
    int y = b->chip[(n + shift) % length] ? -1 : 1;
    sum += x * y;
  }
  return sum;
}

static void test_code_periods(void) {
  begin("code periods and correlation");
  CHECK(register_period(0x3FF, 0x204, 0) == 1023, "G1 period %d", register_period(0x3FF, 0x204, 0));
  CHECK(register_period(0x3FF, 0x3A6, 0) == 1023, "G2 period %d", register_period(0x3FF, 0x3A6, 0));
  CHECK(register_period(0x1FF, 0x110, 1) == 511, "GLONASS period %d", register_period(0x1FF, 0x110, 1));

  // Any primitive degree-9 polynomial: x^9 + x^4 + 1 has feedback taps 4 and 9
  CHECK(register_period(0x0A5, 0x108, 1) == 511, "x^9+x^4+1 period %d", register_period(0x0A5, 0x108, 1));

  // Gold codes: three-valued cross-correlation -65, -1, 63
  kap_code_cfg cfg;
  kap_code_table a, b;
  for (int pair = 0; pair < 6; pair++) {
    int p1 = 1 + pair * 5, p2 = 3 + pair * 5 + pair % 2;
    kap_code_gps(p1, &cfg);
    kap_code_build(&cfg, &a);
    kap_code_gps(p2, &cfg);
    kap_code_build(&cfg, &b);
    int bad = 0;
    for (int shift = 0; shift < 1023; shift++) {
      int v = correlate(&a, &b, shift);
      if (v != -65 && v != -1 && v != 63) bad++;
    }
    CHECK(bad == 0, "PRN %d x PRN %d: %d shifts outside {-65, -1, 63}", p1, p2, bad);
  }
  // Each code repeats exactly with period 1023
  kap_code_gps(7, &cfg);
  kap_code_build(&cfg, &a);
  CHECK(correlate(&a, &a, 0) == 1023, "PRN 7 autocorrelation peak");

  // GLONASS: two-valued autocorrelation 511, -1
  kap_code_glonass(&cfg);
  kap_code_build(&cfg, &a);
  int bad = 0;
  for (int shift = 0; shift < 511; shift++) {
    int v = correlate(&a, &a, shift);
    if (v != (shift ? -1 : 511)) bad++;
  }
  CHECK(bad == 0, "GLONASS autocorrelation: %d shifts outside {511, -1}", bad);
  CHECK(a.length == 511, "GLONASS length %d", a.length);
  end("code periods and correlation");
}

static void test_wipe_table(void) {
  begin("wipe-off table");
  static const int first_cos[16] = {15, 15, 15, 14, 14, 13, 12, 11, 10, 9, 8, 6, 5, 4, 2, 1};
  kap_wipe_init();
  for (int i = 0; i < 16; i++) CHECK(kap_wipe_cos[i] == first_cos[i], "cos[%d] = %d", i, kap_wipe_cos[i]);
  for (int i = 0; i < 64; i++) {
    CHECK(kap_wipe_cos[i] == kap_wipe_cos[63 - i], "cos symmetry at %d", i);
    CHECK(kap_wipe_sin[i] == -kap_wipe_sin[63 - i], "sin symmetry at %d", i);
    CHECK(kap_wipe_sin[i] == kap_wipe_cos[(i + 48) % 64], "sin is shifted cos at %d", i);
  }
  end("wipe-off table");
}

// Channel helpers
typedef struct {
  kap_dump dump[4096];
  int count;
  kap_latch_entry entry;
  int lates;
} collect;

static int collect_emit(void *context, int type, const void *payload) {
  collect *c = (collect *)context;
  if (type == KAP_EV_DUMP && c->count < 4096) c->dump[c->count++] = *(const kap_dump *)payload;
  if (type == KAP_EV_LATCH) c->entry = *(const kap_latch_entry *)payload;
  if (type == KAP_EV_START_LATE) c->lates++;
  return 0;
}

static void start_channel(kap_chan *chan, const kap_code_table *code, uint32_t carr, uint32_t inc,
                          uint32_t chip, uint32_t frac, uint64_t t_start) {
  kap_commit commit;
  memset(&commit, 0, sizeof commit);
  commit.kind = KAP_M_START;
  commit.code = code;
  commit.carr_word = carr;
  commit.code_inc = inc;
  commit.phase = ((uint64_t)chip << 32) | frac;
  commit.t_start = t_start;
  kap_chan_reset(chan);
  kap_decide(chan, &commit, 0);
}

static void test_nco(void) {
  begin("carrier and code NCO");
  kap_rng rng;
  kap_rng_seed(&rng, 11);
  kap_code_cfg cfg;
  kap_code_gps(3, &cfg);
  const kap_code_table *code = kap_code_get(&cfg);
  static collect out;

  for (int trial = 0; trial < 6; trial++) {
    double fs = 10e6 + 22e6 * kap_rng_uniform(&rng);
    double f_carrier = (kap_rng_uniform(&rng) - 0.5) * 8e6;
    double chip_rate = 1.023e6 * (1.0 + (kap_rng_uniform(&rng) - 0.5) * 1e-4);
    uint32_t carr = (uint32_t)(int64_t)llround(f_carrier / fs * 4294967296.0);
    uint32_t inc = (uint32_t)llround(chip_rate / fs * 4294967296.0);
    uint32_t chip = kap_rng_below(&rng, 1023);
    uint32_t frac = (uint32_t)kap_rng_next(&rng);
    uint64_t t_start = 8 * 5 + kap_rng_below(&rng, 8);

    kap_chan chan;
    start_channel(&chan, code, carr, inc, chip, frac, t_start);
    memset(&out, 0, sizeof out);
    kap_block block;
    memset(&block, 0, sizeof block);
    block.latch_lane = -1;
    uint64_t blocks = (uint64_t)(fs * 0.0045 / 8);
    for (uint64_t b = 0; b < blocks; b++) {
      block.tag = 8 * b;
      kap_slot(&chan, 0, &block, collect_emit, &out);
    }
    CHECK(out.count >= 3, "trial %d: %d dumps", trial, out.count);

    for (int k = 0; k < out.count; k++) {
      const kap_dump *d = &out.dump[k];
      // Closed form of the specification in exact integers
      uint64_t e = kap_next_epoch(t_start, chip, frac, inc, 1023, k ? out.dump[k - 1].epoch_sample + 1 : 0);
      CHECK(d->epoch_sample == e, "trial %d dump %d epoch %llu, closed form %llu", trial, k,
            (unsigned long long)d->epoch_sample, (unsigned long long)e);
      unsigned __int128 theta = (unsigned __int128)((d->epoch_sample - t_start) *
                                                    (uint64_t)(int64_t)(int32_t)carr);
      CHECK(d->theta == ((uint64_t)theta & KAP_MASK48), "trial %d dump %d carrier phase", trial, k);

      // Against double precision: the epoch time of the ideal chip rate, allowing one
      // sample plus the drift from rounding the increment
      double chips_left = (k + 1) * 1023.0 - chip - frac / 4294967296.0;
      double ideal = t_start + chips_left * fs / chip_rate;
      double drift = chips_left * fs / chip_rate * fabs(inc / 4294967296.0 * fs / chip_rate - 1.0);
      CHECK(fabs((double)d->epoch_sample - ideal) <= 1.0 + drift + 1e-6,
            "trial %d dump %d epoch %llu, double %.3f", trial, k,
            (unsigned long long)d->epoch_sample, ideal);
      double cycles = (double)(d->epoch_sample - t_start) * f_carrier / fs;
      double nco = (double)(int64_t)(d->theta << 16) / 281474976710656.0;
      double error = fmod(fabs(nco - cycles), 65536.0);
      if (error > 32768.0) error = 65536.0 - error;
      CHECK(error <= (double)(d->epoch_sample - t_start) * 0.5 / 4294967296.0 + 1e-6,
            "trial %d dump %d carrier cycles %.6f, double %.6f", trial, k, nco, cycles);
      CHECK(d->first == (k == 0) && d->partial == (k == 0), "trial %d dump %d flags", trial, k);
      CHECK(d->epochs == k + 1, "trial %d dump %d epoch counter %u", trial, k, d->epochs);
    }
  }
  end("carrier and code NCO");
}

// Epoch on lane 0 and lane 7, and a start whose first epoch falls in its own block
static void test_epoch_lanes(void) {
  begin("epoch lanes");
  kap_code_cfg cfg;
  kap_code_glonass(&cfg);
  const kap_code_table *code = kap_code_get(&cfg);
  static collect out;
  uint32_t inc = 0x1F000000u;

  for (int lane = 0; lane < 8; lane++) {
    // Chip 510 with a fraction chosen so the wrap lands on sample 16 + lane
    uint64_t span = 511ull << 32;
    uint64_t t_start = 8;
    uint64_t steps = 8 + (uint64_t)lane;
    uint64_t phase = span - steps * inc;
    kap_chan chan;
    start_channel(&chan, code, 0x01234567u, inc, (uint32_t)(phase >> 32), (uint32_t)phase, t_start);
    memset(&out, 0, sizeof out);
    kap_block block;
    memset(&block, 0, sizeof block);
    block.latch_lane = -1;
    for (int b = 0; b < 4; b++) {
      block.tag = 8 * (uint64_t)b;
      kap_slot(&chan, 0, &block, collect_emit, &out);
    }
    CHECK(out.count == 1 && out.dump[0].epoch_sample == 16 + (uint64_t)lane,
          "lane %d: %d dumps, epoch %llu", lane, out.count,
          out.count ? (unsigned long long)out.dump[0].epoch_sample : 0ull);
  }

  // Start on lane 2 at chip 510 near its end: the first dump closes in the same block
  kap_chan chan;
  uint64_t phase = (511ull << 32) - 3ull * inc;
  start_channel(&chan, code, 0, inc, (uint32_t)(phase >> 32), (uint32_t)phase, 10);
  memset(&out, 0, sizeof out);
  kap_block block;
  memset(&block, 0, sizeof block);
  block.latch_lane = -1;
  for (int b = 0; b < 3; b++) {
    block.tag = 8 * (uint64_t)b;
    kap_slot(&chan, 0, &block, collect_emit, &out);
  }
  CHECK(out.count == 1 && out.dump[0].epoch_sample == 13, "start and epoch in one block");
  CHECK(out.count == 1 && out.dump[0].first && out.dump[0].partial, "short first dump flags");
  end("epoch lanes");
}

// Saturation at the 24-bit limits with a strong matched signal
static void test_saturation(void) {
  begin("sum saturation");
  kap_code_cfg cfg;
  kap_code_glonass(&cfg);
  const kap_code_table *code = kap_code_get(&cfg);
  static collect out;
  kap_chan chan;
  start_channel(&chan, code, 0, KAP_INC_MIN, 0, 0, 0);
  memset(&out, 0, sizeof out);
  kap_block block;
  memset(&block, 0, sizeof block);
  block.latch_lane = -1;
  uint64_t phase = 0;
  for (uint64_t b = 0; b < 16400; b++) {
    block.tag = 8 * b;
    for (int lane = 0; lane < 8; lane++) {
      int chip = (int)((phase >> 32) % 511);
      int value = code->chip[chip] ? -8 : 7;
      block.i[lane] = (int8_t)value;
      block.q[lane] = (int8_t)value;
      phase += KAP_INC_MIN;
    }
    kap_slot(&chan, 0, &block, collect_emit, &out);
  }
  CHECK(out.count == 1, "%d dumps", out.count);
  if (out.count) {
    CHECK(out.dump[0].sum[KAP_P_I] == KAP_SUM_MAX, "prompt I %d", out.dump[0].sum[KAP_P_I]);
    CHECK(kap_sat24(-20000000) == KAP_SUM_MIN && kap_sat24(20000000) == KAP_SUM_MAX, "limits");
  }
  end("sum saturation");
}

// Derived words and handoff arithmetic, worked by hand
static void test_derived(void) {
  begin("derived words");
  int64_t exact;
  CHECK(kap_derived_inc(0x04000000u, 0xFFFFFFFFu, 1u, &exact) == 0x03FFFFFFu && exact == 0x03FFFFFF,
        "-1 x 1 >>> 32 is -1");
  CHECK(kap_derived_inc(0x04000000u, 0x80000000u, 0xFFFFFFFFu, &exact) == 0x04000000u - 0x80000000u,
        "-2^31 x (2^32-1) >>> 32");
  CHECK(kap_derived_inc(0x04000000u, 0x7FFFFFFFu, 0xFFFFFFFFu, &exact) == 0x04000000u + 0x7FFFFFFEu,
        "(2^31-1) x (2^32-1) >>> 32");
  // 1 kHz Doppler at 16 MSPS with ratio 1/1540
  uint32_t dopp = (uint32_t)llround(1000.0 / 16e6 * 4294967296.0);
  uint32_t ratio = (uint32_t)llround(4294967296.0 / 1540.0);
  uint32_t rate = (uint32_t)llround(1.023e6 / 16e6 * 4294967296.0);
  uint32_t inc = kap_derived_inc(rate, dopp, ratio, NULL);
  double code_doppler = (double)(inc - rate) / 4294967296.0 * 16e6;
  CHECK(fabs(code_doppler - 1000.0 / 1540.0) < 0.01, "code Doppler %.4f Hz", code_doppler);

  // Handoff: chip 1000 fraction 1/2, 100 samples at 1/4 chip each, wraps past 1023
  uint64_t p = kap_handoff_phase(1000, 0x80000000u, 5000, 5100, 0x40000000u, 1023);
  CHECK(p == ((2ull << 32) | 0x80000000u), "handoff wrap: chip %llu frac 0x%llx",
        (unsigned long long)(p >> 32), (unsigned long long)(p & 0xFFFFFFFFu));
  // Large elapsed time: 2^40 samples of the largest increment
  p = kap_handoff_phase(0, 0, 0, 1ull << 40, 0x1FFFFFFFu, 511);
  unsigned __int128 sum = (unsigned __int128)0x1FFFFFFFu << 40;
  CHECK((p & 0xFFFFFFFFu) == 0 && (p >> 32) == (uint64_t)((sum >> 32) % 511), "handoff exact product");
  end("derived words");
}

// Merge table of the specification, cell by cell
static void test_merge_table(void) {
  begin("merge table");
  // Rows: none idle, none active, pending reconf/retune, pending start, pending stop.
  // Columns: reconfigure or retune, start, stop. 1 = accepted, 0 = SLVERR, 2 = OKAY no change,
  // 3 = cancel
  static const int table[5][3] = {{0, 1, 2}, {1, 0, 1}, {1, 0, 1}, {0, 1, 3}, {0, 0, 2}};
  static const int new_kind[3] = {KAP_M_RECONF, KAP_M_START, KAP_M_STOP};
  kap_code_cfg cfg;
  kap_code_gps(1, &cfg);
  const kap_code_table *code = kap_code_get(&cfg);

  for (int row = 0; row < 5; row++) {
    for (int col = 0; col < 3; col++) {
      kap_chan chan;
      kap_chan_reset(&chan);
      chan.code = code;
      chan.code_inc = 0x04000000u;
      kap_commit prior;
      memset(&prior, 0, sizeof prior);
      prior.code = code;
      if (row >= 1 && row != 3) chan.active = 1;
      if (row == 2) {
        prior.kind = KAP_M_RETUNE;
        kap_decide(&chan, &prior, 0);
      }
      if (row == 3) {
        prior.kind = KAP_M_START;
        prior.t_start = 1000;
        kap_decide(&chan, &prior, 0);
      }
      if (row == 4) {
        prior.kind = KAP_M_STOP;
        kap_decide(&chan, &prior, 0);
      }
      kap_chan before = chan;
      kap_commit commit;
      memset(&commit, 0, sizeof commit);
      commit.kind = new_kind[col];
      commit.code = code;
      commit.t_start = 2000;
      int resp = kap_decide(&chan, &commit, 0);
      int want = table[row][col];
      if (want == 0) {
        CHECK(resp == KAP_SLVERR && kap_chan_equal(&chan, &before), "row %d col %d: refused", row, col);
      } else if (want == 2) {
        CHECK(resp == KAP_OKAY && kap_chan_equal(&chan, &before), "row %d col %d: no change", row, col);
      } else if (want == 3) {
        CHECK(resp == KAP_OKAY && !chan.pending && !chan.active, "row %d col %d: cancel", row, col);
      } else {
        CHECK(resp == KAP_OKAY && chan.pending && chan.pend.kind == new_kind[col] &&
                  chan.seq_issued == before.seq_issued + 1,
              "row %d col %d: accepted", row, col);
      }
    }
  }
  end("merge table");
}

static void test_record_format(void) {
  begin("record format");
  kap_rng rng;
  kap_rng_seed(&rng, 5);
  for (int trial = 0; trial < 200; trial++) {
    kap_dump d, back;
    memset(&d, 0, sizeof d);
    d.ch = (uint8_t)kap_rng_below(&rng, 64);
    d.first = (uint8_t)kap_rng_below(&rng, 2);
    d.partial = (uint8_t)kap_rng_below(&rng, 2);
    d.loss = (uint8_t)kap_rng_below(&rng, 2);
    d.stop = (uint8_t)kap_rng_below(&rng, 2);
    d.gen = (uint8_t)kap_rng_next(&rng);
    d.seq = (uint8_t)kap_rng_next(&rng);
    d.run = (uint8_t)kap_rng_next(&rng);
    d.epochs = (uint16_t)kap_rng_next(&rng);
    d.epoch_sample = kap_rng_next(&rng) & KAP_MASK48;
    d.theta = kap_rng_next(&rng) & KAP_MASK48;
    d.carr_word = (uint32_t)kap_rng_next(&rng);
    d.code_inc = (uint32_t)kap_rng_next(&rng);
    for (int k = 0; k < 8; k++) d.sum[k] = (int32_t)kap_rng_below(&rng, 1u << 24) - (1 << 23);
    uint64_t beat[8];
    kap_dump_pack(&d, beat);
    kap_dump_unpack(beat, &back);
    CHECK(memcmp(&d, &back, sizeof d) == 0, "round trip %d", trial);
    CHECK((beat[0] >> 56) == 1 && ((beat[0] >> 40) & 1) == 0, "type and unlisted bit");
    CHECK((beat[3] >> 32) == 0, "beat 3 upper bits");
    CHECK((beat[4] >> 48) == 0, "beat 4 upper bits");
  }
  // Field positions of the record table
  kap_dump d;
  memset(&d, 0, sizeof d);
  d.ch = 0x2A;
  d.stop = 1;
  d.epochs = 0x1234;
  d.theta = 0xABCD00000001ull;
  uint64_t beat[8];
  kap_dump_pack(&d, beat);
  CHECK(beat[0] == 0x01A8400000001234ull, "beat 0 0x%016llx", (unsigned long long)beat[0]);
  CHECK(beat[1] == 0xABCD000000000000ull, "beat 1 0x%016llx", (unsigned long long)beat[1]);
  CHECK(beat[2] == 0x0000000000000001ull, "beat 2 0x%016llx", (unsigned long long)beat[2]);
  end("record format");
}

// C/N0 of the synthesizer measured with a double-precision correlator
static double measure_cn0(int quantize, double cn0, uint64_t seed) {
  const double fs = 16.368e6;
  kap_ifgen gen;
  kap_code_cfg cfg;
  kap_code_gps(5, &cfg);
  kap_if_init(&gen, fs, 4.092e6, 2.0, quantize, seed);
  kap_if_add(&gen, &cfg, 1.023e6, 1.0 / 1540.0, 1500.0, 17.25, 0.3, cn0, 1);
  const kap_code_table *code = gen.table[0];
  int per_ms = (int)(fs / 1000.0);
  int ms = 100;
  double signal = 0.0;
  double noise_power = 0.0;
  long noise_count = 0;

  for (int m = 0; m < ms; m++) {
    double acc_i = 0, acc_q = 0;
    for (int n = 0; n < per_ms; n++) {
      uint64_t index = gen.index;
      double i_val, q_val;
      if (quantize) {
        int iq, qq;
        kap_if_next(&gen, &iq, &qq);
        i_val = iq;
        q_val = qq;
      } else {
        kap_if_next_complex(&gen, &i_val, &q_val);
      }
      double chips = kap_if_code_chips(&gen, 0, (double)index);
      int chip = (int)fmod(floor(chips), 1023.0);
      double value = code->chip[chip] ? -1.0 : 1.0;
      double phase = 0.3 + 2.0 * M_PI * (4.092e6 + 1500.0) * (double)index / fs;
      acc_i += value * (i_val * cos(phase) + q_val * sin(phase));
      acc_q += value * (q_val * cos(phase) - i_val * sin(phase));
      noise_power += i_val * i_val + q_val * q_val;
      noise_count++;
    }
    signal += fabs(acc_i) / per_ms;
  }
  double amplitude = signal / ms;
  double total = noise_power / noise_count;
  double n0 = (total - amplitude * amplitude) / fs;
  return 10.0 * log10(amplitude * amplitude / n0);
}

static void test_cn0(void) {
  begin("IF synthesis C/N0");
  for (int k = 0; k < 3; k++) {
    double set = 40.0 + 5.0 * k;
    double raw = measure_cn0(0, set, 100 + (uint64_t)k);
    double quant = measure_cn0(1, set, 200 + (uint64_t)k);
    printf("  set %.1f dB-Hz: measured %.2f unquantized, %.2f after 4-bit quantization\n", set, raw, quant);
    CHECK(fabs(raw - set) < 0.5, "unquantized C/N0 %.2f for %.1f", raw, set);
    CHECK(fabs(quant - set) < 1.5, "quantized C/N0 %.2f for %.1f", quant, set);
  }
  end("IF synthesis C/N0");
}

// The channel arithmetic follows a matched synthesized signal
static void test_track_signal(void) {
  begin("correlator on synthesized signal");
  const double fs = 16e6;
  kap_ifgen gen;
  kap_code_cfg cfg;
  kap_code_gps(12, &cfg);
  kap_if_init(&gen, fs, 3.5e6, 2.0, 1, 77);
  int sat = kap_if_add(&gen, &cfg, 1.023e6, 1.0 / 1540.0, -2200.0, 400.5, 0.0, 55.0, 0);

  uint64_t t_start = 800;
  uint32_t chip, frac;
  kap_if_code_phase(&gen, sat, t_start, &chip, &frac);
  uint32_t carr = kap_if_word(&gen, sat, KAP_WORD_IF) + kap_if_word(&gen, sat, KAP_WORD_DOPP);
  uint32_t inc = kap_derived_inc(kap_if_word(&gen, sat, KAP_WORD_RATE), kap_if_word(&gen, sat, KAP_WORD_DOPP),
                                 kap_if_word(&gen, sat, KAP_WORD_RATIO), NULL);
  kap_chan chan;
  start_channel(&chan, kap_code_get(&cfg), carr, inc, chip, frac, t_start);
  static collect out;
  memset(&out, 0, sizeof out);
  kap_block block;
  memset(&block, 0, sizeof block);
  block.latch_lane = -1;
  for (uint64_t b = 0; b < 10000; b++) {
    block.tag = 8 * b;
    for (int lane = 0; lane < 8; lane++) {
      int i, q;
      kap_if_next(&gen, &i, &q);
      block.i[lane] = (int8_t)i;
      block.q[lane] = (int8_t)q;
    }
    kap_slot(&chan, 0, &block, collect_emit, &out);
  }
  CHECK(out.count >= 4, "%d dumps", out.count);
  for (int k = 1; k < out.count; k++) {
    const kap_dump *d = &out.dump[k];
    double p = hypot(d->sum[KAP_P_I], d->sum[KAP_P_Q]);
    double e = hypot(d->sum[KAP_E_I], d->sum[KAP_E_Q]);
    double l = hypot(d->sum[KAP_L_I], d->sum[KAP_L_Q]);
    double n = hypot(d->sum[KAP_N_I], d->sum[KAP_N_Q]);
    printf("  dump %d: |P| %.0f |E| %.0f |L| %.0f |N| %.0f\n", k, p, e, l, n);
    CHECK(p > 8.0 * n, "dump %d prompt %.0f not above noise %.0f", k, p, n);
    CHECK(e > 0.3 * p && e < 0.7 * p && l > 0.3 * p && l < 0.7 * p, "dump %d early/late", k);
  }
  end("correlator on synthesized signal");
}

// The register header is a second reading of the same tables
static void test_register_header(void) {
  begin("register header");
  kap_dump d;
  uint64_t beat[8];
#define FIELD(setup, index, mask)                                                       \
  do {                                                                                  \
    memset(&d, 0, sizeof d);                                                            \
    setup;                                                                              \
    kap_dump_pack(&d, beat);                                                            \
    if (index == 0) beat[0] &= ~KAP_R0_TYPE_MASK;                                       \
    CHECK(beat[index] == (mask), "%s in beat %d: 0x%016llx, header 0x%016llx", #setup, \
          index, (unsigned long long)beat[index], (unsigned long long)(mask));          \
  } while (0)
  FIELD(d.epochs = 0xFFFF, 0, KAP_R0_EPOCH_CNT_MASK);
  FIELD(d.run = 0xFF, 0, KAP_R0_RUN_MASK);
  FIELD(d.seq = 0xFF, 0, KAP_R0_SEQ_MASK);
  FIELD(d.gen = 0xFF, 0, KAP_R0_GEN_MASK);
  FIELD(d.stop = 1, 0, KAP_R0_STOP_MASK);
  FIELD(d.loss = 1, 0, KAP_R0_LOSS_MASK);
  FIELD(d.partial = 1, 0, KAP_R0_PARTIAL_MASK);
  FIELD(d.first = 1, 0, KAP_R0_FIRST_MASK);
  FIELD(d.ch = 0x3F, 0, KAP_R0_CH_MASK);
  FIELD(d.epoch_sample = KAP_MASK48, 1, KAP_R1_EPOCH_COUNT_MASK);
  FIELD(d.theta = 0xFFFF00000000ull, 1, KAP_R1_CARR_CYCLES_MASK);
  FIELD(d.theta = 0xFFFFFFFFull, 2, KAP_R2_CARR_FRAC_MASK);
  FIELD(d.carr_word = 0xFFFFFFFFu, 2, KAP_R2_CARR_FREQ_MASK);
  FIELD(d.code_inc = 0xFFFFFFFFu, 3, KAP_R3_CODE_INC_MASK);
  FIELD(d.sum[KAP_P_I] = -1, KAP_REC_BEAT_PROMPT, KAP_RS_I_MASK);
  FIELD(d.sum[KAP_E_Q] = -1, KAP_REC_BEAT_EARLY, KAP_RS_Q_MASK);
  FIELD(d.sum[KAP_L_I] = -1, KAP_REC_BEAT_LATE, KAP_RS_I_MASK);
  FIELD(d.sum[KAP_N_Q] = -1, KAP_REC_BEAT_NOISE, KAP_RS_Q_MASK);
  FIELD(d.loop_out.carr_lock = 1, 0, KAP_R0_CARR_LOCK_MASK);
  FIELD(d.loop_out.code_lock = 1, 0, KAP_R0_CODE_LOCK_MASK);
  FIELD(d.loop_out.bit_sync = 1, 0, KAP_R0_BIT_SYNC_MASK);
  FIELD(d.loop_out.nav_valid = 1, 0, KAP_R0_NAV_VALID_MASK);
  FIELD(d.loop_out.nav_bit = 1, 0, KAP_R0_NAV_MASK);
  FIELD(d.loop_out.cn0 = 0xFFFF, 3, KAP_R3_CN0_MASK);
#undef FIELD
  memset(&d, 0, sizeof d);
  kap_dump_pack(&d, beat);
  CHECK((beat[0] & KAP_R0_TYPE_MASK) >> KAP_R0_TYPE_LSB == KAP_REC_TYPE_DUMP, "record type");

  kap_latch_entry e;
#define ENTRY(setup, word, mask)                                                   \
  do {                                                                             \
    memset(&e, 0, sizeof e);                                                       \
    setup;                                                                         \
    uint32_t w = kap_latch_word(&e, word, 0);                                      \
    CHECK(w == (mask), "%s in word %d: 0x%08x, header 0x%08x", #setup, word, w,     \
          (unsigned)(mask));                                                       \
  } while (0)
  ENTRY(e.seq = 0xFF, KAP_LT_SEQ_WORD, KAP_LT_SEQ_MASK);
  ENTRY((e.seq = 0, e.valid = 1), KAP_LT_VALID_WORD, KAP_LT_VALID_MASK);
  ENTRY(e.idle = 1, KAP_LT_IDLE_WORD, KAP_LT_IDLE_MASK);
  ENTRY(e.pending = 1, KAP_LT_PENDING_WORD, KAP_LT_PENDING_MASK);
  ENTRY(e.loss = 1, KAP_LT_LOSS_WORD, KAP_LT_LOSS_MASK);
  ENTRY(e.waiting = 1, KAP_LT_WAITING_WORD, KAP_LT_WAITING_MASK);
  ENTRY(e.gen = 0xFF, KAP_LT_GEN_WORD, KAP_LT_GEN_MASK);
  ENTRY(e.epochs = 0xFFFF, KAP_LT_EPOCH_CNT_WORD, KAP_LT_EPOCH_CNT_MASK);
  ENTRY(e.chip = 0x3FF, KAP_LT_CHIP_WORD, KAP_LT_CHIP_MASK);
  ENTRY(e.frac = 0xFFFFFFFFu, KAP_LT_CODE_FRAC_WORD, KAP_LT_CODE_FRAC_MASK);
  ENTRY(e.cycles = 0xFFFF, KAP_LT_CARR_CYCLES_WORD, KAP_LT_CARR_CYCLES_MASK);
  ENTRY(e.theta_frac = 0xFFFFFFFFu, KAP_LT_CARR_FRAC_WORD, KAP_LT_CARR_FRAC_MASK);
#undef ENTRY

  kap_chan c;
  kap_chan_reset(&c);
  c.active = 1;
  CHECK(kap_status_word(&c) == KAP_CS_ACTIVE_MASK, "CH_STATUS active");
  kap_chan_reset(&c);
  c.pending = 1;
  c.pend.kind = 7;
  CHECK(kap_status_word(&c) == (KAP_CS_PENDING_MASK | KAP_CS_KIND_MASK), "CH_STATUS pending kind");
  kap_chan_reset(&c);
  c.loss = 1;
  c.seq_issued = 0xFF;
  CHECK(kap_status_word(&c) == (KAP_CS_LOSS_MASK | KAP_CS_SEQ_MASK), "CH_STATUS loss and sequence");
  CHECK(KAP_KIND_RECONF == KAP_M_RECONF && KAP_KIND_RETUNE == KAP_M_RETUNE && KAP_KIND_START == KAP_M_START &&
            KAP_KIND_START_HO == KAP_M_START_HO && KAP_KIND_STOP == KAP_M_STOP, "commit kinds");
  CHECK(KAP_CODE_INC_MIN == KAP_INC_MIN && KAP_CODE_INC_LIMIT == KAP_INC_LIMIT, "increment limits");
  end("register header");
}

int main(void) {
  kap_wipe_init();
  test_prn_chips();
  test_code_periods();
  test_wipe_table();
  test_nco();
  test_epoch_lanes();
  test_saturation();
  test_derived();
  test_merge_table();
  test_record_format();
  test_register_header();
  test_cn0();
  test_track_signal();
  printf("%s: %d failed checks\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
