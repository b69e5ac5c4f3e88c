// IF synthesis: several satellites with code and carrier Doppler, data bits and noise

#include <math.h>
#include <string.h>

#include "kap_model.h"

void kap_if_init(kap_ifgen *gen, double sample_rate, double if_hz, double sigma,
                 int quantize, uint64_t seed) {
  memset(gen, 0, sizeof *gen);
  gen->sample_rate = sample_rate;
  gen->if_hz = if_hz;
  gen->sigma = sigma;
  gen->quantize = quantize;
  kap_rng_seed(&gen->rng, seed);

  // Interference draws come from a stream of their own, so the noise and the
  // satellites of a seed stay the same with or without a jammer
  kap_rng_seed(&gen->jam_rng, seed ^ 0x6A09E667F3BCC909ull);
  gen->level = 1.0;
}

// C/N0 = A^2 fs / (2 sigma^2) for a complex carrier of amplitude A in complex noise
int kap_if_add(kap_ifgen *gen, const kap_code_cfg *code, double chip_rate,
               double code_ratio, double doppler_hz, double code_phase0,
               double carrier_phase0, double cn0_dbhz, int data) {
  if (gen->sat_count >= KAP_IF_MAX_SATS) return -1;
  int k = gen->sat_count++;
  kap_if_sat *sat = &gen->sat[k];
  memset(sat, 0, sizeof *sat);
  sat->code = *code;
  sat->length = kap_code_length(code->mode);
  sat->chip_rate = chip_rate;
  sat->code_ratio = code_ratio;
  sat->doppler_hz = doppler_hz;
  sat->code_phase0 = code_phase0;
  sat->carrier_phase0 = carrier_phase0;
  sat->cn0_dbhz = cn0_dbhz;
  sat->amplitude = sqrt(pow(10.0, cn0_dbhz / 10.0) * 2.0 * gen->sigma * gen->sigma / gen->sample_rate);
  sat->data = data;
  sat->data_seed = kap_rng_next(&gen->rng);
  gen->table[k] = kap_code_get(code);
  return k;
}

int kap_if_data_bit(const kap_if_sat *sat, int64_t bit_index) {
  uint64_t state = sat->data_seed ^ ((uint64_t)bit_index * 0xD1B54A32D192ED03ull);
  return (int)(kap_splitmix64(&state) & 1u);
}

double kap_if_code_chips(const kap_ifgen *gen, int sat, double sample) {
  const kap_if_sat *s = &gen->sat[sat];
  double rate = s->chip_rate + s->doppler_hz * s->code_ratio;
  return s->code_phase0 + rate * sample / gen->sample_rate;
}

static void kap_if_interfere(kap_ifgen *gen, double *i_val, double *q_val);

void kap_if_next_complex(kap_ifgen *gen, double *i_out, double *q_out) {
  double t = (double)gen->index / gen->sample_rate;
  double i_sum = gen->sigma * kap_rng_gauss(&gen->rng);
  double q_sum = gen->sigma * kap_rng_gauss(&gen->rng);

  for (int k = 0; k < gen->sat_count; k++) {
    const kap_if_sat *s = &gen->sat[k];
    double chips = kap_if_code_chips(gen, k, (double)gen->index);
    double periods = floor(chips / s->length);
    int chip = (int)(chips - periods * s->length);
    if (chip >= s->length) chip -= s->length;
    double value = gen->table[k]->chip[chip] ? -1.0 : 1.0;

    // Data bits last 20 code periods and change on a period boundary
    if (s->data && kap_if_data_bit(s, (int64_t)floor(periods / 20.0))) value = -value;

    double phase = s->carrier_phase0 + 2.0 * M_PI * (gen->if_hz + s->doppler_hz) * t;
    i_sum += s->amplitude * value * cos(phase);
    q_sum += s->amplitude * value * sin(phase);
  }
  if (gen->cw_count > 0 || gen->pulse_count > 0 || gen->level != 1.0) {
    kap_if_interfere(gen, &i_sum, &q_sum);
  }
  gen->index++;
  *i_out = i_sum;
  *q_out = q_sum;
}

static int quantize4(double x) {
  double r = floor(x + 0.5);
  if (r > 7.0) return 7;
  if (r < -8.0) return -8;
  return (int)r;
}

void kap_if_next(kap_ifgen *gen, int *i_out, int *q_out) {
  double i_val, q_val;
  kap_if_next_complex(gen, &i_val, &q_val);
  *i_out = quantize4(i_val);
  *q_out = quantize4(q_val);
}

void kap_if_code_phase(const kap_ifgen *gen, int sat, uint64_t sample, uint32_t *chip,
                       uint32_t *frac) {
  const kap_if_sat *s = &gen->sat[sat];
  double chips = kap_if_code_chips(gen, sat, (double)sample);
  double whole = floor(chips);
  double fraction = chips - whole;
  int64_t index = (int64_t)whole % s->length;
  if (index < 0) index += s->length;
  double scaled = floor(fraction * 4294967296.0);
  if (scaled > 4294967295.0) scaled = 4294967295.0;
  *chip = (uint32_t)index;
  *frac = (uint32_t)scaled;
}

static uint32_t word_of(double cycles_per_sample) {
  double scaled = floor(cycles_per_sample * 4294967296.0 + 0.5);
  return (uint32_t)(int64_t)scaled;
}

// NCO words that a channel needs to follow satellite sat
uint32_t kap_if_word(const kap_ifgen *gen, int sat, int which) {
  const kap_if_sat *s = &gen->sat[sat];
  switch (which) {
    case KAP_WORD_IF:
      return word_of(gen->if_hz / gen->sample_rate);
    case KAP_WORD_DOPP:
      return word_of(s->doppler_hz / gen->sample_rate);
    case KAP_WORD_RATE:
      return word_of(s->chip_rate / gen->sample_rate);
    default:
      return word_of(s->code_ratio);
  }
}

// ----------------------------------------------------------------------------
// Interference. A jammer's JNR is its power over the complex noise power 2 sigma^2
// in the sampled band; a pulse train's JNR is its power while a pulse is on. The
// front end's slow AGC holds the continuous part (noise and the CWs that are on) at
// the level sigma was set for, and does not see the pulses, so they clip.

static double jnr_amplitude(const kap_ifgen *gen, double jnr_db) {
  return gen->sigma * sqrt(2.0 * pow(10.0, jnr_db / 10.0));
}

static double wrap_cycles(double cycles) { return cycles - floor(cycles); }

static double wrap_band(double hz, double sample_rate) {
  return hz - sample_rate * floor(hz / sample_rate + 0.5);
}

int kap_if_add_cw(kap_ifgen *gen, double offset_hz, double jnr_db, double sweep_hz_per_s,
                  double sweep_span_hz) {
  if (gen->cw_count >= KAP_IF_MAX_CW) return -1;
  int k = gen->cw_count++;
  kap_if_cw *cw = &gen->cw[k];
  memset(cw, 0, sizeof *cw);
  cw->on = 1;
  cw->offset_hz = offset_hz;
  cw->sweep_hz_per_s = sweep_hz_per_s;
  cw->sweep_span_hz = sweep_span_hz;
  cw->jnr_db = jnr_db;
  cw->amplitude = jnr_amplitude(gen, jnr_db);
  cw->cycles = kap_rng_uniform(&gen->jam_rng);
  return k;
}

int kap_if_add_pulses(kap_ifgen *gen, double offset_hz, double jnr_db, double width_s,
                      double period_s, double jitter_s) {
  if (gen->pulse_count >= KAP_IF_MAX_PULSES) return -1;
  int k = gen->pulse_count++;
  kap_if_pulse *train = &gen->pulse[k];
  memset(train, 0, sizeof *train);
  train->on = 1;
  train->offset_hz = offset_hz;
  train->jnr_db = jnr_db;
  train->amplitude = jnr_amplitude(gen, jnr_db);
  train->width = width_s * gen->sample_rate;
  train->period = period_s * gen->sample_rate;
  train->jitter = jitter_s * gen->sample_rate;
  train->start = (double)gen->index + kap_rng_uniform(&gen->jam_rng) * train->period;
  train->cycles = kap_rng_uniform(&gen->jam_rng);
  return k;
}

void kap_if_cw_enable(kap_ifgen *gen, int cw, int on) {
  if (cw >= 0 && cw < gen->cw_count) gen->cw[cw].on = on;
}

void kap_if_pulses_enable(kap_ifgen *gen, int train, int on) {
  if (train >= 0 && train < gen->pulse_count) gen->pulse[train].on = on;
}

// A step of the whole input at the ADC that the slow AGC has not yet followed
void kap_if_set_level(kap_ifgen *gen, double step_db) { gen->level = pow(10.0, step_db / 20.0); }

double kap_if_agc_gain(const kap_ifgen *gen) {
  double continuous = 1.0;
  for (int k = 0; k < gen->cw_count; k++) {
    if (gen->cw[k].on) continuous += pow(10.0, gen->cw[k].jnr_db / 10.0);
  }
  return 1.0 / sqrt(continuous);
}

// Frequency of a CW at the ADC for the next sample, folded into -fs/2 to fs/2
double kap_if_cw_hz(const kap_ifgen *gen, int cw) {
  const kap_if_cw *c = &gen->cw[cw];
  double t = (double)gen->index / gen->sample_rate;
  double sweep = c->sweep_hz_per_s * t;
  if (c->sweep_span_hz > 0.0) sweep = fmod(sweep, c->sweep_span_hz);
  return wrap_band(gen->if_hz + c->offset_hz + sweep, gen->sample_rate);
}

static void kap_if_interfere(kap_ifgen *gen, double *i_val, double *q_val) {
  double n = (double)gen->index;
  double i_sum = *i_val;
  double q_sum = *q_val;

  for (int k = 0; k < gen->cw_count; k++) {
    kap_if_cw *cw = &gen->cw[k];
    double phase = 2.0 * M_PI * cw->cycles;
    if (cw->on) {
      i_sum += cw->amplitude * cos(phase);
      q_sum += cw->amplitude * sin(phase);
    }
    cw->cycles = wrap_cycles(cw->cycles + kap_if_cw_hz(gen, k) / gen->sample_rate);
  }

  // Each pulse has a phase of its own, and the next one starts a period later give
  // or take the jitter
  gen->in_pulse = 0;
  for (int k = 0; k < gen->pulse_count; k++) {
    kap_if_pulse *train = &gen->pulse[k];
    while (n >= train->start + train->width) {
      double spread = train->jitter * (2.0 * kap_rng_uniform(&gen->jam_rng) - 1.0);
      train->start += train->period + spread;
      train->cycles = kap_rng_uniform(&gen->jam_rng);
    }
    if (n >= train->start) {
      double hz = wrap_band(gen->if_hz + train->offset_hz, gen->sample_rate);
      double phase = 2.0 * M_PI * wrap_cycles(train->cycles + hz * (n - train->start) / gen->sample_rate);
      if (n < train->start + 1.0) train->pulses += train->on ? 1u : 0u;
      if (train->on) {
        i_sum += train->amplitude * cos(phase);
        q_sum += train->amplitude * sin(phase);
        train->samples++;
        gen->in_pulse = 1;
      }
    }
  }

  double gain = kap_if_agc_gain(gen) * gen->level;
  *i_val = gain * i_sum;
  *q_val = gain * q_sum;
}
