// Loop processor reference model, exact to the bit

#include <math.h>
#include <stdio.h>
#include <string.h>

#include "kap_loop_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define MASK48 0xFFFFFFFFFFFFull
#define INC_LOW 0x01000000ll
#define INC_HIGH 0x1FFFFFFFll
#define CN0_OFFSET 7680
#define CN0_SCALE 771
#define CORDIC_STEPS 14

static const int32_t cordic_table[CORDIC_STEPS] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                                   81,   41,   20,   10,   5,   3,    1};

static const int32_t log_table[64] = {
    0,   23,  45,  68,  90,  111, 132, 153, 174, 194, 214, 234, 254, 273, 292, 311,
    330, 348, 366, 384, 402, 419, 436, 454, 470, 487, 504, 520, 536, 552, 568, 584,
    599, 614, 629, 644, 659, 674, 689, 703, 717, 731, 745, 759, 773, 787, 800, 813,
    827, 840, 853, 866, 879, 891, 904, 916, 929, 941, 953, 965, 977, 989, 1001, 1012};

// floor(a / 2^n) without relying on the compiler's shift of negative numbers
static int64_t asr(int64_t a, int n) { return a >= 0 ? a >> n : -((-(a + 1)) >> n) - 1; }

static int64_t clamp(int64_t v, int64_t low, int64_t high) {
  return v < low ? low : v > high ? high : v;
}

static int64_t wrap_signed(int64_t v, int bits) {
  uint64_t m = (1ull << bits) - 1u;
  uint64_t u = (uint64_t)v & m;
  return (u >> (bits - 1)) ? (int64_t)(u | ~m) : (int64_t)u;
}

static uint64_t wrap_unsigned(uint64_t v, int bits) { return v & ((1ull << bits) - 1u); }

static uint64_t magnitude(int64_t v) { return (uint64_t)(v < 0 ? -v : v); }

// Vectoring CORDIC: the angle, and the magnitude through mag
static int32_t cordic(int64_t x0, int64_t y0, int wide, int64_t *mag) {
  if (x0 == 0 && y0 == 0) {
    *mag = 0;
    return 0;
  }
  int64_t x = x0 < 0 ? -x0 : x0;
  int64_t y = x0 < 0 ? -y0 : y0;
  uint32_t z = (wide && x0 < 0) ? 0x8000u : 0u;
  for (int i = 0; i < CORDIC_STEPS; i++) {
    int64_t dx = asr(y, i);
    int64_t dy = asr(x, i);
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += (uint32_t)cordic_table[i];
    } else {
      x -= dx;
      y += dy;
      z -= (uint32_t)cordic_table[i];
    }
  }
  *mag = x;
  z &= 0xFFFFu;
  return z >= 0x8000u ? (int32_t)z - 0x10000 : (int32_t)z;
}

int32_t kap_loop_angle(int64_t x0, int64_t y0, int wide) {
  int64_t mag;
  return cordic(x0, y0, wide, &mag);
}

int64_t kap_loop_mag(int64_t x0, int64_t y0) {
  int64_t mag;
  cordic(x0, y0, 0, &mag);
  return mag;
}

// Restoring division, 16 quotient bits, for 0 <= n <= d
uint32_t kap_loop_div(uint64_t n, uint64_t d) {
  if (d == 0) return 0;
  uint64_t r = n;
  uint32_t q = 0;
  for (int k = 0; k < 16; k++) {
    r <<= 1;
    q <<= 1;
    if (r >= d) {
      r -= d;
      q += 1;
    }
  }
  return q;
}

// log2 in units of 2^-10 from the leading one and a 64-entry table
int32_t kap_loop_log(uint64_t x) {
  if (x == 0) return 0;
  int e = 63;
  while (!((x >> e) & 1u)) e--;
  uint64_t f = ((x << 6) >> e) - 64u;
  return 1024 * e + log_table[f];
}

uint16_t kap_loop_cn0(uint64_t p_acc, uint64_t n_acc) {
  int64_t s = (int64_t)p_acc - (int64_t)n_acc;
  if (s <= 0 || n_acc == 0) return 0;
  int64_t diff = (int64_t)kap_loop_log((uint64_t)s) - (int64_t)kap_loop_log(n_acc);
  return (uint16_t)clamp(asr(diff * CN0_SCALE, 10) + CN0_OFFSET, 0, 65535);
}

// Worked examples of the specification and the tables against their formulas
int kap_loop_examples(char *text, size_t length) {
  int errors = 0;
  text[0] = 0;
#define EXPECT(what, got, want)                                                  \
  if ((int64_t)(got) != (int64_t)(want)) {                                       \
    errors++;                                                                    \
    snprintf(text, length, "%s gives %lld, expected %lld", what, (long long)(got), \
             (long long)(want));                                                 \
  }
  EXPECT("ANGLE(3 x 2^20, 4 x 2^20)", kap_loop_angle(3 << 20, 4 << 20, 0), 9673);
  EXPECT("MAG(3 x 2^20, 4 x 2^20)", kap_loop_mag(3 << 20, 4 << 20), 8633766);
  EXPECT("narrow ANGLE(-3 x 2^20, 4 x 2^20)", kap_loop_angle(-(3 << 20), 4 << 20, 0), -9673);
  EXPECT("wide ANGLE(-3 x 2^20, 4 x 2^20)", kap_loop_angle(-(3 << 20), 4 << 20, 1), 23095);
  EXPECT("ANGLE(0, 0)", kap_loop_angle(0, 0, 1), 0);
  EXPECT("DIV(1, 3)", kap_loop_div(1, 3), 21845);
  EXPECT("DIV(5, 5)", kap_loop_div(5, 5), 65535);
  EXPECT("DIV(1, 0)", kap_loop_div(1, 0), 0);
  EXPECT("LOG(100)", kap_loop_log(100), 6803);
  EXPECT("C/N0 of p_acc 4 x 2^25, n_acc 2^25", kap_loop_cn0(4ull << 25, 1ull << 25), 8902);
  for (int i = 0; i < CORDIC_STEPS; i++) {
    EXPECT("CORDIC table entry", cordic_table[i],
           lround(65536.0 * atan(ldexp(1.0, -i)) / (2.0 * M_PI)));
  }
  for (int f = 0; f < 64; f++) {
    EXPECT("log table entry", log_table[f], lround(1024.0 * log2(1.0 + f / 64.0)));
  }
#undef EXPECT
  return errors;
}

static int loop_enabled(uint64_t params) {
  return KAP_LP_FIELD(params, PLL_K1) || KAP_LP_FIELD(params, FLL_KF) ||
         KAP_LP_FIELD(params, DLL_KD);
}

static void initialize(kap_loop_state *s, const kap_loop_dump *d) {
  memset(s, 0, sizeof *s);
  s->valid = 1;
  s->run = d->run;
  s->epoch = d->epochs;
  s->f0 = (int32_t)d->carr_word;
  s->inc0 = d->code_inc;
  s->nu = ((uint64_t)(int64_t)s->f0 << 16) & MASK48;
  s->prev_i = (int32_t)asr(d->sum[0], 8);
  s->prev_q = (int32_t)asr(d->sum[1], 8);
}

static void estimators(kap_loop_state *s, const kap_loop_dump *d, int32_t ir, int32_t qr) {
  uint64_t p = d->params;
  int est_log = (int)KAP_LP_FIELD(p, EST_LOG);
  int pld_log = (int)KAP_LP_FIELD(p, PLD_LOG);

  if (est_log == 0) {
    s->count = 0;
    s->p_acc = s->n_acc = 0;
    s->gi = s->gq = 0;
    s->d_acc = 0;
    s->c_acc = 0;
    s->cn0 = 0;
    s->carr_lock = 0;
    s->code_lock = 0;
    return;
  }
  int g = pld_log < est_log ? pld_log : est_log;
  int64_t inr = asr(d->sum[6], 8);
  int64_t qnr = asr(d->sum[7], 8);

  // Power and coherent sums
  s->p_acc = wrap_unsigned(s->p_acc + (uint64_t)((int64_t)ir * ir + (int64_t)qr * qr), 39);
  s->n_acc = wrap_unsigned(s->n_acc + (uint64_t)(inr * inr + qnr * qnr), 39);
  s->gi = wrap_signed(s->gi + d->sum[0], 31);
  s->gq = wrap_signed(s->gq + d->sum[1], 31);
  s->count = (uint8_t)(s->count + 1);

  // End of a coherent group
  if ((s->count & ((1u << g) - 1u)) == 0) {
    int64_t ig = clamp(asr(s->gi, 8 + g), -32768, 32767);
    int64_t qg = clamp(asr(s->gq, 8 + g), -32768, 32767);
    s->d_acc = wrap_signed(s->d_acc + ig * ig - qg * qg, 40);
    s->c_acc = wrap_unsigned(s->c_acc + (uint64_t)(ig * ig + qg * qg), 39);
    s->gi = s->gq = 0;
  }

  // End of the estimator period
  if (s->count >= (1u << est_log)) {
    int code_on = (int)KAP_LP_FIELD(p, CODE_ON);
    int carr_on = (int)KAP_LP_FIELD(p, CARR_ON);
    int carr_off = (int)KAP_LP_FIELD(p, CARR_OFF);

    s->cn0 = kap_loop_cn0(s->p_acc, s->n_acc);

    if (code_on == 0) {
      s->code_lock = 0;
    } else if (s->cn0 >= code_on * 256) {
      s->code_lock = 1;
    } else if ((int)s->cn0 < code_on * 256 - 512) {
      s->code_lock = 0;
    }

    uint32_t q = kap_loop_div(magnitude(s->d_acc), s->c_acc);
    if (carr_on == 0) {
      s->carr_lock = 0;
    } else if (!s->carr_lock) {
      if (s->d_acc >= 0 && q >= (uint32_t)carr_on * 4096u) s->carr_lock = 1;
    } else if (s->d_acc < 0 || q < (uint32_t)carr_off * 4096u) {
      s->carr_lock = 0;
    }

    s->count = 0;
    s->p_acc = s->n_acc = 0;
    s->gi = s->gq = 0;
    s->d_acc = 0;
    s->c_acc = 0;
  }
}

static int next_phase(int phase, int bit_length) {
  return phase + 1 >= bit_length ? 0 : phase + 1;
}

static void bit_sync(kap_loop_state *s, const kap_loop_dump *d, int32_t ir, kap_loop_out *out) {
  uint64_t p = d->params;
  int bit_length = KAP_LP_FIELD(p, BIT_LEN) ? 10 : 20;
  int bs_k = (int)KAP_LP_FIELD(p, BS_K);

  s->phase = (uint8_t)next_phase(s->phase, bit_length);
  int transition = s->prev_ok && ((ir < 0) != (s->prev_i < 0));

  if (!s->bit_sync && s->carr_lock && bs_k != 0 && transition) {
    if (s->hist[s->phase] < 15) s->hist[s->phase]++;
    int count = s->hist[s->phase];
    int dominant = count >= bs_k;
    for (int j = 0; j < KAP_LOOP_HIST_BINS && dominant; j++) {
      if (j != s->phase && 2 * s->hist[j] >= count) dominant = 0;
    }
    if (dominant) {
      s->bit_sync = 1;
      s->bit_start = s->phase;
    }
  }

  if (s->bit_sync) {
    if (s->phase == s->bit_start) {
      s->nav_acc = d->sum[0];
    } else {
      s->nav_acc = (int32_t)wrap_signed((int64_t)s->nav_acc + d->sum[0], 29);
    }
    if (next_phase(s->phase, bit_length) == s->bit_start) {
      out->nav_valid = 1;
      out->nav_bit = s->nav_acc < 0;
    }
  }
}

static void track(kap_loop_chan *chan, const kap_loop_dump *d, kap_loop_out *out) {
  kap_loop_state *s = &chan->state;
  uint64_t p = d->params;
  const int32_t *sum = d->sum;
  int k1 = (int)KAP_LP_FIELD(p, PLL_K1);
  int k2 = (int)KAP_LP_FIELD(p, PLL_K2);
  int kf = (int)KAP_LP_FIELD(p, FLL_KF);
  int kd = (int)KAP_LP_FIELD(p, DLL_KD);

  // Reduced prompt
  int32_t ir = (int32_t)asr(sum[0], 8);
  int32_t qr = (int32_t)asr(sum[1], 8);

  estimators(s, d, ir, qr);

  // Discriminators
  int32_t phi = kap_loop_angle(sum[0], sum[1], 0);
  int32_t omega = 0;
  if (s->prev_ok) {
    int64_t cross = (int64_t)s->prev_i * qr - (int64_t)s->prev_q * ir;
    int64_t dot = (int64_t)s->prev_i * ir + (int64_t)s->prev_q * qr;
    omega = kap_loop_angle(dot, cross, (int)KAP_LP_FIELD(p, FLL_WIDE));
  }
  int64_t early = kap_loop_mag(sum[2], sum[3]);
  int64_t late = kap_loop_mag(sum[4], sum[5]);
  int64_t q = kap_loop_div(magnitude(early - late), (uint64_t)(early + late));
  int64_t dq = early >= late ? (q >> 1) : -(q >> 1);

  bit_sync(s, d, ir, out);

  // Carrier loop
  if (k1 && k2) s->nu = (s->nu + ((uint64_t)(int64_t)phi << k2)) & MASK48;
  if (kf) s->nu = (s->nu + ((uint64_t)(int64_t)omega << kf)) & MASK48;
  uint64_t t = k1 ? (s->nu + ((uint64_t)(int64_t)phi << k1)) & MASK48 : s->nu;
  int32_t f_new = (int32_t)(uint32_t)(t >> 16);

  // Code loop with carrier aiding
  int64_t a = clamp(asr((int64_t)f_new - s->f0, 6), -(1 << 17), (1 << 17) - 1);
  int64_t aid = asr(a * (int64_t)KAP_LP_FIELD(p, AID_RATIO), 20);
  int64_t dll = kd ? asr(dq * (1ll << kd), 9) : 0;
  int64_t inc_new = clamp((int64_t)s->inc0 + aid + dll, INC_LOW, INC_HIGH);

  if (loop_enabled(p)) {
    chan->slot.valid = 1;
    chan->slot.run = d->run;
    chan->slot.carr_word = (uint32_t)f_new;
    chan->slot.code_inc = (uint32_t)inc_new;
  }
  s->prev_i = ir;
  s->prev_q = qr;
  s->prev_ok = 1;
  s->epoch = d->epochs;

  out->carr_lock = s->carr_lock;
  out->code_lock = s->code_lock;
  out->bit_sync = s->bit_sync;
  out->cn0 = s->cn0;
}

void kap_loop_take(kap_loop_chan *chan, const kap_loop_dump *d, kap_loop_out *out) {
  kap_loop_state *s = &chan->state;
  memset(out, 0, sizeof *out);

  if (d->first || d->partial) {
    initialize(s, d);
  } else {
    int continues = s->valid && s->run == d->run && d->epochs == (uint16_t)(s->epoch + 1);
    if (!continues) initialize(s, d);
    track(chan, d, out);
  }
  if (d->stop) s->valid = 0;
}

int kap_loop_apply(kap_loop_chan *chan, uint8_t run, int discard, uint32_t *carr_word,
                   uint32_t *code_inc) {
  kap_loop_update *u = &chan->slot;
  int applied = u->valid && u->run == run && !discard;
  if (applied) {
    *carr_word = u->carr_word;
    *code_inc = u->code_inc;
  }
  u->valid = 0;
  return applied;
}

void kap_loop_epoch(kap_loop_chan *chan, const kap_loop_dump *dump, int discard,
                    uint32_t *carr_word, uint32_t *code_inc, kap_loop_out *out) {
  kap_loop_apply(chan, dump->run, discard, carr_word, code_inc);
  kap_loop_take(chan, dump, out);
}

int kap_loop_equal(const kap_loop_chan *a, const kap_loop_chan *b) {
  const kap_loop_state *x = &a->state;
  const kap_loop_state *y = &b->state;
  if (a->slot.valid != b->slot.valid) return 0;
  if (a->slot.valid && (a->slot.run != b->slot.run || a->slot.carr_word != b->slot.carr_word ||
                        a->slot.code_inc != b->slot.code_inc)) {
    return 0;
  }
  if (x->valid != y->valid) return 0;
  if (!x->valid) return 1;
  return x->run == y->run && x->epoch == y->epoch && x->f0 == y->f0 && x->inc0 == y->inc0 &&
         x->nu == y->nu && x->prev_i == y->prev_i && x->prev_q == y->prev_q &&
         x->prev_ok == y->prev_ok && x->count == y->count && x->p_acc == y->p_acc &&
         x->n_acc == y->n_acc && x->gi == y->gi && x->gq == y->gq && x->d_acc == y->d_acc &&
         x->c_acc == y->c_acc && x->cn0 == y->cn0 && x->carr_lock == y->carr_lock &&
         x->code_lock == y->code_lock && x->bit_sync == y->bit_sync &&
         memcmp(x->hist, y->hist, sizeof x->hist) == 0 && x->phase == y->phase &&
         x->bit_start == y->bit_start && x->nav_acc == y->nav_acc;
}

// Beat 0 [45:41] and beat 3 [47:32]
uint64_t kap_loop_beat0(const kap_loop_out *o) {
  return ((uint64_t)(o->carr_lock & 1u) << 45) | ((uint64_t)(o->code_lock & 1u) << 44) |
         ((uint64_t)(o->bit_sync & 1u) << 43) | ((uint64_t)(o->nav_valid & 1u) << 42) |
         ((uint64_t)(o->nav_bit & 1u) << 41);
}

uint64_t kap_loop_beat3(const kap_loop_out *o) { return (uint64_t)o->cn0 << 32; }

void kap_loop_unpack(const uint64_t beat[8], kap_loop_out *o) {
  o->carr_lock = (beat[0] >> 45) & 1u;
  o->code_lock = (beat[0] >> 44) & 1u;
  o->bit_sync = (beat[0] >> 43) & 1u;
  o->nav_valid = (beat[0] >> 42) & 1u;
  o->nav_bit = (beat[0] >> 41) & 1u;
  o->cn0 = (uint16_t)(beat[3] >> 32);
}

// Testbench entry: the worked examples, with the first mismatch printed
int kap_dpi_loop_examples(void) {
  char text[256];
  int errors = kap_loop_examples(text, sizeof text);
  if (errors) printf("loop model: %s\n", text);
  return errors;
}
