// Acquisition reference model: bit-exact front end and fine-stage dumps, floating-point FFTs

#include "kap_acq_model.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

int kap_acq_cos[256];
int kap_acq_sin[256];

void kap_acq_tables_init(void) {
  for (int i = 0; i < 256; i++) {
    double angle = 2.0 * M_PI * (i + 0.5) / 256.0;
    kap_acq_cos[i] = (int)lround(127.0 * cos(angle));
    kap_acq_sin[i] = (int)lround(127.0 * sin(angle));
  }
}

// Fixed-point helpers

int kap_acq_bitlength(uint64_t value) {
  int bits = 0;
  while (value) {
    bits++;
    value >>= 1;
  }
  return bits;
}

static int64_t floor_div_pow2(int64_t value, int shift) {
  int64_t divisor = (int64_t)1 << shift;
  int64_t quotient = value / divisor;
  if ((value % divisor) != 0 && value < 0) quotient--;
  return quotient;
}

int64_t kap_acq_rnd(int64_t value, int shift) {
  if (shift <= 0) return value;
  return floor_div_pow2(value + ((int64_t)1 << (shift - 1)), shift);
}

int64_t kap_acq_sat(int64_t value, int bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -((int64_t)1 << (bits - 1));
  if (value > high) return high;
  if (value < low) return low;
  return value;
}

static int floor_half(int value) { return value >= 0 ? value / 2 : -((-value + 1) / 2); }

int kap_acq_search_exponent(uint32_t power) {
  int e = floor_half(kap_acq_bitlength(power) - 19);
  if (e < -4) e = -4;
  if (e > 11) e = 11;
  return e;
}

// FFT halving schedule. An excess starts at 2h - S and grows by one at every stage; a
// stage with a positive excess halves and takes two off it.

uint32_t kap_acq_halving_stages(int halvings, int stages) {
  uint32_t mask = 0;
  int excess = 2 * halvings - stages;
  for (int s = 0; s < stages; s++) {
    excess++;
    if (excess > 0) {
      mask |= 1u << s;
      excess -= 2;
    }
  }
  return mask;
}

int kap_acq_halving_count(uint32_t stages) {
  int count = 0;
  for (; stages; stages &= stages - 1) count++;
  return count;
}

// Gain of each frame in powers of two: the forward frame takes y x 2^max(0, -E_f); the
// stored code spectrum is 2^17 r through the code frame, rounded to a quarter; the
// product drops E_c; the inverse frame's unscaled sum is 2,048 times the correlation.
// The magnitude stage divides by 256.
double kap_acq_sum_scale(int e_f, int e_c) {
  int forward_halvings = e_f > 0 ? e_f : 0;
  int forward = (e_f < 0 ? -e_f : 0) -
                kap_acq_halving_count(kap_acq_halving_stages(forward_halvings,
                                                             KAP_ACQ_FRAME_STAGES));
  int code = 17 - kap_acq_halving_count(kap_acq_halving_stages(KAP_ACQ_FRAME_STAGES,
                                                               KAP_ACQ_FRAME_STAGES)) - 2;
  int inverse = KAP_ACQ_FRAME_LOG2 -
                kap_acq_halving_count(kap_acq_halving_stages(KAP_ACQ_INVERSE_HALVINGS,
                                                             KAP_ACQ_FRAME_STAGES));
  int amplitude = forward + code - e_c + inverse;
  return ldexp(1.0, 2 * amplitude - 8);
}

// Front end

void kap_acq_front_restart(kap_acq_front *front, uint32_t if_word, uint32_t rate, int shift) {
  memset(front, 0, sizeof *front);
  front->if_word = if_word;
  front->rate = rate;
  front->shift = shift;
}

int kap_acq_front_step(kap_acq_front *front, int i, int q, int *out_i, int *out_q,
                       uint64_t *first_input) {
  int index = (int)(front->theta >> 24);
  int c = kap_acq_cos[index];
  int s = kap_acq_sin[index];
  int closes = 0;

  front->acc_i += (int64_t)i * c + (int64_t)q * s;
  front->acc_q += (int64_t)q * c - (int64_t)i * s;
  front->theta += front->if_word;

  if ((uint64_t)front->rho + front->rate >= 0x100000000ull) {
    *out_i = (int)kap_acq_sat(kap_acq_rnd(front->acc_i, front->shift), 8);
    *out_q = (int)kap_acq_sat(kap_acq_rnd(front->acc_q, front->shift), 8);
    *first_input = front->first_input;
    front->acc_i = 0;
    front->acc_q = 0;
    front->first_input = front->inputs + 1;
    front->outputs++;
    closes = 1;
  }
  front->rho += front->rate;
  front->inputs++;
  return closes;
}

// Snapshot

static void snapshot_power(kap_acq_snapshot *snap) {
  uint64_t power = 0;
  for (int n = 0; n < KAP_ACQ_RING; n++) {
    power += (uint64_t)((int)snap->i[n] * snap->i[n] + (int)snap->q[n] * snap->q[n]);
  }
  snap->power = (uint32_t)power;
  snap->e_f = kap_acq_search_exponent(snap->power);
}

// Runs the front from c0 and keeps outputs from the first one whose first input is at
// t_s (by_count) or from output number start_output
static int snapshot_collect(kap_acq_snapshot *snap, const int8_t *in_i, const int8_t *in_q,
                            uint64_t inputs, uint64_t c0, uint32_t if_word, uint32_t rate,
                            int shift, int by_count, uint64_t t_s, uint64_t start_output) {
  kap_acq_front front;
  int out_i, out_q;
  uint64_t first;
  int64_t kept = -1;

  memset(snap, 0, sizeof *snap);
  snap->c0 = c0;
  if (by_count && t_s < c0) return KAP_ACQ_SNAP_BEFORE_START;
  kap_acq_front_restart(&front, if_word, rate, shift);
  for (uint64_t n = 0; n < inputs; n++) {
    uint64_t output = front.outputs;
    if (!kap_acq_front_step(&front, in_i[n], in_q[n], &out_i, &out_q, &first)) continue;
    if (kept < 0) {
      if (by_count) {
        if (c0 + first < t_s) continue;
        if (c0 + first > t_s) return KAP_ACQ_SNAP_NOT_OUTPUT;
      } else if (output < start_output) {
        continue;
      }
      kept = 0;
      snap->start_output = output;
      snap->t_s = c0 + first;
    }
    snap->i[kept] = (int8_t)out_i;
    snap->q[kept] = (int8_t)out_q;
    if (kept == KAP_ACQ_RING - KAP_ACQ_SEGMENT - 1) snap->segment_end_input = n;
    kept++;
    if (kept == KAP_ACQ_RING) {
      snap->end_input = n;
      snapshot_power(snap);
      return snap->start_output % KAP_ACQ_SEGMENT ? KAP_ACQ_SNAP_NOT_SEGMENT : KAP_ACQ_SNAP_OK;
    }
  }
  return KAP_ACQ_SNAP_SHORT;
}

int kap_acq_snapshot_build(kap_acq_snapshot *snap, const int8_t *in_i, const int8_t *in_q,
                           uint64_t inputs, uint64_t c0, uint32_t if_word, uint32_t rate,
                           int shift, uint64_t t_s) {
  return snapshot_collect(snap, in_i, in_q, inputs, c0, if_word, rate, shift, 1, t_s, 0);
}

int kap_acq_snapshot_first(kap_acq_snapshot *snap, const int8_t *in_i, const int8_t *in_q,
                           uint64_t inputs, uint64_t c0, uint32_t if_word, uint32_t rate,
                           int shift, uint64_t start_output) {
  return snapshot_collect(snap, in_i, in_q, inputs, c0, if_word, rate, shift, 0, 0,
                          start_output);
}

const char *kap_acq_snapshot_error(int code) {
  switch (code) {
    case KAP_ACQ_SNAP_OK:
      return "ok";
    case KAP_ACQ_SNAP_NOT_OUTPUT:
      return "T_s is not the first input sample of any output since C0";
    case KAP_ACQ_SNAP_NOT_SEGMENT:
      return "snapshot sample 0 is not at a segment boundary";
    case KAP_ACQ_SNAP_SHORT:
      return "fewer samples logged than the snapshot needs";
    default:
      return "T_s is before C0";
  }
}

// Replica and rotator

void kap_acq_replica(const kap_code_table *code, int replica[KAP_ACQ_FRAME]) {
  int length = code->length;
  for (int k = 0; k < KAP_ACQ_FRAME; k++) {
    int chip = (int)(((int64_t)k * length) / KAP_ACQ_FRAME);
    replica[k] = code->chip[chip] ? -1 : 1;
  }
}

void kap_acq_rotate(int i, int q, uint32_t phase, int64_t *out_i, int64_t *out_q) {
  int index = (int)(phase >> 24);
  int c = kap_acq_cos[index];
  int s = kap_acq_sin[index];
  *out_i = (int64_t)i * c + (int64_t)q * s;
  *out_q = (int64_t)q * c - (int64_t)i * s;
}

uint32_t kap_acq_bin_word(uint32_t bin_start, uint32_t bin_step, int bin) {
  return bin_start + (uint32_t)bin * bin_step;
}

// FFT

void kap_acq_fft(double *re, double *im, int points, int inverse) {
  for (int a = 1, b = 0; a < points; a++) {
    int bit = points >> 1;
    for (; b & bit; bit >>= 1) b ^= bit;
    b ^= bit;
    if (a < b) {
      double t = re[a];
      re[a] = re[b];
      re[b] = t;
      t = im[a];
      im[a] = im[b];
      im[b] = t;
    }
  }
  for (int span = 2; span <= points; span <<= 1) {
    double angle = (inverse ? 2.0 : -2.0) * M_PI / span;
    for (int start = 0; start < points; start += span) {
      for (int k = 0; k < span / 2; k++) {
        double wr = cos(angle * k);
        double wi = sin(angle * k);
        int top = start + k;
        int bottom = top + span / 2;
        double xr = re[bottom] * wr - im[bottom] * wi;
        double xi = re[bottom] * wi + im[bottom] * wr;
        re[bottom] = re[top] - xr;
        im[bottom] = im[top] - xi;
        re[top] += xr;
        im[top] += xi;
      }
    }
  }
}

// Code exponent. The stored spectrum is about 16 times the DFT of the replica, rounded
// and saturated to 16 bits.
void kap_acq_code_exponent(const int replica[KAP_ACQ_FRAME], kap_acq_code_exp *out) {
  static double re[KAP_ACQ_FRAME], im[KAP_ACQ_FRAME];
  double largest = 0.0;
  for (int k = 0; k < KAP_ACQ_FRAME; k++) {
    re[k] = replica[k];
    im[k] = 0.0;
  }
  kap_acq_fft(re, im, KAP_ACQ_FRAME, 0);
  for (int k = 0; k < KAP_ACQ_FRAME; k++) {
    if (fabs(re[k]) > largest) largest = fabs(re[k]);
    if (fabs(im[k]) > largest) largest = fabs(im[k]);
  }
  largest *= 16.0;
  if (largest > 32767.0) largest = 32767.0;
  out->largest = largest;
  out->e_c = kap_acq_bitlength((uint64_t)llround(largest));
  out->alternative = -1;

  // Within 1 % of a power of two the fixed-point rounding decides
  int above = kap_acq_bitlength((uint64_t)floor(largest * 1.01));
  int below = kap_acq_bitlength((uint64_t)floor(largest * 0.99));
  if (above != out->e_c) out->alternative = above;
  if (below != out->e_c) out->alternative = below;
}

// Peak rules

static int circular_distance(int a, int b) {
  int d = abs(a - b);
  return d < KAP_ACQ_FRAME - d ? d : KAP_ACQ_FRAME - d;
}

void kap_acq_peak_find(const double *sums, kap_acq_peak *out) {
  out->peak = sums[0];
  out->tau = 0;
  for (int t = 1; t < KAP_ACQ_FRAME; t++) {
    if (sums[t] > out->peak) {
      out->peak = sums[t];
      out->tau = t;
    }
  }
  out->second = 0.0;
  out->second_tau = -1;
  for (int t = 0; t < KAP_ACQ_FRAME; t++) {
    if (circular_distance(t, out->tau) <= KAP_ACQ_MIN_SPACING) continue;
    if (out->second_tau < 0 || sums[t] > out->second) {
      out->second = sums[t];
      out->second_tau = t;
    }
  }
}

void kap_acq_peak_find_u32(const uint32_t *sums, uint32_t *peak, int *tau, uint32_t *second) {
  *peak = sums[0];
  *tau = 0;
  for (int t = 1; t < KAP_ACQ_FRAME; t++) {
    if (sums[t] > *peak) {
      *peak = sums[t];
      *tau = t;
    }
  }
  *second = 0;
  for (int t = 0; t < KAP_ACQ_FRAME; t++) {
    if (circular_distance(t, *tau) > KAP_ACQ_MIN_SPACING && sums[t] > *second) *second = sums[t];
  }
}

// PEAK 0 never detects. A snapshot without energy gives PEAK = SECOND = 0, which the
// ratio test alone would pass.
int kap_acq_detect(uint32_t peak, uint32_t second, uint32_t threshold) {
  return peak > 0 && (uint64_t)peak * 256u >= (uint64_t)(threshold & 0xFFFFu) * second;
}

void kap_acq_code_phase(int tau, int length, uint32_t *chip, uint32_t *frac) {
  uint32_t q = (uint32_t)((KAP_ACQ_FRAME - tau) % KAP_ACQ_FRAME);
  uint32_t v = q * (uint32_t)length;
  *chip = v / KAP_ACQ_FRAME;
  *frac = (v % KAP_ACQ_FRAME) << 21;
}

// Coarse search

void kap_acq_search_run(const kap_acq_snapshot *snap, const kap_code_table *code,
                        uint32_t bin_start, uint32_t bin_step, int bins, int noncoh, int e_c,
                        kap_acq_search *out) {
  static double code_re[KAP_ACQ_FRAME], code_im[KAP_ACQ_FRAME];
  static double re[KAP_ACQ_FRAME], im[KAP_ACQ_FRAME];
  int replica[KAP_ACQ_FRAME];

  memset(out, 0, sizeof *out);
  out->bins = bins;
  out->noncoh = noncoh;
  out->bin_start = bin_start;
  out->bin_step = bin_step;
  out->e_f = snap->e_f;
  kap_acq_replica(code, replica);
  kap_acq_code_exponent(replica, &out->e_c);

  // The caller may pin the code exponent to the one the block reported, once that one
  // has been checked against the model
  int exponent_c = e_c >= 0 ? e_c : out->e_c.e_c;
  out->exponent = out->e_f + exponent_c;
  double scale = kap_acq_sum_scale(out->e_f, exponent_c);

  for (int k = 0; k < KAP_ACQ_FRAME; k++) {
    code_re[k] = replica[k];
    code_im[k] = 0.0;
  }
  kap_acq_fft(code_re, code_im, KAP_ACQ_FRAME, 0);

  out->sums = (double *)calloc((size_t)bins * KAP_ACQ_FRAME, sizeof(double));
  for (int b = 0; b < bins; b++) {
    uint32_t w = kap_acq_bin_word(bin_start, bin_step, b);
    double *sums = out->sums + (size_t)b * KAP_ACQ_FRAME;
    for (int m = 0; m < noncoh; m++) {
      for (int k = 0; k < KAP_ACQ_FRAME; k++) {
        int64_t yi, yq;
        int n = m * KAP_ACQ_FRAME + k;
        kap_acq_rotate(snap->i[n], snap->q[n], (uint32_t)k * w, &yi, &yq);
        re[k] = (double)yi;
        im[k] = (double)yq;
      }
      kap_acq_fft(re, im, KAP_ACQ_FRAME, 0);
      for (int k = 0; k < KAP_ACQ_FRAME; k++) {
        double a = re[k], c = im[k];
        re[k] = a * code_re[k] + c * code_im[k];
        im[k] = c * code_re[k] - a * code_im[k];
      }
      kap_acq_fft(re, im, KAP_ACQ_FRAME, 1);
      for (int t = 0; t < KAP_ACQ_FRAME; t++) {
        double cr = re[t] / KAP_ACQ_FRAME, ci = im[t] / KAP_ACQ_FRAME;
        sums[t] += cr * cr + ci * ci;
      }
    }
    for (int t = 0; t < KAP_ACQ_FRAME; t++) {
      sums[t] *= scale;
      if (sums[t] > 4294967295.0) sums[t] = 4294967295.0;
    }
    kap_acq_peak_find(sums, &out->peak[b]);
  }

  // Best bin and how clearly it and its peak stand out
  out->best_bin = 0;
  for (int b = 1; b < bins; b++) {
    if (out->peak[b].peak > out->peak[out->best_bin].peak) out->best_bin = b;
  }
  double best = out->peak[out->best_bin].peak;
  double runner = 0.0;
  for (int b = 0; b < bins; b++) {
    if (b != out->best_bin && out->peak[b].peak > runner) runner = out->peak[b].peak;
  }
  out->best_margin = best > 0.0 ? (best - runner) / best : 0.0;
  const double *sums = out->sums + (size_t)out->best_bin * KAP_ACQ_FRAME;
  double next = 0.0;
  for (int t = 0; t < KAP_ACQ_FRAME; t++) {
    if (t != out->peak[out->best_bin].tau && sums[t] > next) next = sums[t];
  }
  out->peak_margin = best > 0.0 ? (best - next) / best : 0.0;
}

void kap_acq_search_free(kap_acq_search *search) {
  free(search->sums);
  search->sums = NULL;
}

void kap_acq_sums_compare(const uint32_t *published, const double *reference,
                          kap_acq_sum_check *out) {
  double error = 0.0, energy = 0.0, peak_pub = 0.0, peak_ref = 0.0;
  for (int t = 0; t < KAP_ACQ_FRAME; t++) {
    double d = (double)published[t] - reference[t];
    error += d * d;
    energy += reference[t] * reference[t];
    if (published[t] > peak_pub) peak_pub = published[t];
    if (reference[t] > peak_ref) peak_ref = reference[t];
  }
  out->error_db = error > 0.0 ? 10.0 * log10(energy / error) : 999.0;
  out->peak_error = peak_ref > 0.0 ? fabs(peak_pub - peak_ref) / peak_ref : 1.0;
  out->pass = out->error_db >= KAP_ACQ_ERROR_DB && out->peak_error <= KAP_ACQ_PEAK_TOL;
}

// Fine stage: exact to the squared dumps, floating point through the 256-point FFT

void kap_acq_fine_run(const kap_acq_snapshot *snap, const kap_code_table *code, uint32_t w_b,
                      int tau, int e_f, kap_acq_fine *out) {
  int replica[KAP_ACQ_FRAME];
  double re[KAP_ACQ_FINE_POINTS], im[KAP_ACQ_FINE_POINTS];

  memset(out, 0, sizeof *out);
  kap_acq_replica(code, replica);
  for (int n = 0; n < KAP_ACQ_RING; n++) {
    int64_t yi, yq;
    kap_acq_rotate(snap->i[n], snap->q[n], (uint32_t)n * w_b, &yi, &yq);
    int r = replica[((n - tau) % KAP_ACQ_FRAME + KAP_ACQ_FRAME) % KAP_ACQ_FRAME];
    out->dump_re[n / KAP_ACQ_FINE_DUMP] += r * yi;
    out->dump_im[n / KAP_ACQ_FINE_DUMP] += r * yq;
  }
  for (int d = 0; d < KAP_ACQ_FINE_DUMPS; d++) {
    int64_t er = kap_acq_sat(kap_acq_rnd(out->dump_re[d], e_f + 7), 16);
    int64_t ei = kap_acq_sat(kap_acq_rnd(out->dump_im[d], e_f + 7), 16);
    out->square_re[d] = kap_acq_sat(er * er - ei * ei, 20);
    out->square_im[d] = kap_acq_sat(2 * er * ei, 20);
  }
  for (int k = 0; k < KAP_ACQ_FINE_POINTS; k++) {
    re[k] = k < KAP_ACQ_FINE_DUMPS ? (double)out->square_re[k] : 0.0;
    im[k] = k < KAP_ACQ_FINE_DUMPS ? (double)out->square_im[k] : 0.0;
  }
  kap_acq_fft(re, im, KAP_ACQ_FINE_POINTS, 0);
  out->bin = 0;
  for (int k = 0; k < KAP_ACQ_FINE_POINTS; k++) {
    out->power[k] = re[k] * re[k] + im[k] * im[k];
    out->total += out->power[k];
    if (out->power[k] > out->power[out->bin]) out->bin = k;
  }
  out->bin_signed = out->bin >= 128 ? out->bin - 256 : out->bin;
}

// A bin the fixed-point FFT may pick: its amplitude is within twice the error
// amplitude that 50 dB of SQNR allows of the largest one
int kap_acq_fine_accepts(const kap_acq_fine *fine, int bin) {
  double error = sqrt(fine->total * pow(10.0, -KAP_ACQ_SQNR_DB / 10.0));
  double best = sqrt(fine->power[fine->bin]);
  return sqrt(fine->power[bin & 0xFF]) >= best - 2.0 * error;
}

// Data-bit flips seen in the dumps where the signal is strong: the dumps are turned
// back by the fine frequency, projected on their common axis, and the signs of the
// clear ones (above half the mean size) are counted for changes
int kap_acq_fine_sign_changes(const kap_acq_fine *fine) {
  double re[KAP_ACQ_FINE_DUMPS], im[KAP_ACQ_FINE_DUMPS], proj[KAP_ACQ_FINE_DUMPS];
  double step = 2.0 * M_PI * fine->bin_signed / (2.0 * KAP_ACQ_FINE_POINTS);
  double sum_re = 0.0, sum_im = 0.0, mean = 0.0;
  int changes = 0, last = 0;

  for (int d = 0; d < KAP_ACQ_FINE_DUMPS; d++) {
    double c = cos(step * d), s = sin(step * d);
    re[d] = (double)fine->dump_re[d] * c + (double)fine->dump_im[d] * s;
    im[d] = (double)fine->dump_im[d] * c - (double)fine->dump_re[d] * s;
    sum_re += re[d] * re[d] - im[d] * im[d];
    sum_im += 2.0 * re[d] * im[d];
  }
  double axis = atan2(sum_im, sum_re) / 2.0;
  for (int d = 0; d < KAP_ACQ_FINE_DUMPS; d++) {
    proj[d] = re[d] * cos(axis) + im[d] * sin(axis);
    mean += fabs(proj[d]) / KAP_ACQ_FINE_DUMPS;
  }
  for (int d = 0; d < KAP_ACQ_FINE_DUMPS; d++) {
    if (fabs(proj[d]) < 0.5 * mean) continue;
    int sign = proj[d] > 0.0 ? 1 : -1;
    if (last && sign != last) changes++;
    last = sign;
  }
  return changes;
}

// Sample log

void kap_acq_log_clear(kap_acq_log *log, uint64_t first_count) {
  log->count = 0;
  log->first_count = first_count;
}

void kap_acq_log_add(kap_acq_log *log, int64_t time, int i, int q, uint32_t generator,
                     uint64_t source_index) {
  if (log->count == log->capacity) {
    uint64_t size = log->capacity ? 2 * log->capacity : 1u << 20;
    log->i = (int8_t *)realloc(log->i, size);
    log->q = (int8_t *)realloc(log->q, size);
    log->time = (int64_t *)realloc(log->time, size * sizeof(int64_t));
    log->generator = (uint32_t *)realloc(log->generator, size * sizeof(uint32_t));
    log->source_index = (uint64_t *)realloc(log->source_index, size * sizeof(uint64_t));
    log->capacity = size;
  }
  log->i[log->count] = (int8_t)i;
  log->q[log->count] = (int8_t)q;
  log->time[log->count] = time;
  log->generator[log->count] = generator;
  log->source_index[log->count] = source_index;
  log->count++;
}

int kap_acq_log_index(const kap_acq_log *log, uint64_t count, uint64_t *index) {
  if (count < log->first_count || count - log->first_count >= log->count) return 0;
  *index = count - log->first_count;
  return 1;
}

// Result words

void kap_acq_result_unpack(const uint32_t word[8], kap_acq_result *out) {
  out->valid = (int)(word[0] & 1u);
  out->detected = (int)((word[0] >> 1) & 1u);
  out->fine = (int)((word[0] >> 2) & 1u);
  out->era = (int)((word[0] >> 4) & 0xFu);
  out->entry = (int)((word[0] >> 8) & 0x1Fu);
  out->bin = (int)((word[0] >> 16) & 0x1Fu);
  out->tag = (int)((word[0] >> 24) & 0xFFu);
  out->t_s = (uint64_t)word[1] | ((uint64_t)(word[2] & 0xFFFFu) << 32);
  out->chip = (word[2] >> 16) & 0x3FFu;
  out->frac = word[3];
  out->doppler = word[4];
  out->peak = word[5];
  out->second = word[6];
  out->tau = (int)(word[7] & 0x7FFu);
  out->e_c = (int)((word[7] >> 11) & 0x1Fu);
  out->fine_bin = (int)(int8_t)((word[7] >> 16) & 0xFFu);
  int e_f = (int)((word[7] >> 24) & 0x1Fu);
  out->e_f = e_f >= 16 ? e_f - 32 : e_f;
}
