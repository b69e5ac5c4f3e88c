// DPI-C entry points of the acquisition model

#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "kap_acq_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define UNKNOWN_COUNT (~0ull)

static kap_acq_log sample_log;
static kap_code_cfg table[KAP_ACQ_CODES];
static kap_acq_snapshot snapshot;
static int snapshot_valid;
static kap_acq_search search;
static int search_valid;
static kap_acq_fine fine;
static uint32_t published[KAP_ACQ_FRAME];
static uint32_t result_word[8];

void kap_acq_dpi_init(void) {
  kap_acq_tables_init();
  kap_acq_log_clear(&sample_log, 0);
  memset(table, 0, sizeof table);
  snapshot_valid = 0;
  if (search_valid) kap_acq_search_free(&search);
  search_valid = 0;
}

// Sample log. A core reset restarts the count at 0; after a sample reset the count of
// the next sample is unknown until the block reports one.
void kap_acq_dpi_log_clear(long long first_count) {
  kap_acq_log_clear(&sample_log, first_count < 0 ? UNKNOWN_COUNT : (uint64_t)first_count);
}

void kap_acq_dpi_log_resolve(long long first_count) { sample_log.first_count = (uint64_t)first_count; }

int kap_acq_dpi_log_resolved(void) { return sample_log.first_count != UNKNOWN_COUNT; }

long long kap_acq_dpi_log_first(void) { return (long long)sample_log.first_count; }

void kap_acq_dpi_sample(long long t, int i, int q, int generator, long long source_index) {
  kap_acq_log_add(&sample_log, t, i, q, (uint32_t)generator, (uint64_t)source_index);
}

long long kap_acq_dpi_logged(void) { return (long long)sample_log.count; }

// Time at which the sample with this count was taken, or -1
long long kap_acq_dpi_time_of(long long count) {
  uint64_t index;
  if (!kap_acq_log_index(&sample_log, (uint64_t)count, &index)) return -1;
  return sample_log.time[index];
}

// Code table as written by the test
void kap_acq_dpi_table(int entry, int mode, int poly, int init, int taps) {
  kap_code_cfg *cfg = &table[entry & 31];
  memset(cfg, 0, sizeof *cfg);
  cfg->mode = (uint32_t)mode & 1u;
  cfg->g1_poly = (uint32_t)poly & 0x3FFu;
  cfg->g2_poly = ((uint32_t)poly >> 16) & 0x3FFu;
  cfg->g1_init = (uint32_t)init & 0x3FFu;
  cfg->g2_init = ((uint32_t)init >> 16) & 0x3FFu;
  cfg->g1_mask = (uint32_t)taps & 0x3FFu;
  cfg->g2_mask = ((uint32_t)taps >> 16) & 0x3FFu;
}

int kap_acq_dpi_length(int entry) { return kap_code_length(table[entry & 31].mode); }

// The logged samples from one index on as the mitigation front end gives them to the
// acquisition front, with the loads the scoreboard knows so far
static int8_t *front_i;
static int8_t *front_q;
static uint64_t front_capacity;

static void mitigated_from(uint64_t index) {
  uint64_t inputs = sample_log.count - index;
  if (inputs > front_capacity) {
    front_capacity = inputs;
    front_i = (int8_t *)realloc(front_i, (size_t)inputs);
    front_q = (int8_t *)realloc(front_q, (size_t)inputs);
  }
  memcpy(front_i, sample_log.i + index, (size_t)inputs);
  memcpy(front_q, sample_log.q + index, (size_t)inputs);
  int missing = kap_m_front_end(sample_log.time + index, front_i, front_q, inputs);
  if (missing) {
    printf("ERROR acquisition model: %d logged samples are not in the scoreboard's log\n", missing);
  }
}

// Snapshots, from the samples of the ring start c0 on
static int snapshot_from(long long c0, int by_count, long long t_s, long long start_output,
                         int if_word, int rate, int shift) {
  uint64_t index;
  snapshot_valid = 0;
  if (!kap_acq_log_index(&sample_log, (uint64_t)c0, &index)) return KAP_ACQ_SNAP_SHORT;
  mitigated_from(index);
  const int8_t *in_i = front_i;
  const int8_t *in_q = front_q;
  uint64_t inputs = sample_log.count - index;
  int code = by_count ? kap_acq_snapshot_build(&snapshot, in_i, in_q, inputs, (uint64_t)c0,
                                               (uint32_t)if_word, (uint32_t)rate, shift,
                                               (uint64_t)t_s)
                      : kap_acq_snapshot_first(&snapshot, in_i, in_q, inputs, (uint64_t)c0,
                                               (uint32_t)if_word, (uint32_t)rate, shift,
                                               (uint64_t)start_output);
  snapshot_valid = code == KAP_ACQ_SNAP_OK;
  return code;
}

int kap_acq_dpi_snapshot(long long c0, long long t_s, int if_word, int rate, int shift) {
  return snapshot_from(c0, 1, t_s, 0, if_word, rate, shift);
}

int kap_acq_dpi_snapshot_first(long long c0, long long start_output, int if_word, int rate,
                               int shift) {
  return snapshot_from(c0, 0, 0, start_output, if_word, rate, shift);
}

const char *kap_acq_dpi_snapshot_error(int code) { return kap_acq_snapshot_error(code); }

long long kap_acq_dpi_snap_ts(void) { return (long long)snapshot.t_s; }
long long kap_acq_dpi_snap_output(void) { return (long long)snapshot.start_output; }
int kap_acq_dpi_snap_power(void) { return (int)snapshot.power; }
int kap_acq_dpi_snap_ef(void) { return snapshot.e_f; }

// Count of the sample that closes the snapshot (which 0) or the segment before it (1)
long long kap_acq_dpi_snap_close(int which) {
  return (long long)(snapshot.c0 + (which ? snapshot.segment_end_input : snapshot.end_input));
}

// Whether every input of the snapshot came from one run of the IF synthesizer, and
// that run's index of the input sample at T_s
int kap_acq_dpi_snap_generator(int generator) {
  uint64_t first, last;
  if (!snapshot_valid) return 0;
  if (!kap_acq_log_index(&sample_log, snapshot.t_s, &first)) return 0;
  if (!kap_acq_log_index(&sample_log, snapshot.c0 + snapshot.end_input, &last)) return 0;
  for (uint64_t n = first; n <= last; n++) {
    if (sample_log.generator[n] != (uint32_t)generator) return 0;
  }
  return 1;
}

long long kap_acq_dpi_snap_source(void) {
  uint64_t index;
  if (!kap_acq_log_index(&sample_log, snapshot.t_s, &index)) return -1;
  return (long long)sample_log.source_index[index];
}

// Coarse search of one code table entry on the last snapshot
int kap_acq_dpi_search(int entry, int bin_start, int bin_step, int bins, int noncoh, int e_c) {
  if (!snapshot_valid) return 0;
  if (search_valid) kap_acq_search_free(&search);
  kap_acq_search_run(&snapshot, kap_code_get(&table[entry & 31]), (uint32_t)bin_start,
                     (uint32_t)bin_step, bins, noncoh, e_c, &search);
  search_valid = 1;
  return 1;
}

int kap_acq_dpi_search_best_bin(void) { return search.best_bin; }
int kap_acq_dpi_search_tau(int bin) { return search.peak[bin].tau; }
double kap_acq_dpi_search_peak(int bin) { return search.peak[bin].peak; }
double kap_acq_dpi_search_second(int bin) { return search.peak[bin].second; }
double kap_acq_dpi_search_sum(int bin, int tau) { return search.sums[bin * KAP_ACQ_FRAME + (tau & 2047)]; }
double kap_acq_dpi_search_best_margin(void) { return search.best_margin; }
double kap_acq_dpi_search_peak_margin(void) { return search.peak_margin; }
int kap_acq_dpi_search_ec(void) { return search.e_c.e_c; }
int kap_acq_dpi_search_ec_alt(void) { return search.e_c.alternative; }

// Sums the block published, and the peak rules applied to them
void kap_acq_dpi_put_sum(int index, int value) { published[index & 2047] = (uint32_t)value; }

int kap_acq_dpi_compare_sums(int bin, double *error_db, double *peak_error) {
  kap_acq_sum_check check;
  kap_acq_sums_compare(published, search.sums + (size_t)bin * KAP_ACQ_FRAME, &check);
  *error_db = check.error_db;
  *peak_error = check.peak_error;
  return check.pass;
}

void kap_acq_dpi_published_peak(int *peak, int *tau, int *second) {
  uint32_t p, s;
  kap_acq_peak_find_u32(published, &p, tau, &s);
  *peak = (int)p;
  *second = (int)s;
}

int kap_acq_dpi_detect(int peak, int second, int threshold) {
  return kap_acq_detect((uint32_t)peak, (uint32_t)second, (uint32_t)threshold);
}

void kap_acq_dpi_code_phase(int tau, int length, int *chip, int *frac) {
  uint32_t c, f;
  kap_acq_code_phase(tau, length, &c, &f);
  *chip = (int)c;
  *frac = (int)f;
}

int kap_acq_dpi_search_exponent(int power) { return kap_acq_search_exponent((uint32_t)power); }

// Fine stage on the last snapshot
int kap_acq_dpi_fine(int entry, int w_b, int tau, int e_f) {
  kap_acq_fine_run(&snapshot, kap_code_get(&table[entry & 31]), (uint32_t)w_b, tau, e_f, &fine);
  return fine.bin_signed;
}

int kap_acq_dpi_fine_accepts(int bin) { return kap_acq_fine_accepts(&fine, bin & 0xFF); }
int kap_acq_dpi_fine_flips(void) { return kap_acq_fine_sign_changes(&fine); }

// NumPy check: the snapshot, the code entry, the search settings, the result words and
// the published sums go to a file that the script reads; its verdict is the exit code
void kap_acq_dpi_put_word(int index, int value) { result_word[index & 7] = (uint32_t)value; }

int kap_acq_dpi_numpy(const char *script, int entry, int bin_start, int bin_step, int bins,
                      int noncoh, int threshold, int power, int published_info) {
  char path[256];
  char command[1024];
  char line[512];
  const char *folder = getenv("TMPDIR");
  const char *python = getenv("KAP_PYTHON");
  const kap_code_cfg *cfg = &table[entry & 31];

  if (!snapshot_valid) {
    printf("[numpy] no checked snapshot to send\n");
    return 1;
  }
  snprintf(path, sizeof path, "%s/kap_acq_numpy_XXXXXX", folder && *folder ? folder : "/tmp");
  int handle = mkstemp(path);
  if (handle < 0) {
    printf("[numpy] cannot create %s\n", path);
    return 1;
  }
  FILE *out = fdopen(handle, "w");
  fprintf(out, "mode %u\npoly %u\ninit %u\ntaps %u\n", cfg->mode,
          cfg->g1_poly | (cfg->g2_poly << 16), cfg->g1_init | (cfg->g2_init << 16),
          cfg->g1_mask | (cfg->g2_mask << 16));
  fprintf(out, "bin_start %u\nbin_step %u\nbins %d\nnoncoh %d\nthreshold %u\n",
          (uint32_t)bin_start, (uint32_t)bin_step, bins, noncoh, (uint32_t)threshold);
  fprintf(out, "power %u\ncorr_info %u\n", (uint32_t)power, (uint32_t)published_info);
  for (int k = 0; k < 8; k++) fprintf(out, "w%d %u\n", k, result_word[k]);
  fprintf(out, "snapshot %d\n", KAP_ACQ_RING);
  for (int n = 0; n < KAP_ACQ_RING; n++) fprintf(out, "%d %d\n", snapshot.i[n], snapshot.q[n]);
  fprintf(out, "sums %d\n", KAP_ACQ_FRAME);
  for (int t = 0; t < KAP_ACQ_FRAME; t++) fprintf(out, "%u\n", published[t]);
  fclose(out);

  snprintf(command, sizeof command, "%s %s %s 2>&1", python && *python ? python : "python3",
           script, path);
  FILE *pipe = popen(command, "r");
  if (!pipe) {
    printf("[numpy] cannot run %s\n", command);
    unlink(path);
    return 1;
  }
  while (fgets(line, sizeof line, pipe)) printf("[numpy] %s", line);
  int status = pclose(pipe);
  fflush(stdout);
  unlink(path);
  return status == 0 ? 0 : 1;
}

// Seed of the IF synthesizer whose first satellite changes its data bit at the first
// bit edge after code_phase chips. kap_if_add draws the data seed as the first number
// after kap_if_init, and the test confirms the flip in the snapshot itself.
long long kap_acq_dpi_flip_seed(long long first, double code_phase, int length) {
  int64_t bit = (int64_t)floor(floor(code_phase / length) / 20.0);
  for (long long seed = first; seed < first + 1000; seed++) {
    kap_rng rng;
    kap_if_sat sat;
    kap_rng_seed(&rng, (uint64_t)seed);
    memset(&sat, 0, sizeof sat);
    sat.data_seed = kap_rng_next(&rng);
    if (kap_if_data_bit(&sat, bit) != kap_if_data_bit(&sat, bit + 1)) return seed;
  }
  return -1;
}

// Trial generator. The trials draw their codes, code phases and Doppler from here and
// not from the simulator's own random stream, so every simulator runs the same trial
// set for a seed.
static kap_rng trial_rng;

void kap_acq_dpi_trial_seed(long long seed) { kap_rng_seed(&trial_rng, (uint64_t)seed); }

int kap_acq_dpi_trial_below(int bound) {
  return bound > 0 ? (int)kap_rng_below(&trial_rng, (uint32_t)bound) : 0;
}

double kap_acq_dpi_trial_uniform(void) { return kap_rng_uniform(&trial_rng); }

#ifdef __cplusplus
}
#endif
