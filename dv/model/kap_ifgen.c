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
