// Self-test of the interference mitigation model against hand-worked cases

#include <math.h>
#include <stdio.h>
#include <string.h>

#include "kap_imf_model.h"
#include "kap_selftest.h"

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
    if (n == 0) {
      CHECK(m.stage[0].za_i == 16384 * 256 && m.stage[0].za_q == 0, "load: za (%d, %d), expected Z << 8",
            m.stage[0].za_i, m.stage[0].za_q);
    }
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
      // p = (-1088, 2048), za += (p << 22) >>> (0 + 4 + 15) = p << 3 = (-8704, 16384),
      // so za = (4185600, 16384) and z = (16350, 64)
      CHECK(m.stage[0].y1_i == 52 && m.stage[0].y1_q == 8, "step 17 y1 (%lld, %lld)",
            (long long)m.stage[0].y1_i, (long long)m.stage[0].y1_q);
      CHECK(m.after_stage1.word_i == 4 && m.after_stage1.word_q == 40 && m.after_stage1.filtered,
            "step 17 e (%d, %d)", m.after_stage1.word_i, m.after_stage1.word_q);
      CHECK(m.stage[0].za_i == 4185600 && m.stage[0].za_q == 16384, "step 17 za (%d, %d)", m.stage[0].za_i,
            m.stage[0].za_q);
      CHECK(m.stage[0].z_i == 16350 && m.stage[0].z_q == 64, "step 17 z (%d, %d)", m.stage[0].z_i,
            m.stage[0].z_q);
    }
    if (n == 19) CHECK((r & KAP_IMF_OUT) && out_i == 3 && out_q == -2, "output 0 (%d, %d)", out_i, out_q);
    // e = (4, 40) at unity gain: (4 x 2048 + 2^14) >>> 15 = 0, (40 x 2048 + 2^14) >>> 15 = 3
    if (n == 20) CHECK((r & KAP_IMF_OUT) && out_i == 0 && out_q == 3, "output 1 (%d, %d)", out_i, out_q);
  }
  end("one notch step worked by hand");
}

// Stage 1 forced with the given stage word and start zero, samples 0 and 1 given and zeros
// after, run up to and including step 17, where stage 1 takes its first update on sample 1
static void notch_pair(kap_imf_model *m, uint32_t stage, uint32_t zero, int i0, int q0, int i1, int q1) {
  kap_imf_init(m);
  uint32_t cfg[9];
  kap_imf_reset_cfg(cfg);
  cfg[KAP_IMF_CFG_CTRL] = (10u << 8) | (KAP_IMF_MODE_FORCED << 2);
  cfg[KAP_IMF_CFG_N1_CFG] = stage;
  cfg[KAP_IMF_CFG_N1_Z] = zero;
  kap_imf_load(m, cfg, 1);
  int out_i = 0, out_q = 0;
  for (int n = 0; n < 18; n++) {
    int in_i = n == 0 ? i0 : n == 1 ? i1 : 0;
    int in_q = n == 0 ? q0 : n == 1 ? q1 : 0;
    kap_imf_step(m, in_i, in_q, &out_i, &out_q);
  }
}

static void test_notch_small_step(void) {
  begin("a step below half an LSB of za rounds to 0");
  kap_imf_model m;
  // M = 9, MU = 15, z = 1.0
  notch_pair(&m, 0x183004F9u, 0x00004000u, 3, -2, 1, 2);
  // x = (16, 32), y1p = (48, -32), w = (48, -32), wm = (0, -1), y1 = (64, 1), e = (16, 33),
  // p = (-288, 2096), s = 15 + 18 + 15 = 48, (p << 22) / 2^48 = p / 2^26 = (-0.000004, 0.00003)
  // rounds to (0, 0). A floor would give (-1, 0) and walk za down by an LSB at every step.
  CHECK(m.stage[0].y1_i == 64 && m.stage[0].y1_q == 1, "step 17 y1 (%lld, %lld)", (long long)m.stage[0].y1_i,
        (long long)m.stage[0].y1_q);
  CHECK(m.after_stage1.word_i == 16 && m.after_stage1.word_q == 33, "step 17 e (%d, %d)", m.after_stage1.word_i,
        m.after_stage1.word_q);
  CHECK(m.stage[0].za_i == 4194304 && m.stage[0].za_q == 0, "step 17 za (%d, %d)", m.stage[0].za_i,
        m.stage[0].za_q);
  CHECK(m.stage[0].z_i == 16384 && m.stage[0].z_q == 0, "step 17 z (%d, %d)", m.stage[0].z_i, m.stage[0].z_q);
  CHECK(m.flags == 0, "flags %#x", m.flags);
  end("a step below half an LSB of za rounds to 0");
}

static void test_notch_rounded_step(void) {
  begin("the notch step is rounded to nearest");
  kap_imf_model m;
  // Same samples as the step worked by hand: p = (-1088, 2048) at step 17, z = 1.0 before.
  // MU = 10: s = 29, p / 2^7 = (-8.5, 16), a half rounds up to -8 (a floor gives -9)
  notch_pair(&m, 0x183004A2u, 0x00004000u, 3, -2, 1, 2);
  CHECK(m.after_stage1.word_i == 4 && m.after_stage1.word_q == 40, "MU 10: step 17 e (%d, %d)",
        m.after_stage1.word_i, m.after_stage1.word_q);
  CHECK(m.stage[0].za_i == 4194296 && m.stage[0].za_q == 16, "MU 10: step 17 za (%d, %d), expected (4194296, 16)",
        m.stage[0].za_i, m.stage[0].za_q);
  CHECK(m.stage[0].z_i == 16383 && m.stage[0].z_q == 0, "MU 10: step 17 z (%d, %d)", m.stage[0].z_i,
        m.stage[0].z_q);
  // MU = 11: p / 2^8 = (-4.25, 8) rounds to (-4, 8) (a floor gives -5)
  notch_pair(&m, 0x183004B2u, 0x00004000u, 3, -2, 1, 2);
  CHECK(m.stage[0].za_i == 4194300 && m.stage[0].za_q == 8, "MU 11: step 17 za (%d, %d), expected (4194300, 8)",
        m.stage[0].za_i, m.stage[0].za_q);
  // MU = 13: p / 2^10 = (-1.0625, 2) rounds to (-1, 2) (a floor gives -2)
  notch_pair(&m, 0x183004D2u, 0x00004000u, 3, -2, 1, 2);
  CHECK(m.stage[0].za_i == 4194303 && m.stage[0].za_q == 2, "MU 13: step 17 za (%d, %d), expected (4194303, 2)",
        m.stage[0].za_i, m.stage[0].za_q);
  CHECK(m.flags == 0, "flags %#x", m.flags);
  end("the notch step is rounded to nearest");
}

static void test_zero_bound_reject(void) {
  begin("an update that leaves the unit circle is rejected");
  kap_imf_model m;
  // M = 2, MU = 0, z = 1.0. x = (16, 0) then (112, 0): w = y1p = (16, 0), wm = (4, 0),
  // y1 = (124, 0), e = (108, 0), p = (1728, 0), step p << 3 = (13824, 0).
  // zn = (4208128, 0), c = (16438, 0), |c|^2 > 2^28 = |z|^2, so za keeps 1.0 << 8.
  notch_pair(&m, 0x18300402u, 0x00004000u, 1, 0, 7, 0);
  CHECK(m.stage[0].y1_i == 124 && m.stage[0].y1_q == 0, "step 17 y1 (%lld, %lld)", (long long)m.stage[0].y1_i,
        (long long)m.stage[0].y1_q);
  CHECK(m.after_stage1.word_i == 108 && m.after_stage1.word_q == 0, "step 17 e (%d, %d)", m.after_stage1.word_i,
        m.after_stage1.word_q);
  CHECK(m.stage[0].za_i == 4194304 && m.stage[0].za_q == 0, "step 17 za (%d, %d), expected unchanged",
        m.stage[0].za_i, m.stage[0].za_q);
  CHECK(m.stage[0].z_i == 16384 && m.stage[0].z_q == 0, "step 17 z (%d, %d)", m.stage[0].z_i, m.stage[0].z_q);
  CHECK(m.flags == 0, "a rejected update set flags %#x", m.flags);

  // From z = (16383, 0), just inside, w = (15, 0) and the step is (13952, 0): zn = (4208000, 0),
  // c = (16437, 0) is outside and beyond |z|^2, so it is rejected too. From z = 0.9 it is taken.
  notch_pair(&m, 0x18300402u, 0x00003FFFu, 1, 0, 7, 0);
  CHECK(m.stage[0].za_i == 16383 * 256 && m.stage[0].za_q == 0, "from 16383: za (%d, %d), expected unchanged",
        m.stage[0].za_i, m.stage[0].za_q);
  notch_pair(&m, 0x18300402u, 0x0000399Au, 1, 0, 7, 0);
  // z = 14746: w = (16 x 14746) >>> 14 = 14, wm = 3, e = (109, 0), p = (1744, 0), step 13952
  CHECK(m.stage[0].za_i == 14746 * 256 + 13952 && m.stage[0].za_q == 0, "from 0.9: za (%d, %d), expected %d",
        m.stage[0].za_i, m.stage[0].za_q, 14746 * 256 + 13952);
  CHECK(m.stage[0].z_i == 14800 && m.stage[0].z_q == 0, "from 0.9: z (%d, %d)", m.stage[0].z_i, m.stage[0].z_q);
  end("an update that leaves the unit circle is rejected");
}

static void test_zero_clamp_flag(void) {
  begin("a clamp of za sets the flag whether or not the update is taken");
  kap_imf_model m;
  // M = 2, MU = 0, start zero (32767, 0), twice outside. x = (16, 0) then (112, 0):
  // w = (16 x 32767) >>> 14 = (31, 0), wm = (7, 0), y1 = (136, 0), e = (105, 0),
  // p = (1680, 0), za + (p << 3) = 8388352 + 13440 clamps to 8388607, c = (32767, 0) = z,
  // so |c|^2 = |z|^2: taken, za = 8388607, z stays 32767 and flag Z1 is set by the clamp
  notch_pair(&m, 0x18300402u, 0x00007FFFu, 1, 0, 7, 0);
  CHECK(m.after_stage1.word_i == 105 && m.after_stage1.word_q == 0, "step 17 e (%d, %d)", m.after_stage1.word_i,
        m.after_stage1.word_q);
  CHECK(m.stage[0].za_i == 8388607 && m.stage[0].za_q == 0, "step 17 za (%d, %d), expected (8388607, 0)",
        m.stage[0].za_i, m.stage[0].za_q);
  CHECK(m.stage[0].z_i == 32767 && m.stage[0].z_q == 0, "step 17 z (%d, %d)", m.stage[0].z_i, m.stage[0].z_q);
  CHECK(m.flags == KAP_IMF_FLAG_Z1, "flags %#x, expected Z1 alone", m.flags);

  // From (32760, 0) w and e are the same, 8386560 + 13440 clamps to 8388607 again, and
  // c = (32767, 0) is now beyond |z|^2: rejected, za keeps 32760 << 8, flag Z1 still set
  notch_pair(&m, 0x18300402u, 0x00007FF8u, 1, 0, 7, 0);
  CHECK(m.after_stage1.word_i == 105 && m.after_stage1.word_q == 0, "from 32760: step 17 e (%d, %d)",
        m.after_stage1.word_i, m.after_stage1.word_q);
  CHECK(m.stage[0].za_i == 32760 * 256 && m.stage[0].za_q == 0, "from 32760: za (%d, %d), expected unchanged",
        m.stage[0].za_i, m.stage[0].za_q);
  CHECK(m.flags == KAP_IMF_FLAG_Z1, "from 32760: flags %#x, expected Z1 alone", m.flags);
  end("a clamp of za sets the flag whether or not the update is taken");
}

// Steps below one LSB of z leave c = z. With |c|^2 = |z|^2 taken they build up in za,
// where a strict bound would freeze a start zero outside the circle.
static void test_zero_outside_sub_lsb(void) {
  begin("a step below one LSB of z outside the circle is taken");
  kap_imf_model m;
  // M = 2, MU = 7, start zero (-16500, 0). x = (16, 0) then (16, 0):
  // w = (16 x -16500) >>> 14 = (-17, 0), wm = (-5, 0), y1 = (4, 0), e = (21, 0),
  // p = (336, 0), s = 7 + 4 + 15 = 26, step (p << 22) >>> 26 = (21, 0) inwards.
  // zn = (-4223979, 0), c = (-16500, 0) = z and |c|^2 = 16500^2 > 2^28, so zn is taken.
  notch_pair(&m, 0x18300472u, 0x0000BF8Cu, 1, 0, 1, 0);
  CHECK(m.stage[0].y1_i == 4 && m.stage[0].y1_q == 0, "step 17 y1 (%lld, %lld)", (long long)m.stage[0].y1_i,
        (long long)m.stage[0].y1_q);
  CHECK(m.after_stage1.word_i == 21 && m.after_stage1.word_q == 0, "step 17 e (%d, %d)", m.after_stage1.word_i,
        m.after_stage1.word_q);
  CHECK(m.stage[0].za_i == -4223979 && m.stage[0].za_q == 0, "step 17 za (%d, %d), expected (-4223979, 0)",
        m.stage[0].za_i, m.stage[0].za_q);
  CHECK(m.stage[0].z_i == -16500 && m.stage[0].z_q == 0, "step 17 z (%d, %d)", m.stage[0].z_i, m.stage[0].z_q);
  CHECK(m.flags == 0, "flags %#x", m.flags);
  end("a step below one LSB of z outside the circle is taken");
}

static void test_zero_outside_inwards(void) {
  begin("a start zero outside the circle moves inwards");
  kap_imf_model m;
  // M = 2, MU = 0, start zero (16500, 0). x = (16, 0) then (-128, 0):
  // w = (16 x 16500) >>> 14 = (16, 0), wm = (4, 0), y1 = (-116, 0), e = (-132, 0),
  // p = (-2112, 0), step p << 3 = (-16896, 0), zn = (4207104, 0), c = (16434, 0).
  // |c|^2 is above 2^28 but below |z|^2 = 16500^2, so zn is taken.
  notch_pair(&m, 0x18300402u, 0x00004074u, 1, 0, -8, 0);
  CHECK(m.stage[0].y1_i == -116 && m.stage[0].y1_q == 0, "step 17 y1 (%lld, %lld)", (long long)m.stage[0].y1_i,
        (long long)m.stage[0].y1_q);
  CHECK(m.after_stage1.word_i == -132 && m.after_stage1.word_q == 0, "step 17 e (%d, %d)", m.after_stage1.word_i,
        m.after_stage1.word_q);
  CHECK(m.stage[0].za_i == 4207104 && m.stage[0].za_q == 0, "step 17 za (%d, %d), expected (4207104, 0)",
        m.stage[0].za_i, m.stage[0].za_q);
  CHECK(m.stage[0].z_i == 16434 && m.stage[0].z_q == 0, "step 17 z (%d, %d)", m.stage[0].z_i, m.stage[0].z_q);
  CHECK(m.flags == 0, "flags %#x", m.flags);

  // From there an outward step is rejected: with x = (112, 0) after (16, 0) the step is
  // (+13824, 0) as above, c = (16488, 0) is outside and beyond |z|^2
  notch_pair(&m, 0x18300402u, 0x00004032u, 1, 0, 7, 0);
  CHECK(m.stage[0].za_i == 0x4032 * 256 && m.stage[0].za_q == 0, "outward from 16434: za (%d, %d)",
        m.stage[0].za_i, m.stage[0].za_q);
  end("a start zero outside the circle moves inwards");
}

static void test_zero_saturation(void) {
  begin("za saturates at 24 bits and z follows");
  kap_imf_model m;
  kap_imf_init(&m);
  uint32_t cfg[9];
  kap_imf_reset_cfg(cfg);
  // Stage 1 forced, M = 2, MU = 0, start zero (32767, -32768), the corner of the range
  cfg[KAP_IMF_CFG_CTRL] = (10u << 8) | (KAP_IMF_MODE_FORCED << 2);
  cfg[KAP_IMF_CFG_N1_CFG] = 0x18300402u;
  cfg[KAP_IMF_CFG_N1_Z] = 0x80007FFFu;
  kap_imf_load(&m, cfg, 1);
  int out_i = 0, out_q = 0;
  int saw_clamp = 0;
  for (int n = 0; n < 400; n++) {
    kap_imf_step(&m, next_sample(), next_sample(), &out_i, &out_q);
    const kap_imf_stage *st = &m.stage[0];
    CHECK(st->za_i >= -(1 << 23) && st->za_i < (1 << 23) && st->za_q >= -(1 << 23) && st->za_q < (1 << 23),
          "step %d za (%d, %d) out of 24 bits", n, st->za_i, st->za_q);
    CHECK(st->z_i == (int32_t)kap_imf_shift(st->za_i, 8) && st->z_q == (int32_t)kap_imf_shift(st->za_q, 8),
          "step %d z is not za >>> 8", n);
    if (st->za_i == (1 << 23) - 1 || st->za_q == -(1 << 23)) saw_clamp = 1;
  }
  CHECK(saw_clamp && (m.flags & KAP_IMF_FLAG_Z1), "no clamp of za seen (flags %#x)", m.flags);
  end("za saturates at 24 bits and z follows");
}

static void test_zero_off(void) {
  begin("mode off holds za at 0");
  kap_imf_model m;
  kap_imf_init(&m);
  uint32_t cfg[9];
  kap_imf_reset_cfg(cfg);
  cfg[KAP_IMF_CFG_CTRL] = (6u << 8) | (KAP_IMF_MODE_MONITOR << 2);
  kap_imf_load(&m, cfg, 1);
  int out_i = 0, out_q = 0;
  for (int n = 0; n < 200; n++) kap_imf_step(&m, next_sample(), next_sample(), &out_i, &out_q);
  CHECK(m.stage[0].za_i != 16384 * 256 || m.stage[0].za_q != 0, "monitor stage never moved");
  cfg[KAP_IMF_CFG_CTRL] = (6u << 8);
  kap_imf_load(&m, cfg, 2);
  for (int n = 0; n < 200; n++) {
    kap_imf_step(&m, next_sample(), next_sample(), &out_i, &out_q);
    CHECK(m.stage[0].za_i == 0 && m.stage[0].za_q == 0 && m.stage[0].z_i == 0 && m.stage[0].z_q == 0,
          "off stage at step %d: za (%d, %d)", n, m.stage[0].za_i, m.stage[0].za_q);
  }
  end("mode off holds za at 0");
}

// An auto stage whose kept hold count is above a newly loaded H releases at the next
// window that counts
static void test_hold_release(void) {
  begin("auto stage releases once the hold count is H or more");
  kap_imf_model m;
  kap_imf_init(&m);
  uint32_t cfg[9];
  kap_imf_reset_cfg(cfg);
  // Forced first, so that the auto stage starts engaged. With R_ON = R_OFF = 2.0 white
  // noise, which the stage hardly changes, counts in the hold count every window.
  cfg[KAP_IMF_CFG_CTRL] = (6u << 8) | (KAP_IMF_MODE_FORCED << 2);
  cfg[KAP_IMF_CFG_N1_CFG] = 0x20200F22u;
  kap_imf_load(&m, cfg, 1);
  int out_i = 0, out_q = 0;
  int load_step = -1;
  int windows_after = 0;
  int released_at = -1;
  for (int n = 0; n < 64 * 12; n++) {
    if (n == 64) {
      cfg[KAP_IMF_CFG_CTRL] = (6u << 8) | (KAP_IMF_MODE_AUTO << 2);
      kap_imf_load(&m, cfg, 2);
    }
    // Three windows counted with H = 15, then H = 2 loaded mid-window
    if (n == 64 + 3 * 64 + 10) {
      CHECK(m.stage[0].engaged && m.stage[0].hold == 3, "before H = 2: engaged %d, hold %d", m.stage[0].engaged,
            m.stage[0].hold);
      cfg[KAP_IMF_CFG_N1_CFG] = 0x20200222u;
      kap_imf_load(&m, cfg, 3);
      load_step = n;
    }
    unsigned r = kap_imf_step(&m, next_sample(), next_sample(), &out_i, &out_q);
    if (n == load_step) {
      CHECK(m.stage[0].engaged && m.stage[0].hold == 3, "load keeps engaged %d, hold %d", m.stage[0].engaged,
            m.stage[0].hold);
    }
    if (r & KAP_IMF_WINDOW) {
      uint32_t stat[16];
      unsigned events;
      kap_imf_status(&m, stat, &events);
      kap_imf_events_taken(&m);
      if (load_step < 0) {
        CHECK(!(events & KAP_IMF_EVENT_RELEASE1), "release with H = 15 at window %u", stat[KAP_IMF_STAT_WINDOW]);
      } else if (n > load_step) {
        windows_after++;
        if ((events & KAP_IMF_EVENT_RELEASE1) && released_at < 0) released_at = windows_after;
      }
    }
  }
  // The first window after the load counts (hold 4, at least H = 2) and releases
  CHECK(released_at == 1, "released at window %d after the load", released_at);
  CHECK(!m.stage[0].engaged || m.stage[0].hold < 2, "engaged %d, hold %d at the end", m.stage[0].engaged,
        m.stage[0].hold);
  end("auto stage releases once the hold count is H or more");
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
  test_notch_small_step();
  test_notch_rounded_step();
  test_zero_bound_reject();
  test_zero_clamp_flag();
  test_zero_outside_sub_lsb();
  test_zero_outside_inwards();
  test_zero_saturation();
  test_zero_off();
  test_hold_release();
  test_blanker();
  test_adaptive_threshold();
  if (failures) {
    printf("FAIL %d checks\n", failures);
    return 1;
  }
  printf("PASS interference mitigation model self-test\n");
  return 0;
}
