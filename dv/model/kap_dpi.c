// DPI-C entry points of the reference model

#include <math.h>
#include <string.h>

#include "kap_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static kap_ifgen if_gen;

void kap_dpi_begin(int channels, int has_glonass, int has_fine, long long period_ps,
                   long long latency_ps) {
  kap_m_begin(channels, has_glonass, has_fine, latency_ps);
  kap_m_set_period(period_ps);
}

// IF synthesis
void kap_dpi_if_init(double sample_rate, double if_hz, double sigma, int quantize, long long seed) {
  kap_if_init(&if_gen, sample_rate, if_hz, sigma, quantize, (uint64_t)seed);
}

int kap_dpi_if_add_gps(int prn, double doppler_hz, double code_phase, double cn0_dbhz, int data) {
  kap_code_cfg cfg;
  kap_code_gps(prn, &cfg);
  return kap_if_add(&if_gen, &cfg, 1.023e6, 1.0 / 1540.0, doppler_hz, code_phase, 0.0, cn0_dbhz, data);
}

int kap_dpi_if_add_glonass(double doppler_hz, double code_phase, double cn0_dbhz, int data) {
  kap_code_cfg cfg;
  kap_code_glonass(&cfg);
  return kap_if_add(&if_gen, &cfg, 0.511e6, 0.511 / 1602.0, doppler_hz, code_phase, 0.0, cn0_dbhz, data);
}

void kap_dpi_if_sample(int *i_out, int *q_out) { kap_if_next(&if_gen, i_out, q_out); }

unsigned kap_dpi_if_word(int sat, int which) { return kap_if_word(&if_gen, sat, which); }

// Data bit that a satellite carries at synthesizer sample 'sample'
int kap_dpi_if_data(int sat, long long sample) {
  double chips = kap_if_code_chips(&if_gen, sat, (double)sample);
  double periods = floor(chips / if_gen.sat[sat].length);
  return if_gen.sat[sat].data ? kap_if_data_bit(&if_gen.sat[sat], (int64_t)floor(periods / 20.0)) : 0;
}

void kap_dpi_if_phase(int sat, long long sample, unsigned *chip, unsigned *frac) {
  uint32_t c, f;
  kap_if_code_phase(&if_gen, sat, (uint64_t)sample, &c, &f);
  *chip = c;
  *frac = f;
}

// Interference in the IF synthesis
int kap_dpi_if_add_cw(double offset_hz, double jnr_db, double sweep_hz_per_s, double sweep_span_hz) {
  return kap_if_add_cw(&if_gen, offset_hz, jnr_db, sweep_hz_per_s, sweep_span_hz);
}

int kap_dpi_if_add_pulses(double offset_hz, double jnr_db, double width_s, double period_s,
                          double jitter_s) {
  return kap_if_add_pulses(&if_gen, offset_hz, jnr_db, width_s, period_s, jitter_s);
}

void kap_dpi_if_cw_enable(int cw, int on) { kap_if_cw_enable(&if_gen, cw, on); }
void kap_dpi_if_pulses_enable(int train, int on) { kap_if_pulses_enable(&if_gen, train, on); }
void kap_dpi_if_set_level(double step_db) { kap_if_set_level(&if_gen, step_db); }
double kap_dpi_if_agc_gain(void) { return kap_if_agc_gain(&if_gen); }
double kap_dpi_if_cw_hz(int cw) { return kap_if_cw_hz(&if_gen, cw); }

// Whether the last sample drawn was inside a pulse
int kap_dpi_if_in_pulse(void) { return if_gen.in_pulse; }

long long kap_dpi_if_pulse_count(int train) { return (long long)if_gen.pulse[train].pulses; }
long long kap_dpi_if_pulse_samples(int train) { return (long long)if_gen.pulse[train].samples; }

// Staging words of a code: 0 mode, 1 poly, 2 init, 3 mask, 4 noise mask
static unsigned code_word(const kap_code_cfg *cfg, int which) {
  switch (which) {
    case 0:
      return cfg->mode;
    case 1:
      return cfg->g1_poly | (cfg->g2_poly << 16);
    case 2:
      return cfg->g1_init | (cfg->g2_init << 16);
    case 3:
      return cfg->g1_mask | (cfg->g2_mask << 16);
    default:
      return cfg->g1_noise_mask | (cfg->g2_noise_mask << 16);
  }
}

unsigned kap_dpi_gps_word(int prn, int which) {
  kap_code_cfg cfg;
  kap_code_gps(prn, &cfg);
  return code_word(&cfg, which);
}

unsigned kap_dpi_glonass_word(int which) {
  kap_code_cfg cfg;
  kap_code_glonass(&cfg);
  return code_word(&cfg, which);
}

unsigned kap_dpi_sat_word(int sat, int which) { return code_word(&if_gen.sat[sat].code, which); }

int kap_dpi_sat_mode(int sat) { return (int)if_gen.sat[sat].code.mode; }

// Arithmetic helpers for test set-up
unsigned kap_dpi_derived_inc(unsigned rate, unsigned dopp, unsigned ratio) {
  return kap_derived_inc(rate, dopp, ratio, NULL);
}

long long kap_dpi_next_epoch(long long t_start, unsigned chip, unsigned frac, unsigned inc,
                             int length, long long after) {
  return (long long)kap_next_epoch((uint64_t)t_start, chip, frac, inc, length, (uint64_t)after);
}

unsigned kap_dpi_random(long long *state) {
  uint64_t s = (uint64_t)*state;
  uint64_t value = kap_splitmix64(&s);
  *state = (long long)s;
  return (unsigned)(value >> 32);
}

// Timeline
void kap_dpi_sample(long long t, int i, int q) { kap_m_sample(t, i, q); }
void kap_dpi_core_reset(long long t) { kap_m_core_reset(t); }
void kap_dpi_core_release(long long t) { kap_m_core_release(t); }
void kap_dpi_sample_reset(long long t) { kap_m_sample_reset(t); }
void kap_dpi_resolve_count(long long t, long long count) { kap_m_resolve_count(t, (uint64_t)count); }
void kap_dpi_core_pause(long long t) { kap_m_core_pause(t); }
void kap_dpi_core_resume(long long t) { kap_m_core_resume(t); }

void kap_dpi_write(long long t_a, long long t_b, int addr, int data, int strb, int resp) {
  kap_m_write(t_a, t_b, (uint32_t)addr, (uint32_t)data, (uint32_t)strb, resp);
}

void kap_dpi_read(long long t_a, long long t_b, int addr, int data, int resp) {
  kap_m_read(t_a, t_b, (uint32_t)addr, (uint32_t)data, resp);
}

void kap_dpi_record(long long t, long long b0, long long b1, long long b2, long long b3,
                    long long b4, long long b5, long long b6, long long b7) {
  uint64_t beat[8] = {(uint64_t)b0, (uint64_t)b1, (uint64_t)b2, (uint64_t)b3,
                      (uint64_t)b4, (uint64_t)b5, (uint64_t)b6, (uint64_t)b7};
  kap_m_record(t, beat);
}

void kap_dpi_record_lost(long long t_from, long long t_to, int ch, int dump) {
  kap_m_record_lost(t_from, t_to, ch, dump);
}

int kap_dpi_check(void) { return kap_m_check(); }
int kap_dpi_message_count(void) { return kap_m_message_count(); }
const char *kap_dpi_message(int index) { return kap_m_message(index); }

int kap_dpi_expected(int index, long long *b0, long long *b1, long long *b2, long long *b3,
                     long long *b4, long long *b5, long long *b6, long long *b7) {
  uint64_t beat[8];
  memset(beat, 0, sizeof beat);
  int valid = kap_m_expected(index, beat);
  *b0 = (long long)beat[0];
  *b1 = (long long)beat[1];
  *b2 = (long long)beat[2];
  *b3 = (long long)beat[3];
  *b4 = (long long)beat[4];
  *b5 = (long long)beat[5];
  *b6 = (long long)beat[6];
  *b7 = (long long)beat[7];
  return valid;
}

long long kap_dpi_if_index(void) { return (long long)if_gen.index; }
long long kap_dpi_fed(void) { return (long long)kap_m_fed_samples(); }
int kap_dpi_pack_phase(void) { return kap_m_pack_phase(); }
long long kap_dpi_count(void) { return (long long)kap_m_count(); }
int kap_dpi_era(void) { return kap_m_era(); }
int kap_dpi_drops(void) { return (int)kap_m_drops(); }
long long kap_dpi_dumps(void) { return (long long)kap_m_dumps_expected(); }
long long kap_dpi_loop_mask(int beat) { return (long long)kap_loop_field_mask[beat & 7]; }

#ifdef __cplusplus
}
#endif
