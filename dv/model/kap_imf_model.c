// Interference mitigation reference model, exact to the bit

#include "kap_imf_model.h"

#include <string.h>

const unsigned kap_imf_gain_table[8] = {128, 140, 152, 166, 181, 197, 215, 235};

// Fields
static unsigned field(uint32_t word, int lsb, int width) {
  return (word >> lsb) & ((1u << width) - 1u);
}

static unsigned ctrl_blank_enable(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_CTRL], 0, 1); }
static unsigned ctrl_blank_adapt(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_CTRL], 1, 1); }
static unsigned ctrl_mode(const uint32_t *cfg, int stage) {
  return field(cfg[KAP_IMF_CFG_CTRL], 2 + 2 * stage, 2);
}
static unsigned ctrl_gain_auto(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_CTRL], 6, 1); }
// WIN takes five bits so that 16 fits
static unsigned ctrl_win(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_CTRL], 8, 5); }
static unsigned ctrl_clear_flags(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_CTRL], 31, 1); }

static unsigned blank_w(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_BLANK], 0, 5); }
static unsigned blank_n(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_BLANK], 8, 5); }
static unsigned blank_pre(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_BLANK], 16, 4); }
static unsigned blank_post(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_BLANK], 24, 8); }
static unsigned blank_thr(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_BLANK_THR], 0, 12); }
static unsigned blank_k(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_BLANK_THR], 16, 6); }
static unsigned blank_limit(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_BLANK_LIMIT], 0, 8); }

static uint32_t stage_cfg(const uint32_t *cfg, int stage) {
  return cfg[stage ? KAP_IMF_CFG_N2_CFG : KAP_IMF_CFG_N1_CFG];
}
static uint32_t stage_zero(const uint32_t *cfg, int stage) {
  return cfg[stage ? KAP_IMF_CFG_N2_Z : KAP_IMF_CFG_N1_Z];
}
static unsigned stage_m(const uint32_t *cfg, int stage) { return field(stage_cfg(cfg, stage), 0, 4); }
static unsigned stage_mu(const uint32_t *cfg, int stage) { return field(stage_cfg(cfg, stage), 4, 4); }
static unsigned stage_h(const uint32_t *cfg, int stage) { return field(stage_cfg(cfg, stage), 8, 4); }
static unsigned stage_ron(const uint32_t *cfg, int stage) { return field(stage_cfg(cfg, stage), 16, 8); }
static unsigned stage_roff(const uint32_t *cfg, int stage) { return field(stage_cfg(cfg, stage), 24, 8); }

static unsigned gain_fixed(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_GAIN], 0, 6); }
static unsigned gain_low(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_GAIN], 8, 8); }
static unsigned gain_high(const uint32_t *cfg) { return field(cfg[KAP_IMF_CFG_GAIN], 16, 8); }

// Arithmetic
int64_t kap_imf_shift(int64_t value, int bits) {
  if (bits <= 0) return value;
  if (bits > 62) return value < 0 ? -1 : 0;
  return value >= 0 ? value >> bits : ~((~value) >> bits);
}

static int64_t saturate(int64_t value, int bits, int *clamped) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -((int64_t)1 << (bits - 1));
  if (value > high) {
    *clamped = 1;
    return high;
  }
  if (value < low) {
    *clamped = 1;
    return low;
  }
  return value;
}

static int floor_log2(uint64_t value) {
  int e = -1;
  while (value) {
    value >>= 1;
    e++;
  }
  return e;
}

int kap_imf_lg(uint64_t value) {
  if (value == 0) return 0;
  int e = floor_log2(value);
  int f = (int)(((value << 3) >> e) - 8);
  return 8 * e + f;
}

int kap_imf_requant(int32_t word, unsigned gain, int *saturated) {
  int64_t product = (int64_t)word * kap_imf_gain_table[gain % 8] * ((int64_t)1 << (gain / 8));
  int clamped = 0;
  int64_t q = saturate(kap_imf_shift(product + (1 << 14), 15), 4, &clamped);
  if (clamped) *saturated = 1;
  return (int)q;
}

static int magnitude(int i, int q) {
  int a = i < 0 ? -i : i;
  int b = q < 0 ? -q : q;
  return a > b ? 2 * a + b : 2 * b + a;
}

static unsigned popcount16(unsigned bits) {
  unsigned count = 0;
  for (int k = 0; k < 16; k++) count += (bits >> k) & 1u;
  return count;
}

// Shift right rounded to nearest, a half rounded up. The notch step p << 22 is at most 2^55
// in magnitude, so a shift past 62 rounds it to 0.
static int64_t round_shift(int64_t value, int bits) {
  if (bits <= 0) return value;
  if (bits > 62) return 0;
  return kap_imf_shift(value + ((int64_t)1 << (bits - 1)), bits);
}

// Zero accumulator, eight fractional bits below z
static void set_zero(kap_imf_stage *st, int32_t za_i, int32_t za_q) {
  st->za_i = za_i;
  st->za_q = za_q;
  st->z_i = (int32_t)kap_imf_shift(za_i, 8);
  st->z_q = (int32_t)kap_imf_shift(za_q, 8);
}

void kap_imf_reset_cfg(uint32_t cfg[9]) {
  cfg[KAP_IMF_CFG_CTRL] = KAP_IMF_RESET_CTRL;
  cfg[KAP_IMF_CFG_BLANK] = KAP_IMF_RESET_BLANK;
  cfg[KAP_IMF_CFG_BLANK_THR] = KAP_IMF_RESET_BLANK_THR;
  cfg[KAP_IMF_CFG_BLANK_LIMIT] = KAP_IMF_RESET_BLANK_LIMIT;
  cfg[KAP_IMF_CFG_N1_CFG] = KAP_IMF_RESET_N_CFG;
  cfg[KAP_IMF_CFG_N1_Z] = KAP_IMF_RESET_N_Z;
  cfg[KAP_IMF_CFG_N2_CFG] = KAP_IMF_RESET_N_CFG;
  cfg[KAP_IMF_CFG_N2_Z] = KAP_IMF_RESET_N_Z;
  cfg[KAP_IMF_CFG_GAIN] = KAP_IMF_RESET_GAIN;
}

// Reset and load
void kap_imf_init(kap_imf_model *m) {
  memset(m, 0, sizeof *m);
  kap_imf_reset_cfg(m->cfg);
  m->threshold = blank_thr(m->cfg);
  m->gain = gain_fixed(m->cfg);
  for (int s = 0; s < 2; s++) m->stage[s].pexp = 15;
}

void kap_imf_load(kap_imf_model *m, const uint32_t cfg[9], unsigned seq) {
  memcpy(m->load_cfg, cfg, sizeof m->load_cfg);
  m->load_seq = seq & 0xFu;
  m->load_pending = 1;
}

// What a load sets among the values a window end also sets
static void load_window_values(const uint32_t *old_cfg, const uint32_t *new_cfg, unsigned *threshold,
                               int *pexp, int *engaged, int *hold, unsigned *gain) {
  *threshold = blank_thr(new_cfg);
  for (int s = 0; s < 2; s++) {
    unsigned old_mode = ctrl_mode(old_cfg, s);
    unsigned new_mode = ctrl_mode(new_cfg, s);
    if (old_mode == KAP_IMF_MODE_OFF && new_mode != KAP_IMF_MODE_OFF) {
      pexp[s] = 15;
      hold[s] = 0;
    }
    if (new_mode == KAP_IMF_MODE_FORCED) engaged[s] = 1;
    if (new_mode == KAP_IMF_MODE_OFF || new_mode == KAP_IMF_MODE_MONITOR) engaged[s] = 0;
  }
  if (!ctrl_gain_auto(new_cfg) || !ctrl_gain_auto(old_cfg)) *gain = gain_fixed(new_cfg);
}

static void start_window(kap_imf_model *m) {
  m->window_steps = 0;
  m->clip_sum = 0;
  m->blanked_window = 0;
  m->pulses_window = 0;
  m->amp_sum = 0;
  for (int s = 0; s < 2; s++) {
    m->stage[s].sum_in = 0;
    m->stage[s].sum_out = 0;
  }
}

static void do_load(kap_imf_model *m, uint32_t *old_cfg) {
  memcpy(old_cfg, m->cfg, sizeof m->cfg);
  memcpy(m->cfg, m->load_cfg, sizeof m->cfg);
  m->load_pending = 0;

  int pexp[2], engaged[2], hold[2];
  for (int s = 0; s < 2; s++) {
    kap_imf_stage *st = &m->stage[s];
    unsigned old_mode = ctrl_mode(old_cfg, s);
    unsigned new_mode = ctrl_mode(m->cfg, s);
    if (old_mode == KAP_IMF_MODE_OFF && new_mode != KAP_IMF_MODE_OFF) {
      uint32_t zero = stage_zero(m->cfg, s);
      set_zero(st, (int32_t)(int16_t)(zero & 0xFFFFu) * 256, (int32_t)(int16_t)(zero >> 16) * 256);
      st->y1_i = 0;
      st->y1_q = 0;
    }
    if (new_mode == KAP_IMF_MODE_OFF) {
      set_zero(st, 0, 0);
      st->y1_i = 0;
      st->y1_q = 0;
    }
    pexp[s] = st->pexp;
    engaged[s] = st->engaged;
    hold[s] = st->hold;
  }
  load_window_values(old_cfg, m->cfg, &m->threshold, pexp, engaged, hold, &m->gain);
  for (int s = 0; s < 2; s++) {
    m->stage[s].pexp = pexp[s];
    m->stage[s].engaged = engaged[s];
    m->stage[s].hold = hold[s];
  }

  if (ctrl_clear_flags(m->cfg)) m->flags = 0;
  m->seq = m->load_seq;
  m->apply_count = (uint32_t)(m->steps - KAP_IMF_LATENCY);
  m->loaded = 1;
  start_window(m);
}

// One notch stage step on the input word; returns the output word in *e_i, *e_q
static void stage_step(kap_imf_model *m, int s, int32_t x_i, int32_t x_q, int blanked, int32_t *e_i,
                       int32_t *e_q) {
  kap_imf_stage *st = &m->stage[s];
  unsigned mode = ctrl_mode(m->cfg, s);
  int m_shift = (int)stage_m(m->cfg, s);
  int mu = (int)stage_mu(m->cfg, s);
  unsigned flag_z = s ? KAP_IMF_FLAG_Z2 : KAP_IMF_FLAG_Z1;
  unsigned flag_y = s ? KAP_IMF_FLAG_Y2 : KAP_IMF_FLAG_Y1;
  unsigned flag_e = s ? KAP_IMF_FLAG_E2 : KAP_IMF_FLAG_E1;
  if (mode == KAP_IMF_MODE_OFF) set_zero(st, 0, 0);

  int64_t yp_i = st->y1_i;
  int64_t yp_q = st->y1_q;
  int64_t w_i = kap_imf_shift((int64_t)st->z_i * yp_i - (int64_t)st->z_q * yp_q, 14);
  int64_t w_q = kap_imf_shift((int64_t)st->z_i * yp_q + (int64_t)st->z_q * yp_i, 14);
  int64_t wm_i = kap_imf_shift(w_i, m_shift);
  int64_t wm_q = kap_imf_shift(w_q, m_shift);

  int unused = 0;
  int64_t xe_i = blanked ? saturate(wm_i, 12, &unused) : x_i;
  int64_t xe_q = blanked ? saturate(wm_q, 12, &unused) : x_q;

  int clamp_y = 0;
  st->y1_i = saturate(xe_i + w_i - wm_i, 22, &clamp_y);
  st->y1_q = saturate(xe_q + w_q - wm_q, 22, &clamp_y);
  if (clamp_y) m->flags |= flag_y;

  int64_t out_i = 0;
  int64_t out_q = 0;
  if (!blanked) {
    int clamp_e = 0;
    out_i = saturate(xe_i - wm_i, 12, &clamp_e);
    out_q = saturate(xe_q - wm_q, 12, &clamp_e);
    if (clamp_e) m->flags |= flag_e;
  }

  // p = e (x) conj(y1p)
  int64_t p_i = out_i * yp_i + out_q * yp_q;
  int64_t p_q = out_q * yp_i - out_i * yp_q;
  // zn = sat24(za + (((p << 22) + 2^(s-1)) >>> s)), s = MU + 2 M + Pexp; |p| <= 2^33
  if (mode != KAP_IMF_MODE_OFF && !blanked) {
    int bits = mu + 2 * m_shift + st->pexp;
    int clamp_z = 0;
    int64_t zn_i = saturate(st->za_i + round_shift(p_i * ((int64_t)1 << 22), bits), 24, &clamp_z);
    int64_t zn_q = saturate(st->za_q + round_shift(p_q * ((int64_t)1 << 22), bits), 24, &clamp_z);
    if (clamp_z) m->flags |= flag_z;

    // Unit circle bound: a clamp sets the flag even when zn is then rejected
    int64_t c_i = kap_imf_shift(zn_i, 8);
    int64_t c_q = kap_imf_shift(zn_q, 8);
    int64_t c_squared = c_i * c_i + c_q * c_q;
    int64_t z_squared = (int64_t)st->z_i * st->z_i + (int64_t)st->z_q * st->z_q;
    if (c_squared <= ((int64_t)1 << 28) || c_squared <= z_squared) set_zero(st, (int32_t)zn_i, (int32_t)zn_q);
  }

  if (!blanked) {
    st->sum_in += (uint64_t)((int64_t)x_i * x_i + (int64_t)x_q * x_q);
    st->sum_out += (uint64_t)(out_i * out_i + out_q * out_q);
  }
  *e_i = (int32_t)out_i;
  *e_q = (int32_t)out_q;
}

static void stage_word(kap_imf_model *m, int s, const kap_imf_word *in, kap_imf_word *out) {
  int32_t e_i, e_q;
  stage_step(m, s, in->word_i, in->word_q, in->blanked, &e_i, &e_q);
  int engaged = m->stage[s].engaged;
  out->word_i = engaged ? e_i : in->word_i;
  out->word_q = engaged ? e_q : in->word_q;
  out->raw_i = in->raw_i;
  out->raw_q = in->raw_q;
  out->blanked = in->blanked;
  out->filtered = in->filtered | engaged;
}

static uint32_t add_saturating(uint32_t total, uint32_t add) {
  uint32_t sum = total + add;
  return sum < total ? 0xFFFFFFFFu : sum;
}

static uint32_t pack_zero(const kap_imf_stage *st) {
  return ((uint32_t)(uint16_t)st->z_q << 16) | (uint16_t)st->z_i;
}

// Window end, computed from the sums after the window's last step
static void window_end(kap_imf_model *m) {
  kap_imf_window_end *we = &m->window_end;
  const uint32_t *cfg = m->cfg;
  unsigned win = ctrl_win(cfg);
  memset(we, 0, sizeof *we);

  // Blanker
  we->threshold = blank_thr(cfg);
  if (ctrl_blank_adapt(cfg)) {
    uint64_t scaled = ((uint64_t)blank_k(cfg) * (m->clip_sum >> win)) >> 3;
    if (scaled > 4095) scaled = 4095;
    if (scaled > we->threshold) we->threshold = (unsigned)scaled;
  }
  if ((uint64_t)256 * m->blanked_window > ((uint64_t)blank_limit(cfg) << win))
    we->events |= KAP_IMF_EVENT_BLANK_LIMIT;

  // Stages
  int jump = 0;
  int changed = 0;
  uint32_t p_in[2], p_out[2];
  for (int s = 0; s < 2; s++) {
    const kap_imf_stage *st = &m->stage[s];
    unsigned mode = ctrl_mode(cfg, s);
    p_in[s] = (uint32_t)(st->sum_in >> win);
    p_out[s] = (uint32_t)(st->sum_out >> win);
    we->pexp[s] = p_in[s] ? floor_log2(p_in[s]) : 0;
    we->engaged[s] = st->engaged;
    we->hold[s] = st->hold;
    int stage_jump = (int)kap_imf_shift(kap_imf_lg(st->sum_in) - kap_imf_lg(st->sum_out), 1);
    if (mode == KAP_IMF_MODE_FORCED) {
      we->engaged[s] = 1;
    } else if (mode != KAP_IMF_MODE_AUTO) {
      we->engaged[s] = 0;
    } else if (!st->engaged) {
      if (16 * st->sum_in > (uint64_t)stage_ron(cfg, s) * st->sum_out) {
        we->engaged[s] = 1;
        we->events |= s ? KAP_IMF_EVENT_ENGAGE2 : KAP_IMF_EVENT_ENGAGE1;
        jump += stage_jump;
        changed = 1;
      }
    } else {
      if (16 * st->sum_in < (uint64_t)stage_roff(cfg, s) * st->sum_out)
        we->hold[s] = st->hold + 1;
      else
        we->hold[s] = 0;
      if (we->hold[s] >= (int)stage_h(cfg, s)) {
        we->engaged[s] = 0;
        we->hold[s] = 0;
        we->events |= s ? KAP_IMF_EVENT_RELEASE2 : KAP_IMF_EVENT_RELEASE1;
        jump -= stage_jump;
        changed = 1;
      }
    }
  }

  // Gain
  uint32_t a16 = (uint32_t)((16 * m->amp_sum) >> win);
  int gain = (int)m->gain;
  if (!ctrl_gain_auto(cfg)) {
    gain = (int)gain_fixed(cfg);
  } else if (changed) {
    gain += jump;
  } else if (a16 < gain_low(cfg)) {
    gain += 1;
  } else if (a16 > gain_high(cfg)) {
    gain -= 1;
  }
  if (gain < 0) gain = 0;
  if (gain > 63) gain = 63;
  we->gain = (unsigned)gain;

  // Bundle
  m->window_count++;
  uint32_t *stat = we->stat;
  stat[KAP_IMF_STAT_WINDOW] = m->window_count;
  stat[KAP_IMF_STAT_APPLY] = (m->seq & 0xFu) | ((uint32_t)(m->loaded ? 1 : 0) << 4);
  stat[KAP_IMF_STAT_APPLY_COUNT] = m->apply_count;
  stat[KAP_IMF_STAT_N1_Z] = pack_zero(&m->stage[0]);
  stat[KAP_IMF_STAT_N1_PIN] = p_in[0] & 0xFFFFFFu;
  stat[KAP_IMF_STAT_N1_POUT] = p_out[0] & 0xFFFFFFu;
  stat[KAP_IMF_STAT_N2_Z] = pack_zero(&m->stage[1]);
  stat[KAP_IMF_STAT_N2_PIN] = p_in[1] & 0xFFFFFFu;
  stat[KAP_IMF_STAT_N2_POUT] = p_out[1] & 0xFFFFFFu;
  stat[KAP_IMF_STAT_GAIN] = (uint32_t)we->engaged[0] | ((uint32_t)we->engaged[1] << 1) |
                            ((uint32_t)we->gain << 8) | ((a16 & 0xFFFFu) << 16);
  stat[KAP_IMF_STAT_THR] = we->threshold;
  stat[KAP_IMF_STAT_BLANKED] = m->blanked_window & 0x1FFFFu;
  stat[KAP_IMF_STAT_PULSES] = m->pulses_window & 0x1FFFFu;
  stat[KAP_IMF_STAT_BLANKED_TOTAL] = m->blanked_total;
  stat[KAP_IMF_STAT_PULSES_TOTAL] = m->pulses_total;
  stat[KAP_IMF_STAT_FLAGS] = m->flags;

  m->window_end_pending = 1;
  start_window(m);
}

// Window-end values take effect after the step that follows the window's last step
static void apply_window_end(kap_imf_model *m, int loaded_now, const uint32_t *old_cfg) {
  kap_imf_window_end *we = &m->window_end;
  unsigned threshold = we->threshold;
  int pexp[2], engaged[2], hold[2];
  unsigned gain = we->gain;
  for (int s = 0; s < 2; s++) {
    pexp[s] = we->pexp[s];
    engaged[s] = we->engaged[s];
    hold[s] = we->hold[s];
  }
  if (loaded_now) load_window_values(old_cfg, m->cfg, &threshold, pexp, engaged, hold, &gain);
  m->threshold = threshold;
  m->gain = gain;
  for (int s = 0; s < 2; s++) {
    m->stage[s].pexp = pexp[s];
    m->stage[s].engaged = engaged[s];
    m->stage[s].hold = hold[s];
  }
  m->events |= we->events;
  memcpy(m->stat, we->stat, sizeof m->stat);
  m->window_end_pending = 0;
}

// One step
unsigned kap_imf_step(kap_imf_model *m, int in_i, int in_q, int *out_i, int *out_q) {
  unsigned result = 0;
  uint64_t n = m->steps;
  uint32_t old_cfg[KAP_IMF_CFG_WORDS];
  int loaded_now = 0;
  if (m->load_pending) {
    do_load(m, old_cfg);
    loaded_now = 1;
  }
  const uint32_t *cfg = m->cfg;

  // Blanker: magnitude, compare, detection, clipped sum
  int mag = magnitude(in_i, in_q);
  unsigned above = (unsigned)(16 * mag) > m->threshold;
  m->above = ((m->above << 1) | above) & 0xFFFFu;
  unsigned width = blank_w(cfg);
  unsigned mask = width >= 16 ? 0xFFFFu : ((1u << width) - 1u);
  int det = ctrl_blank_enable(cfg) && popcount16(m->above & mask) >= blank_n(cfg);
  m->det[n % KAP_IMF_DET_RING] = (uint8_t)det;
  if (det && !m->det_previous) {
    m->pulses_window++;
    m->pulses_total = add_saturating(m->pulses_total, 1);
  }
  m->det_previous = det;
  unsigned clipped = (unsigned)(16 * mag) < m->threshold ? (unsigned)(16 * mag) : m->threshold;
  m->clip_sum += clipped;

  // Delay line output and its blank decision
  kap_imf_word leaving;
  memset(&leaving, 0, sizeof leaving);
  int slot = (int)(n % KAP_IMF_DELAY);
  if (n >= KAP_IMF_DELAY) {
    int64_t j = (int64_t)n - KAP_IMF_DELAY;
    int64_t first = j - (int64_t)blank_post(cfg);
    int64_t last = j + (int64_t)blank_pre(cfg);
    if (first < 0) first = 0;
    int blanked = 0;
    for (int64_t t = first; t <= last; t++)
      if (m->det[t % KAP_IMF_DET_RING]) blanked = 1;
    leaving.blanked = blanked;
    if (!blanked) {
      leaving.raw_i = m->delay_i[slot];
      leaving.raw_q = m->delay_q[slot];
    } else {
      m->blanked_window++;
      m->blanked_total = add_saturating(m->blanked_total, 1);
    }
  }
  leaving.word_i = 16 * leaving.raw_i;
  leaving.word_q = 16 * leaving.raw_q;
  m->delay_i[slot] = in_i;
  m->delay_q[slot] = in_q;

  // Select, from the requantizer register
  if (n >= KAP_IMF_LATENCY) {
    const kap_imf_word *r = &m->after_requant;
    *out_i = r->filtered ? r->word_i : r->raw_i;
    *out_q = r->filtered ? r->word_q : r->raw_q;
    result |= KAP_IMF_OUT;
  }

  // Requantizer on stage 2's register
  int saturated = 0;
  kap_imf_word requant = m->after_stage2;
  requant.word_i = kap_imf_requant(m->after_stage2.word_i, m->gain, &saturated);
  requant.word_q = kap_imf_requant(m->after_stage2.word_q, m->gain, &saturated);
  if (saturated) m->flags |= KAP_IMF_FLAG_REQUANT;
  m->amp_sum += (uint64_t)((requant.word_i < 0 ? -requant.word_i : requant.word_i) +
                           (requant.word_q < 0 ? -requant.word_q : requant.word_q));

  // Stage 2 on stage 1's register, then stage 1 on the delay line output
  kap_imf_word second, first_word;
  stage_word(m, 1, &m->after_stage1, &second);
  stage_word(m, 0, &leaving, &first_word);
  m->after_requant = requant;
  m->after_stage2 = second;
  m->after_stage1 = first_word;

  // Window end of the previous step's window, then this step's window
  if (m->window_end_pending) {
    apply_window_end(m, loaded_now, old_cfg);
    result |= KAP_IMF_WINDOW;
  }
  m->steps++;
  m->window_steps++;
  if (m->window_steps == ((uint64_t)1 << ctrl_win(cfg))) window_end(m);
  return result;
}

void kap_imf_status(const kap_imf_model *m, uint32_t stat[16], unsigned *events) {
  memcpy(stat, m->stat, sizeof m->stat);
  *events = m->events;
}

void kap_imf_events_taken(kap_imf_model *m) { m->events = 0; }

uint64_t kap_imf_steps(const kap_imf_model *m) { return m->steps; }
