// Acquisition reference model: front end, snapshot, FFT correlation and fine stage

#ifndef KAP_ACQ_MODEL_H
#define KAP_ACQ_MODEL_H

#include <stdint.h>

#include "kap_model.h"

#ifdef __cplusplus
extern "C" {
#endif

// Sizes
#define KAP_ACQ_FRAME 2048
#define KAP_ACQ_FRAME_LOG2 11
#define KAP_ACQ_RING 20480
#define KAP_ACQ_SEGMENT 512
#define KAP_ACQ_MAX_BINS 32
#define KAP_ACQ_MAX_NONCOH 10
#define KAP_ACQ_CODES 32
#define KAP_ACQ_FINE_DUMP 256
#define KAP_ACQ_FINE_DUMPS 80
#define KAP_ACQ_FINE_POINTS 256
#define KAP_ACQ_FINE_STEP_WORDS 32768u
#define KAP_ACQ_MIN_SPACING 2

// Tolerances the specification gives for the FFT path
#define KAP_ACQ_ERROR_DB 40.0
#define KAP_ACQ_PEAK_TOL 0.02
#define KAP_ACQ_SQNR_DB 50.0

// Rotator and front-end tables
extern int kap_acq_cos[256];
extern int kap_acq_sin[256];
void kap_acq_tables_init(void);

// Fixed-point helpers
int kap_acq_bitlength(uint64_t value);
int64_t kap_acq_rnd(int64_t value, int shift);
int64_t kap_acq_sat(int64_t value, int bits);
int kap_acq_search_exponent(uint32_t power);

// FFT halvings: the stages (bit s for stage s) at which a frame of the given number of
// radix-2 stages halves its words, and the scale of the non-coherent sums that the
// halvings of the forward, code and inverse frames give
#define KAP_ACQ_FRAME_STAGES 11
#define KAP_ACQ_FINE_STAGES 8
#define KAP_ACQ_INVERSE_HALVINGS 6
#define KAP_ACQ_FINE_HALVINGS 6

uint32_t kap_acq_halving_stages(int halvings, int stages);
int kap_acq_halving_count(uint32_t stages);
double kap_acq_sum_scale(int e_f, int e_c);

// Front end, restarted at a block
typedef struct {
  uint32_t if_word;
  uint32_t rate;
  int shift;
  uint32_t theta;
  uint32_t rho;
  int64_t acc_i;
  int64_t acc_q;
  uint64_t inputs;
  uint64_t outputs;
  uint64_t first_input;
} kap_acq_front;

void kap_acq_front_restart(kap_acq_front *front, uint32_t if_word, uint32_t rate, int shift);
int kap_acq_front_step(kap_acq_front *front, int i, int q, int *out_i, int *out_q,
                       uint64_t *first_input);

// Snapshot: 20,480 resampled samples and what the block reports about them
typedef struct {
  int8_t i[KAP_ACQ_RING];
  int8_t q[KAP_ACQ_RING];
  uint64_t c0;
  uint64_t t_s;
  uint64_t start_output;
  uint64_t end_input;
  uint64_t segment_end_input;
  uint32_t power;
  int e_f;
} kap_acq_snapshot;

enum {
  KAP_ACQ_SNAP_OK = 0,
  KAP_ACQ_SNAP_NOT_OUTPUT,
  KAP_ACQ_SNAP_NOT_SEGMENT,
  KAP_ACQ_SNAP_SHORT,
  KAP_ACQ_SNAP_BEFORE_START
};

int kap_acq_snapshot_build(kap_acq_snapshot *snap, const int8_t *in_i, const int8_t *in_q,
                           uint64_t inputs, uint64_t c0, uint32_t if_word, uint32_t rate,
                           int shift, uint64_t t_s);
int kap_acq_snapshot_first(kap_acq_snapshot *snap, const int8_t *in_i, const int8_t *in_q,
                           uint64_t inputs, uint64_t c0, uint32_t if_word, uint32_t rate,
                           int shift, uint64_t start_output);
const char *kap_acq_snapshot_error(int code);

// Replica and rotated samples
void kap_acq_replica(const kap_code_table *code, int replica[KAP_ACQ_FRAME]);
void kap_acq_rotate(int i, int q, uint32_t phase, int64_t *out_i, int64_t *out_q);

// Floating-point FFT, in place, radix 2
void kap_acq_fft(double *re, double *im, int points, int inverse);

// Code exponent from the floating-point code spectrum; alternative is -1 unless the
// largest component sits too near a power of two to tell
typedef struct {
  int e_c;
  int alternative;
  double largest;
} kap_acq_code_exp;

void kap_acq_code_exponent(const int replica[KAP_ACQ_FRAME], kap_acq_code_exp *out);

// Peak rules on one bin's sums
typedef struct {
  double peak;
  int tau;
  double second;
  int second_tau;
} kap_acq_peak;

void kap_acq_peak_find(const double *sums, kap_acq_peak *out);
void kap_acq_peak_find_u32(const uint32_t *sums, uint32_t *peak, int *tau, uint32_t *second);
int kap_acq_detect(uint32_t peak, uint32_t second, uint32_t threshold);
void kap_acq_code_phase(int tau, int length, uint32_t *chip, uint32_t *frac);

// Coarse search of one code on one snapshot, floating point
typedef struct {
  int bins;
  int noncoh;
  uint32_t bin_start;
  uint32_t bin_step;
  int e_f;
  kap_acq_code_exp e_c;
  int exponent;
  double *sums;
  kap_acq_peak peak[KAP_ACQ_MAX_BINS];
  int best_bin;
  double best_margin;
  double peak_margin;
} kap_acq_search;

void kap_acq_search_run(const kap_acq_snapshot *snap, const kap_code_table *code,
                        uint32_t bin_start, uint32_t bin_step, int bins, int noncoh, int e_c,
                        kap_acq_search *out);
void kap_acq_search_free(kap_acq_search *search);
uint32_t kap_acq_bin_word(uint32_t bin_start, uint32_t bin_step, int bin);

// Comparison of published sums with the reference: error energy in dB below the
// reference energy and the peak error as a fraction of the reference peak
typedef struct {
  double error_db;
  double peak_error;
  int pass;
} kap_acq_sum_check;

void kap_acq_sums_compare(const uint32_t *published, const double *reference,
                          kap_acq_sum_check *out);

// Fine stage
typedef struct {
  int64_t dump_re[KAP_ACQ_FINE_DUMPS];
  int64_t dump_im[KAP_ACQ_FINE_DUMPS];
  int64_t square_re[KAP_ACQ_FINE_DUMPS];
  int64_t square_im[KAP_ACQ_FINE_DUMPS];
  double power[KAP_ACQ_FINE_POINTS];
  double total;
  int bin;
  int bin_signed;
} kap_acq_fine;

void kap_acq_fine_run(const kap_acq_snapshot *snap, const kap_code_table *code, uint32_t w_b,
                      int tau, int e_f, kap_acq_fine *out);
int kap_acq_fine_accepts(const kap_acq_fine *fine, int bin);
int kap_acq_fine_sign_changes(const kap_acq_fine *fine);

// Sample log of the testbench: every sample the block took, its time and its place in
// the IF synthesizer
typedef struct {
  int8_t *i;
  int8_t *q;
  int64_t *time;
  uint32_t *generator;
  uint64_t *source_index;
  uint64_t count;
  uint64_t capacity;
  uint64_t first_count;
} kap_acq_log;

void kap_acq_log_clear(kap_acq_log *log, uint64_t first_count);
void kap_acq_log_add(kap_acq_log *log, int64_t time, int i, int q, uint32_t generator,
                     uint64_t source_index);
int kap_acq_log_index(const kap_acq_log *log, uint64_t count, uint64_t *index);

// Result words of the block, unpacked
typedef struct {
  int valid;
  int detected;
  int fine;
  int era;
  int entry;
  int bin;
  int tag;
  uint64_t t_s;
  uint32_t chip;
  uint32_t frac;
  uint32_t doppler;
  uint32_t peak;
  uint32_t second;
  int tau;
  int e_c;
  int fine_bin;
  int e_f;
} kap_acq_result;

void kap_acq_result_unpack(const uint32_t word[8], kap_acq_result *out);

#ifdef __cplusplus
}
#endif

#endif
