// Self-test of the interference mitigation model against hand-worked cases

#include <math.h>
#include <stdio.h>
#include <string.h>

#include "kap_imf_model.h"

static int failures;

#define CHECK(cond, ...)   \
  do {                     \
    if (!(cond)) {         \
      printf("  FAIL: ");  \
      printf(__VA_ARGS__); \
      printf("\n");        \
      failures++;          \
    }                      \
  } while (0)

static int group_start;

static void begin(const char *name) {
  printf("%s\n", name);
  group_start = failures;
}

static void end(const char *name) {
  printf("%s %s\n", failures == group_start ? "PASS" : "FAIL", name);
}

static uint32_t lcg = 12345;

static int next_sample(void) {
  lcg = lcg * 1103515245u + 12345u;
  return (int)((lcg >> 16) % 16) - 8;
}

static void test_gain_table(void) {
  begin("gain table is round(128 x 2^(i/8))");
  for (int i = 0; i < 8; i++) {
    unsigned expect = (unsigned)floor(128.0 * pow(2.0, i / 8.0) + 0.5);
    CHECK(kap_imf_gain_table[i] == expect, "G[%d] = %u, expected %u", i, kap_imf_gain_table[i], expect);
  }
  // Unity at g = 32 for every unfiltered word
  for (int s = -8; s <= 7; s++) {
    int saturated = 0;
    int q = kap_imf_requant(16 * s, 32, &saturated);
    CHECK(q == s && !saturated, "g = 32 maps %d to %d", s, q);
  }
  // One step is 2^(1/8): 16 x 7 at g = 40 (twice unity) saturates to 7, -8 x 2 to -8
  int saturated = 0;
  CHECK(kap_imf_requant(16 * 3, 40, &saturated) == 6 && !saturated, "g = 40 doubles 3");
  CHECK(kap_imf_requant(16 * 7, 40, &saturated) == 7 && saturated, "g = 40 saturates 7");
  saturated = 0;
  CHECK(kap_imf_requant(16 * -8, 40, &saturated) == -8 && saturated, "g = 40 saturates -8");
  saturated = 0;
  CHECK(kap_imf_requant(16 * 5, 24, &saturated) == 3, "g = 24 halves 5 to 2.5, rounded up to 3");
  CHECK(kap_imf_requant(16 * -5, 24, &saturated) == -2, "g = 24 halves -5 to -2.5, rounded up to -2");
  end("gain table is round(128 x 2^(i/8))");
}

static void test_lg(void) {
  begin("LG in eighths of an octave");
  static const struct {
    uint64_t x;
    int lg;
  } cases[] = {{0, 0},   {1, 0},    {2, 8},    {3, 12},   {12, 28},         {255, 63},
               {256, 64}, {1000, 79}, {1u << 20, 160}, {((uint64_t)1 << 39) + ((uint64_t)1 << 38), 316}};
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++)
    CHECK(kap_imf_lg(cases[k].x) == cases[k].lg, "LG(%llu) = %d, expected %d",
          (unsigned long long)cases[k].x, kap_imf_lg(cases[k].x), cases[k].lg);
  // J = (LG(S_in) - LG(S_out)) >>> 1 is four steps per octave
  CHECK((kap_imf_lg(4096) - kap_imf_lg(1024)) >> 1 == 8, "two octaves give J = 8");
  CHECK(kap_imf_shift(-9, 1) == -5 && kap_imf_shift(-1, 5) == -1 && kap_imf_shift(9, 1) == 4,
        ">>> is floor division");
  end("LG in eighths of an octave");
}

static void test_passthrough(void) {
  begin("reset state: output is input delayed by 19");
  kap_imf_model m;
  kap_imf_init(&m);
  int in_i[4000], in_q[4000];
  int outputs = 0;
  int windows = 0;
  for (int n = 0; n < 4000; n++) {
    in_i[n] = next_sample();
    in_q[n] = next_sample();
    // The core side sends the reset set after a reset; it changes nothing but the windows
    if (n == 3) {
      uint32_t cfg[9];
      kap_imf_reset_cfg(cfg);
      kap_imf_load(&m, cfg, 0);
    }
    int out_i = 99, out_q = 99;
    unsigned r = kap_imf_step(&m, in_i[n], in_q[n], &out_i, &out_q);
    if (n < 19) CHECK(!(r & KAP_IMF_OUT), "output at fill step %d", n);
    if (r & KAP_IMF_OUT) {
      CHECK(out_i == in_i[n - 19] && out_q == in_q[n - 19], "step %d: out (%d, %d), sample (%d, %d)", n,
            out_i, out_q, in_i[n - 19], in_q[n - 19]);
      outputs++;
    }
    if (r & KAP_IMF_WINDOW) {
      windows++;
      uint32_t stat[16];
      unsigned events;
      kap_imf_status(&m, stat, &events);
      // Window 0 starts at the load step 3, so windows of 1024 steps end at 3 + 1024 k - 1
      CHECK(n == 3 + 1024 * windows, "window %d complete at step %d", windows, n);
      CHECK(stat[KAP_IMF_STAT_WINDOW] == (uint32_t)windows, "window count %u", stat[KAP_IMF_STAT_WINDOW]);
      CHECK(stat[KAP_IMF_STAT_APPLY] == 0x10, "apply word %#x", stat[KAP_IMF_STAT_APPLY]);
      CHECK(stat[KAP_IMF_STAT_APPLY_COUNT] == (uint32_t)(3 - 19), "apply count %#x",
            stat[KAP_IMF_STAT_APPLY_COUNT]);
      CHECK(stat[KAP_IMF_STAT_GAIN] >> 8 == ((uint32_t)stat[KAP_IMF_STAT_GAIN] >> 16 << 8 | 32),
            "gain word %#x", stat[KAP_IMF_STAT_GAIN]);
      CHECK(stat[KAP_IMF_STAT_THR] == 256 && events == 0 && stat[KAP_IMF_STAT_FLAGS] == 0,
            "threshold %u, events %#x, flags %#x", stat[KAP_IMF_STAT_THR], events,
            stat[KAP_IMF_STAT_FLAGS]);
      CHECK(stat[KAP_IMF_STAT_N1_Z] == 0 && stat[KAP_IMF_STAT_N2_Z] == 0, "zeros held at 0");
      CHECK(stat[KAP_IMF_STAT_N1_PIN] == stat[KAP_IMF_STAT_N1_POUT], "stage 1 off: P_in = P_out");
    }
  }
  CHECK(outputs == 4000 - 19, "%d outputs", outputs);
  CHECK(windows == 3, "%d windows", windows);
  CHECK(kap_imf_steps(&m) == 4000, "steps %llu", (unsigned long long)kap_imf_steps(&m));
  end("reset state: output is input delayed by 19");
}

static void test_notch_step(void) {
  begin("one notch step worked by hand");
  kap_imf_model m;
  kap_imf_init(&m);
  uint32_t cfg[9];
  kap_imf_reset_cfg(cfg);
  // Stage 1 forced, M = 2, MU = 0, z = 1.0
  cfg[KAP_IMF_CFG_CTRL] = (10u << 8) | (KAP_IMF_MODE_FORCED << 2);
  cfg[KAP_IMF_CFG_N1_CFG] = 0x18300402u;
  cfg[KAP_IMF_CFG_N1_Z] = 0x00004000u;
  kap_imf_load(&m, cfg, 1);
  int out_i = 0, out_q = 0;
  for (int n = 0; n < 40; n++) {
    int in_i = n == 0 ? 3 : n == 1 ? 1 : 0;
    int in_q = n == 0 ? -2 : n == 1 ? 2 : 0;
    unsigned r = kap_imf_step(&m, in_i, in_q, &out_i, &out_q);
    if (n == 16) {
      // y1p = 0: y1 = e = x = (48, -32), z holds
      CHECK(m.stage[0].y1_i == 48 && m.stage[0].y1_q == -32, "step 16 y1 (%lld, %lld)",
            (long long)m.stage[0].y1_i, (long long)m.stage[0].y1_q);
      CHECK(m.stage[0].z_i == 16384 && m.stage[0].z_q == 0, "step 16 z (%d, %d)", m.stage[0].z_i,
            m.stage[0].z_q);
      CHECK(m.stage[0].pexp == 15, "Pexp after the load %d", m.stage[0].pexp);
    }
    if (n == 17) {
      // x = (16, 32), w = (48, -32), wm = (12, -8), y1 = (52, 8), e = (4, 40),
      // p = (-1088, 2048), z += p >>> 3
      CHECK(m.stage[0].y1_i == 52 && m.stage[0].y1_q == 8, "step 17 y1 (%lld, %lld)",
            (long long)m.stage[0].y1_i, (long long)m.stage[0].y1_q);
      CHECK(m.after_stage1.word_i == 4 && m.after_stage1.word_q == 40 && m.after_stage1.filtered,
            "step 17 e (%d, %d)", m.after_stage1.word_i, m.after_stage1.word_q);
      CHECK(m.stage[0].z_i == 16248 && m.stage[0].z_q == 256, "step 17 z (%d, %d)", m.stage[0].z_i,
            m.stage[0].z_q);
    }
    if (n == 19) CHECK((r & KAP_IMF_OUT) && out_i == 3 && out_q == -2, "output 0 (%d, %d)", out_i, out_q);
    // e = (4, 40) at unity gain: (4 x 2048 + 2^14) >>> 15 = 0, (40 x 2048 + 2^14) >>> 15 = 3
    if (n == 20) CHECK((r & KAP_IMF_OUT) && out_i == 0 && out_q == 3, "output 1 (%d, %d)", out_i, out_q);
  }
  end("one notch step worked by hand");
}

static void test_blanker(void) {
  begin("blanker: one pulse, PRE and POST");
  kap_imf_model m;
  kap_imf_init(&m);
  uint32_t cfg[9];
  kap_imf_reset_cfg(cfg);
  cfg[KAP_IMF_CFG_CTRL] = (6u << 8) | 1u;
  // W = 2, N = 2, PRE = 1, POST = 2
  cfg[KAP_IMF_CFG_BLANK] = (2u << 24) | (1u << 16) | (2u << 8) | 2u;
  cfg[KAP_IMF_CFG_BLANK_LIMIT] = 15;
  kap_imf_load(&m, cfg, 5);
  int out_i = 0, out_q = 0;
  int zeros = 0;
  for (int n = 0; n < 64 + 20; n++) {
    // Samples 30 and 31 are above 256/16 = 16 (m = 21), so det[31] = 1 alone
    int big = (n == 30 || n == 31);
    int in_i = big ? 7 : 1;
    int in_q = big ? 7 : 1;
    unsigned r = kap_imf_step(&m, in_i, in_q, &out_i, &out_q);
    if ((r & KAP_IMF_OUT) && out_i == 0 && out_q == 0) {
      int j = n - 19;
      CHECK(j >= 30 && j <= 33, "sample %d blanked", j);
      zeros++;
    }
    if (r & KAP_IMF_WINDOW) {
      uint32_t stat[16];
      unsigned events;
      kap_imf_status(&m, stat, &events);
      CHECK(n == 64, "window complete at step %d", n);
      CHECK(stat[KAP_IMF_STAT_BLANKED] == 4 && stat[KAP_IMF_STAT_PULSES] == 1, "blanked %u, pulses %u",
            stat[KAP_IMF_STAT_BLANKED], stat[KAP_IMF_STAT_PULSES]);
      // 256 x 4 > 15 x 64: over the limit
      CHECK(events == KAP_IMF_EVENT_BLANK_LIMIT, "events %#x", events);
      CHECK(stat[KAP_IMF_STAT_APPLY] == 0x15 && stat[KAP_IMF_STAT_APPLY_COUNT] == (uint32_t)-19,
            "apply %#x count %#x", stat[KAP_IMF_STAT_APPLY], stat[KAP_IMF_STAT_APPLY_COUNT]);
      kap_imf_events_taken(&m);
    }
  }
  // det[31] blanks every j with j - POST <= 31 <= j + PRE, samples 30 to 33
  CHECK(zeros == 4, "%d blanked samples", zeros);
  end("blanker: one pulse, PRE and POST");
}

static void test_adaptive_threshold(void) {
  begin("adaptive threshold grows by K/8 per window");
  kap_imf_model m;
  kap_imf_init(&m);
  uint32_t cfg[9];
  kap_imf_reset_cfg(cfg);
  cfg[KAP_IMF_CFG_CTRL] = (6u << 8) | 3u;
  cfg[KAP_IMF_CFG_BLANK_THR] = (24u << 16) | 100u;
  kap_imf_load(&m, cfg, 2);
  int out_i = 0, out_q = 0;
  // The step after a window end still uses the old threshold
  unsigned previous = 100;
  unsigned current = 100;
  int first_window = 1;
  for (int n = 0; n < 64 * 6 + 1; n++) {
    // m = 24 (16 m = 384): every sample above T while T < 384
    unsigned r = kap_imf_step(&m, -8, -8, &out_i, &out_q);
    if (r & KAP_IMF_WINDOW) {
      uint32_t stat[16];
      unsigned events;
      kap_imf_status(&m, stat, &events);
      unsigned clip_first = (first_window ? current : previous) < 384 ? (first_window ? current : previous) : 384;
      unsigned clip = current < 384 ? current : 384;
      unsigned sum = clip_first + 63 * clip;
      unsigned expect = (24 * (sum >> 6)) >> 3;
      if (expect < 100) expect = 100;
      CHECK(stat[KAP_IMF_STAT_THR] == expect, "window %u threshold %u, expected %u",
            stat[KAP_IMF_STAT_WINDOW], stat[KAP_IMF_STAT_THR], expect);
      previous = current;
      current = expect;
      first_window = 0;
    }
  }
  CHECK(current == 1152, "threshold settles at 3 x 384, is %u", current);
  end("adaptive threshold grows by K/8 per window");
}

int main(void) {
  test_gain_table();
  test_lg();
  test_passthrough();
  test_notch_step();
  test_blanker();
  test_adaptive_threshold();
  if (failures) {
    printf("FAIL %d checks\n", failures);
    return 1;
  }
  printf("PASS interference mitigation model self-test\n");
  return 0;
}
