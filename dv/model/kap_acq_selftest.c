// Self-test of the acquisition model against hand-worked values and direct sums

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kap_acq_model.h"
#include "kap_selftest.h"

static kap_acq_snapshot snap;

static void test_tables(void) {
  static const int first[8] = {127, 127, 127, 127, 126, 126, 125, 125};
  begin("tables");
  for (int i = 0; i < 8; i++) CHECK(kap_acq_cos[i] == first[i], "COS[%d] = %d", i, kap_acq_cos[i]);
  for (int i = 0; i < 64; i++) {
    CHECK(kap_acq_sin[i] == kap_acq_cos[63 - i], "SIN[%d] against COS[%d]", i, 63 - i);
    CHECK(kap_acq_cos[i + 128] == -kap_acq_cos[i], "COS[%d] half-turn symmetry", i + 128);
    CHECK(kap_acq_cos[255 - i] == kap_acq_cos[i], "COS[%d] mirror", 255 - i);
  }
  CHECK(kap_acq_sin[0] == 2, "SIN[0] = %d, 127 sin(pi/256) rounds to 2", kap_acq_sin[0]);
  end("tables");
}

static void test_fixed_point(void) {
  begin("fixed point");
  CHECK(kap_acq_bitlength(0) == 0 && kap_acq_bitlength(1) == 1 && kap_acq_bitlength(255) == 8 &&
            kap_acq_bitlength(256) == 9,
        "bitlength");
  CHECK(kap_acq_rnd(5, 2) == 1 && kap_acq_rnd(6, 2) == 2 && kap_acq_rnd(-6, 2) == -1 &&
            kap_acq_rnd(-7, 2) == -2 && kap_acq_rnd(-2, 1) == -1 && kap_acq_rnd(-1, 1) == 0 &&
            kap_acq_rnd(-9, 0) == -9,
        "rnd");
  CHECK(kap_acq_sat(200, 8) == 127 && kap_acq_sat(-129, 8) == -128 && kap_acq_sat(-5, 8) == -5,
        "sat8");
  CHECK(kap_acq_search_exponent(0) == -4, "E_f of P = 0");
  CHECK(kap_acq_search_exponent(1u << 18) == 0, "E_f of 2^18 (19 bits)");
  CHECK(kap_acq_search_exponent(1u << 17) == -1, "E_f of 2^17 (18 bits, floor of -1/2)");
  CHECK(kap_acq_search_exponent((1u << 29) + 5) == 5, "E_f of 2^29");
  CHECK(kap_acq_detect(180, 100, 0x1CD) == 0 && kap_acq_detect(181, 100, 0x1CD) == 1,
        "threshold 1.80 between 1.80 and 1.81");
  CHECK(kap_acq_detect(5, 0, 0x1CD) == 1, "a zero second peak detects");
  CHECK(kap_acq_detect(0, 0, 0x1CD) == 0 && kap_acq_detect(0, 0, 0) == 0,
        "a snapshot without energy (PEAK 0, SECOND 0) detects nothing");
  CHECK(kap_acq_detect(1, 0, 0xFFFF) == 1, "PEAK 1 over SECOND 0 detects at any threshold");
  end("fixed point");
}

// Front end with IF 0 and two inputs per output, worked by hand
static void test_front_by_hand(void) {
  kap_acq_front front;
  int oi, oq;
  uint64_t first;
  int closes[4];
  int in_i[4] = {3, -8, 7, 7};
  int in_q[4] = {-1, 2, 7, -8};
  int want_i[2], want_q[2];

  begin("front end by hand");
  kap_acq_front_restart(&front, 0, 0x80000000u, 3);
  int outputs = 0;
  for (int n = 0; n < 4; n++) {
    closes[n] = kap_acq_front_step(&front, in_i[n], in_q[n], &oi, &oq, &first);
    if (closes[n]) {
      // With theta 0: c = 127, s = 2
      int64_t ai = 127 * (in_i[n - 1] + in_i[n]) + 2 * (in_q[n - 1] + in_q[n]);
      int64_t aq = 127 * (in_q[n - 1] + in_q[n]) - 2 * (in_i[n - 1] + in_i[n]);
      want_i[outputs] = (int)floor((ai + 4) / 8.0);
      want_q[outputs] = (int)floor((aq + 4) / 8.0);
      if (want_i[outputs] > 127) want_i[outputs] = 127;
      if (want_q[outputs] < -128) want_q[outputs] = -128;
      if (want_q[outputs] > 127) want_q[outputs] = 127;
      CHECK(oi == want_i[outputs] && oq == want_q[outputs], "output %d: (%d, %d), expected (%d, %d)",
            outputs, oi, oq, want_i[outputs], want_q[outputs]);
      CHECK(first == (uint64_t)(n - 1), "output %d starts at input %llu", outputs,
            (unsigned long long)first);
      outputs++;
    }
  }
  CHECK(!closes[0] && closes[1] && !closes[2] && closes[3], "an output every second input");

  // 16 MSPS: exactly 2,048 outputs in every 16,000 inputs once started
  kap_acq_front_restart(&front, 0x12345678u, 0x20C49BA6u, 5);
  for (int n = 0; n < 160000; n++) kap_acq_front_step(&front, 1, 1, &oi, &oq, &first);
  CHECK(front.outputs == 20480, "10 ms at 16 MSPS gives %llu outputs", (unsigned long long)front.outputs);
  end("front end by hand");
}

// A tone at the IF mixes to a constant phasor; the opposite tone turns at twice the IF
static void test_front_mixing(void) {
  kap_acq_front front;
  int oi, oq;
  uint64_t first;
  double freq = 0.0371;
  uint32_t word = (uint32_t)llround(freq * 4294967296.0);
  double spread[2];

  begin("front end mixing direction");
  for (int sign = 0; sign < 2; sign++) {
    double f = sign ? -freq : freq;
    double sum_re = 0.0, sum_im = 0.0, power = 0.0;
    int count = 0;
    kap_acq_front_restart(&front, word, 0x40000000u, 4);
    for (int n = 0; n < 4096; n++) {
      int i = (int)lround(7.0 * cos(2.0 * M_PI * f * n));
      int q = (int)lround(7.0 * sin(2.0 * M_PI * f * n));
      if (kap_acq_front_step(&front, i, q, &oi, &oq, &first) && n > 64) {
        sum_re += oi;
        sum_im += oq;
        power += (double)oi * oi + (double)oq * oq;
        count++;
      }
    }
    spread[sign] = (sum_re * sum_re + sum_im * sum_im) / (count * power);
  }
  CHECK(spread[0] > 0.95, "matched tone does not mix to DC (coherence %.3f)", spread[0]);
  CHECK(spread[1] < 0.05, "opposite tone mixes to DC (coherence %.3f)", spread[1]);
  end("front end mixing direction");
}

static int8_t *make_input(uint64_t count, unsigned seed) {
  int8_t *data = (int8_t *)malloc(count);
  kap_rng rng;
  kap_rng_seed(&rng, seed);
  for (uint64_t n = 0; n < count; n++) data[n] = (int8_t)((int)kap_rng_below(&rng, 16) - 8);
  return data;
}

static void test_snapshot(void) {
  uint64_t inputs = 200000;
  int8_t *in_i = make_input(inputs, 1);
  int8_t *in_q = make_input(inputs, 2);
  kap_acq_snapshot *other = (kap_acq_snapshot *)malloc(sizeof *other);

  begin("snapshot position and power");
  int code = kap_acq_snapshot_first(&snap, in_i, in_q, inputs, 4096, 0x0F000000u, 0x20C49BA6u, 5, 1024);
  CHECK(code == KAP_ACQ_SNAP_OK, "snapshot at output 1024: %s", kap_acq_snapshot_error(code));
  code = kap_acq_snapshot_build(other, in_i, in_q, inputs, 4096, 0x0F000000u, 0x20C49BA6u, 5, snap.t_s);
  CHECK(code == KAP_ACQ_SNAP_OK && other->start_output == 1024, "snapshot found again from T_s");
  CHECK(memcmp(other->i, snap.i, sizeof snap.i) == 0 && other->power == snap.power,
        "same snapshot from T_s");
  uint64_t power = 0;
  for (int n = 0; n < KAP_ACQ_RING; n++) power += (uint64_t)(snap.i[n] * snap.i[n] + snap.q[n] * snap.q[n]);
  CHECK(power == snap.power, "power");
  CHECK(snap.t_s - 4096 == 8000, "output 1024 starts at input 8000 at 16 MSPS, not %llu",
        (unsigned long long)(snap.t_s - 4096));
  code = kap_acq_snapshot_build(other, in_i, in_q, inputs, 4096, 0x0F000000u, 0x20C49BA6u, 5, snap.t_s + 1);
  CHECK(code == KAP_ACQ_SNAP_NOT_OUTPUT, "T_s between outputs refused");
  code = kap_acq_snapshot_first(other, in_i, in_q, inputs, 4096, 0x0F000000u, 0x20C49BA6u, 5, 100);
  CHECK(code == KAP_ACQ_SNAP_NOT_SEGMENT, "snapshot off a segment boundary refused");
  code = kap_acq_snapshot_first(other, in_i, in_q, 100000, 4096, 0x0F000000u, 0x20C49BA6u, 5, 0);
  CHECK(code == KAP_ACQ_SNAP_SHORT, "short input refused");
  free(in_i);
  free(in_q);
  free(other);
  end("snapshot position and power");
}

static void test_replica(void) {
  kap_code_cfg cfg;
  int replica[KAP_ACQ_FRAME];
  static const int prn1[10] = {1, 1, 0, 0, 1, 0, 0, 0, 0, 0};

  begin("replica");
  kap_code_gps(1, &cfg);
  const kap_code_table *code = kap_code_get(&cfg);
  kap_acq_replica(code, replica);
  for (int k = 0; k < 20; k++) {
    int chip = (k * 1023) / 2048;
    CHECK(replica[k] == (prn1[chip] ? -1 : 1), "PRN 1 replica sample %d", k);
  }
  CHECK(replica[2047] == (code->chip[1022] ? -1 : 1), "last sample holds chip 1022");
  end("replica");
}

static void test_fft(void) {
  double re[256], im[256], want_re[256], want_im[256];
  kap_rng rng;
  begin("FFT against a direct DFT");
  kap_rng_seed(&rng, 7);
  for (int k = 0; k < 256; k++) {
    re[k] = kap_rng_gauss(&rng);
    im[k] = kap_rng_gauss(&rng);
  }
  for (int f = 0; f < 256; f++) {
    want_re[f] = want_im[f] = 0.0;
    for (int k = 0; k < 256; k++) {
      double a = -2.0 * M_PI * f * k / 256.0;
      want_re[f] += re[k] * cos(a) - im[k] * sin(a);
      want_im[f] += re[k] * sin(a) + im[k] * cos(a);
    }
  }
  kap_acq_fft(re, im, 256, 0);
  double worst = 0.0;
  for (int f = 0; f < 256; f++) {
    worst = fmax(worst, fabs(re[f] - want_re[f]));
    worst = fmax(worst, fabs(im[f] - want_im[f]));
  }
  CHECK(worst < 1e-9, "largest difference %g", worst);
  kap_acq_fft(re, im, 256, 1);
  end("FFT against a direct DFT");
}

static void test_peak_rules(void) {
  double sums[KAP_ACQ_FRAME];
  uint32_t words[KAP_ACQ_FRAME];
  kap_acq_peak peak;
  uint32_t p, s;
  int tau;
  uint32_t chip, frac;

  begin("peak rules");
  for (int t = 0; t < KAP_ACQ_FRAME; t++) sums[t] = 10.0;
  sums[0] = 100.0;
  sums[2047] = 90.0;
  sums[2046] = 80.0;
  sums[2] = 70.0;
  sums[3] = 60.0;
  sums[2045] = 50.0;
  sums[900] = 100.0;
  kap_acq_peak_find(sums, &peak);
  CHECK(peak.tau == 0, "tie goes to the lowest index");
  CHECK(peak.second == 100.0 && peak.second_tau == 900, "second peak at the tied index");
  sums[900] = 10.0;
  kap_acq_peak_find(sums, &peak);
  CHECK(peak.second == 60.0 && peak.second_tau == 3, "second peak skips distances 1 and 2 circularly");
  for (int t = 0; t < KAP_ACQ_FRAME; t++) words[t] = (uint32_t)sums[t];
  kap_acq_peak_find_u32(words, &p, &tau, &s);
  CHECK(p == 100 && tau == 0 && s == 60, "integer peak rules");

  kap_acq_code_phase(0, 1023, &chip, &frac);
  CHECK(chip == 0 && frac == 0, "tau 0");
  kap_acq_code_phase(2047, 1023, &chip, &frac);
  CHECK(chip == 0 && frac == (1023u << 21), "tau 2047: chip 0, fraction 1023/2048");
  kap_acq_code_phase(1, 511, &chip, &frac);
  CHECK(chip == 510 && frac == ((2047u * 511u) % 2048u) << 21, "tau 1 in mode 1");
  end("peak rules");
}

// A clean replica with a known delay and a carrier on one bin
static void make_signal(const kap_code_table *code, int delay, double freq_words, double amp,
                        double noise, int flip_at) {
  int replica[KAP_ACQ_FRAME];
  kap_rng rng;
  kap_rng_seed(&rng, 11);
  kap_acq_replica(code, replica);
  for (int n = 0; n < KAP_ACQ_RING; n++) {
    int r = replica[((n - delay) % KAP_ACQ_FRAME + KAP_ACQ_FRAME) % KAP_ACQ_FRAME];
    if (flip_at >= 0 && n >= flip_at) r = -r;
    double phase = 2.0 * M_PI * freq_words * n / 4294967296.0 + 0.3;
    double i = amp * r * cos(phase) + noise * kap_rng_gauss(&rng);
    double q = amp * r * sin(phase) + noise * kap_rng_gauss(&rng);
    snap.i[n] = (int8_t)kap_acq_sat(llround(i), 8);
    snap.q[n] = (int8_t)kap_acq_sat(llround(q), 8);
  }
  uint64_t power = 0;
  for (int n = 0; n < KAP_ACQ_RING; n++) power += (uint64_t)(snap.i[n] * snap.i[n] + snap.q[n] * snap.q[n]);
  snap.power = (uint32_t)power;
  snap.e_f = kap_acq_search_exponent(snap.power);
}

static void test_search(void) {
  kap_code_cfg cfg;
  kap_acq_search search;
  int replica[KAP_ACQ_FRAME];
  uint32_t start = 0xFF200000u, step = 0x00100000u;

  begin("coarse search");
  kap_code_gps(5, &cfg);
  const kap_code_table *code = kap_code_get(&cfg);
  kap_acq_replica(code, replica);
  make_signal(code, 613, (double)(int32_t)kap_acq_bin_word(start, step, 17), 6.0, 20.0, -1);
  kap_acq_search_run(&snap, code, start, step, 29, 2, -1, &search);
  CHECK(search.best_bin == 17, "best bin %d", search.best_bin);
  CHECK(search.peak[search.best_bin].tau == 613, "peak index %d", search.peak[search.best_bin].tau);
  CHECK(search.peak_margin > 0.05 && search.best_margin > 0.05, "clear peak (%.3f, %.3f)",
        search.peak_margin, search.best_margin);
  CHECK(search.e_c.e_c >= 10 && search.e_c.e_c <= 16, "code exponent %d", search.e_c.e_c);

  // Direct circular correlation of the first two frames at three delays
  uint32_t w = kap_acq_bin_word(start, step, 17);
  double scale = ldexp(1.0, 10 - 2 * search.exponent);
  int delays[3] = {613, 614, 1500};
  for (int d = 0; d < 3; d++) {
    double total = 0.0;
    for (int m = 0; m < 2; m++) {
      double re = 0.0, im = 0.0;
      for (int k = 0; k < KAP_ACQ_FRAME; k++) {
        int64_t yi, yq;
        int n = m * KAP_ACQ_FRAME + k;
        kap_acq_rotate(snap.i[n], snap.q[n], (uint32_t)k * w, &yi, &yq);
        int r = replica[((k - delays[d]) % KAP_ACQ_FRAME + KAP_ACQ_FRAME) % KAP_ACQ_FRAME];
        re += (double)(r * yi);
        im += (double)(r * yq);
      }
      total += re * re + im * im;
    }
    double got = search.sums[17 * KAP_ACQ_FRAME + delays[d]];
    CHECK(fabs(got - total * scale) <= 1e-6 * fmax(1.0, total * scale), "delay %d: %g against %g",
          delays[d], got, total * scale);
  }

  uint32_t chip, frac;
  kap_acq_code_phase(613, 1023, &chip, &frac);
  CHECK(chip == (uint32_t)((2048 - 613) * 1023 / 2048), "code phase chip %u", chip);
  kap_acq_search_free(&search);
  end("coarse search");
}

static void test_fine(void) {
  kap_code_cfg cfg;
  kap_acq_fine fine;
  uint32_t w_b = 0x00300000u;

  begin("fine stage");
  kap_code_gps(9, &cfg);
  const kap_code_table *code = kap_code_get(&cfg);

  // Residual of 5 steps above the bin, with a data flip at 6.1 ms
  make_signal(code, 100, (double)w_b + 5.0 * KAP_ACQ_FINE_STEP_WORDS, 8.0, 10.0, 12493);
  kap_acq_fine_run(&snap, code, w_b, 100, snap.e_f, &fine);
  CHECK(fine.bin_signed == 5, "fine bin %d, expected 5", fine.bin_signed);
  CHECK(kap_acq_fine_accepts(&fine, 5) && !kap_acq_fine_accepts(&fine, 7), "tolerance window");
  CHECK(kap_acq_fine_sign_changes(&fine) == 1, "one data flip seen, %d counted",
        kap_acq_fine_sign_changes(&fine));

  make_signal(code, 100, (double)w_b - 9.0 * KAP_ACQ_FINE_STEP_WORDS, 8.0, 10.0, -1);
  kap_acq_fine_run(&snap, code, w_b, 100, snap.e_f, &fine);
  CHECK(fine.bin == 256 - 9 && fine.bin_signed == -9, "negative fine bin %d", fine.bin_signed);
  CHECK(kap_acq_fine_sign_changes(&fine) == 0, "no data flip");
  end("fine stage");
}

static void test_result_words(void) {
  uint32_t w[8] = {0, 0x89ABCDEFu, 0x01F50123u, 0x80000000u, 0xFFF00000u, 1000u, 500u, 0};
  kap_acq_result r;
  begin("result words");
  w[0] = (0x2Au << 24) | (0x13u << 16) | (0x0Fu << 8) | (0x3u << 4) | 0x7u;
  w[7] = (0x1Cu << 24) | (0xF6u << 16) | (9u << 11) | 0x7FFu;
  kap_acq_result_unpack(w, &r);
  CHECK(r.valid && r.detected && r.fine && r.era == 3 && r.entry == 15 && r.bin == 19 && r.tag == 42,
        "word 0");
  CHECK(r.t_s == 0x012389ABCDEFull && r.chip == 0x1F5, "T_s and chip");
  CHECK(r.tau == 2047 && r.e_c == 9 && r.fine_bin == -10 && r.e_f == -4, "word 7");
  end("result words");
}

static void test_halvings(void) {
  begin("FFT halving schedule");

  // Worked cases of the specification
  uint32_t inverse = kap_acq_halving_stages(KAP_ACQ_INVERSE_HALVINGS, KAP_ACQ_FRAME_STAGES);
  uint32_t fine = kap_acq_halving_stages(KAP_ACQ_FINE_HALVINGS, KAP_ACQ_FINE_STAGES);
  CHECK(inverse == 0x2ABu, "inverse frame halves at 0x%03x, not stages 0, 1, 3, 5, 7, 9", inverse);
  CHECK(fine == 0x5Fu, "fine frame halves at 0x%02x, not stages 0 to 4 and 6", fine);
  CHECK(kap_acq_halving_stages(1, 11) == 0x200u, "one halving at 0x%03x, not stage 9",
        kap_acq_halving_stages(1, 11));
  CHECK(kap_acq_halving_stages(11, 11) == 0x7FFu, "every stage");
  CHECK(kap_acq_halving_stages(0, 11) == 0u, "no stage");

  // Every count lands on exactly that many stages
  for (int stages = KAP_ACQ_FINE_STAGES; stages <= KAP_ACQ_FRAME_STAGES; stages += 3) {
    for (int h = 0; h <= stages; h++) {
      uint32_t mask = kap_acq_halving_stages(h, stages);
      CHECK(kap_acq_halving_count(mask) == h, "%d of %d stages: %d halvings", h, stages,
            kap_acq_halving_count(mask));
      CHECK(mask < (1u << stages), "%d of %d stages: mask 0x%x", h, stages, mask);
    }
  }

  // The sums keep the scale 2^(10 - 2E) for every pair of exponents
  for (int e_f = -4; e_f <= 11; e_f++) {
    for (int e_c = 0; e_c <= 16; e_c++) {
      double want = ldexp(1.0, 10 - 2 * (e_f + e_c));
      CHECK(kap_acq_sum_scale(e_f, e_c) == want, "E_f %d E_c %d: scale %g", e_f, e_c,
            kap_acq_sum_scale(e_f, e_c));
    }
  }
  end("FFT halving schedule");
}

int main(void) {
  kap_acq_tables_init();
  test_tables();
  test_fixed_point();
  test_front_by_hand();
  test_front_mixing();
  test_snapshot();
  test_replica();
  test_fft();
  test_halvings();
  test_peak_rules();
  test_search();
  test_fine();
  test_result_words();
  printf("%s acquisition model self-test: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
