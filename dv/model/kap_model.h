// Kapuas-BBP transaction-level reference model

#ifndef KAP_MODEL_H
#define KAP_MODEL_H

#include <stdint.h>

#include "kap_loop_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#ifdef __cplusplus
extern "C" {
#endif

// Random numbers
typedef struct {
  uint64_t state[4];
  int has_spare;
  double spare;
} kap_rng;

uint64_t kap_splitmix64(uint64_t *state);
void kap_rng_seed(kap_rng *rng, uint64_t seed);
uint64_t kap_rng_next(kap_rng *rng);
double kap_rng_uniform(kap_rng *rng);
double kap_rng_gauss(kap_rng *rng);
uint32_t kap_rng_below(kap_rng *rng, uint32_t bound);

// Codes
#define KAP_GOLD_LEN 1023
#define KAP_SINGLE_LEN 511

typedef struct {
  uint32_t mode;
  uint32_t g1_poly;
  uint32_t g2_poly;
  uint32_t g1_init;
  uint32_t g2_init;
  uint32_t g1_mask;
  uint32_t g2_mask;
  uint32_t g1_noise_mask;
  uint32_t g2_noise_mask;
} kap_code_cfg;

typedef struct {
  kap_code_cfg cfg;
  int length;
  uint8_t chip[KAP_GOLD_LEN];
  uint8_t noise[KAP_GOLD_LEN];
} kap_code_table;

extern const int kap_gps_taps[32][2];
extern const uint16_t kap_gps_first_chips_octal[32];

uint32_t kap_parity(uint32_t value);
uint32_t kap_lfsr_step(uint32_t state, uint32_t poly, uint32_t mode);
int kap_code_length(uint32_t mode);
void kap_code_build(const kap_code_cfg *cfg, kap_code_table *table);
const kap_code_table *kap_code_get(const kap_code_cfg *cfg);
void kap_code_gold(int tap_a, int tap_b, kap_code_cfg *cfg);
void kap_code_gps(int prn, kap_code_cfg *cfg);
void kap_code_glonass(kap_code_cfg *cfg);

// Wipe-off table
extern int kap_wipe_cos[64];
extern int kap_wipe_sin[64];
void kap_wipe_init(void);

// IF synthesis
#define KAP_IF_MAX_SATS 16

typedef struct {
  kap_code_cfg code;
  int length;
  double chip_rate;
  double code_ratio;
  double doppler_hz;
  double code_phase0;
  double carrier_phase0;
  double cn0_dbhz;
  double amplitude;
  int data;
  uint64_t data_seed;
} kap_if_sat;

// Interference: continuous-wave tones and pulse trains, powers as JNR
#define KAP_IF_MAX_CW 4
#define KAP_IF_MAX_PULSES 2

typedef struct {
  int on;
  double offset_hz;
  double sweep_hz_per_s;
  double sweep_span_hz;
  double jnr_db;
  double amplitude;
  double cycles;
} kap_if_cw;

typedef struct {
  int on;
  double offset_hz;
  double jnr_db;
  double amplitude;
  double width;
  double period;
  double jitter;
  double start;
  double cycles;
  uint64_t pulses;
  uint64_t samples;
} kap_if_pulse;

typedef struct {
  double sample_rate;
  double if_hz;
  double sigma;
  int quantize;
  kap_rng rng;
  int sat_count;
  kap_if_sat sat[KAP_IF_MAX_SATS];
  const kap_code_table *table[KAP_IF_MAX_SATS];
  uint64_t index;
  kap_rng jam_rng;
  int cw_count;
  kap_if_cw cw[KAP_IF_MAX_CW];
  int pulse_count;
  kap_if_pulse pulse[KAP_IF_MAX_PULSES];
  double level;
  int in_pulse;
} kap_ifgen;

void kap_if_init(kap_ifgen *gen, double sample_rate, double if_hz, double sigma,
                 int quantize, uint64_t seed);
int kap_if_add(kap_ifgen *gen, const kap_code_cfg *code, double chip_rate,
               double code_ratio, double doppler_hz, double code_phase0,
               double carrier_phase0, double cn0_dbhz, int data);
void kap_if_next_complex(kap_ifgen *gen, double *i_out, double *q_out);
void kap_if_next(kap_ifgen *gen, int *i_out, int *q_out);
int kap_if_data_bit(const kap_if_sat *sat, int64_t bit_index);
double kap_if_code_chips(const kap_ifgen *gen, int sat, double sample);
void kap_if_code_phase(const kap_ifgen *gen, int sat, uint64_t sample,
                       uint32_t *chip, uint32_t *frac);
uint32_t kap_if_word(const kap_ifgen *gen, int sat, int which);
int kap_if_add_cw(kap_ifgen *gen, double offset_hz, double jnr_db, double sweep_hz_per_s,
                  double sweep_span_hz);
int kap_if_add_pulses(kap_ifgen *gen, double offset_hz, double jnr_db, double width_s,
                      double period_s, double jitter_s);
void kap_if_cw_enable(kap_ifgen *gen, int cw, int on);
void kap_if_pulses_enable(kap_ifgen *gen, int train, int on);
void kap_if_set_level(kap_ifgen *gen, double step_db);
double kap_if_agc_gain(const kap_ifgen *gen);
double kap_if_cw_hz(const kap_ifgen *gen, int cw);

enum { KAP_WORD_IF = 0, KAP_WORD_DOPP, KAP_WORD_RATE, KAP_WORD_RATIO };

// Tracking arithmetic
#define KAP_MASK48 0xFFFFFFFFFFFFull
#define KAP_SUM_MAX ((1 << 23) - 1)
#define KAP_SUM_MIN (-(1 << 23))
#define KAP_INC_MIN 0x01000000u
#define KAP_INC_LIMIT 0x20000000u

enum { KAP_M_RECONF = 0, KAP_M_RETUNE, KAP_M_START, KAP_M_START_HO, KAP_M_STOP };
enum { KAP_OKAY = 0, KAP_SLVERR = 2 };

// Sum order: prompt, early, late and noise, I before Q
enum { KAP_P_I = 0, KAP_P_Q, KAP_E_I, KAP_E_Q, KAP_L_I, KAP_L_Q, KAP_N_I, KAP_N_Q };

typedef struct {
  int kind;
  uint8_t seq;
  uint8_t era;
  int jump;
  const kap_code_table *code;
  uint32_t carr_word;
  uint32_t code_inc;
  uint64_t phase;
  uint64_t t_start;
  uint64_t loop;
} kap_commit;

typedef struct {
  uint8_t ch;
  uint8_t first;
  uint8_t partial;
  uint8_t loss;
  uint8_t stop;
  uint8_t gen;
  uint8_t seq;
  uint8_t run;
  uint16_t epochs;
  uint64_t epoch_sample;
  uint64_t theta;
  uint32_t carr_word;
  uint32_t code_inc;
  int32_t sum[8];
  kap_loop_out loop_out;
} kap_dump;

typedef struct {
  uint32_t arm;
  uint8_t seq;
  uint8_t valid;
  uint8_t idle;
  uint8_t pending;
  uint8_t loss;
  uint8_t waiting;
  uint8_t gen;
  uint16_t epochs;
  uint16_t chip;
  uint32_t frac;
  uint16_t cycles;
  uint32_t theta_frac;
} kap_latch_entry;

typedef struct {
  int active;
  const kap_code_table *code;
  uint32_t carr_word;
  uint32_t code_inc;
  uint64_t loop;
  uint64_t theta;
  uint64_t phase;
  int32_t acc[8];
  uint8_t first;
  uint8_t partial;
  uint8_t loss;
  uint8_t gen;
  uint8_t run;
  uint8_t seq_landed;
  uint8_t seq_issued;
  uint16_t epochs;
  int pending;
  kap_commit pend;
  int has_entry;
  kap_latch_entry entry;
  uint32_t dumps;
  uint32_t start_lates;
  kap_loop_chan loop_proc;
} kap_chan;

typedef struct {
  uint64_t tag;
  int8_t i[8];
  int8_t q[8];
  uint8_t gap;
  uint8_t era;
  int segment;
  int64_t fed_time;
  int latch_lane;
  uint8_t latch_seq;
  uint32_t latch_arm;
} kap_block;

enum { KAP_EV_DUMP = 0, KAP_EV_START_LATE, KAP_EV_LATCH };

typedef int (*kap_emit_fn)(void *context, int type, const void *payload);

void kap_chan_reset(kap_chan *chan);
int kap_chan_equal(const kap_chan *a, const kap_chan *b);
int kap_slot(kap_chan *chan, int ch, const kap_block *block, kap_emit_fn emit, void *context);
int kap_decide(kap_chan *chan, const kap_commit *commit, uint8_t current_era);
void kap_dump_pack(const kap_dump *dump, uint64_t beat[8]);
void kap_dump_unpack(const uint64_t beat[8], kap_dump *dump);
int32_t kap_sat24(int64_t value);
uint32_t kap_derived_inc(uint32_t rate, uint32_t dopp, uint32_t ratio, int64_t *exact);
uint64_t kap_handoff_phase(uint32_t chip, uint32_t frac, uint64_t t_s, uint64_t t_start,
                           uint32_t inc, int length);
uint64_t kap_next_epoch(uint64_t t_start, uint32_t chip, uint32_t frac, uint32_t inc,
                        int length, uint64_t after);

// Record bits left out of the comparison; the loop model fills every field
extern const uint64_t kap_loop_field_mask[8];

// Scoreboard and timeline (kap_check.c)
void kap_m_begin(int channels, int has_glonass, int has_fine, int64_t latency_ps);
void kap_m_set_period(int64_t period_ps);
uint32_t kap_status_word(const kap_chan *chan);
uint32_t kap_latch_word(const kap_latch_entry *entry, int word, uint32_t arm_now);
void kap_m_sample(int64_t t, int i, int q);
void kap_m_core_reset(int64_t t);
void kap_m_core_release(int64_t t);
void kap_m_sample_reset(int64_t t);
void kap_m_resolve_count(int64_t t, uint64_t count);
void kap_m_core_pause(int64_t t);
void kap_m_core_resume(int64_t t);
void kap_m_write(int64_t t_a, int64_t t_b, uint32_t addr, uint32_t data, uint32_t strb, int resp);
void kap_m_read(int64_t t_a, int64_t t_b, uint32_t addr, uint32_t data, int resp);
void kap_m_record(int64_t t, const uint64_t beat[8]);
// The record of a channel's dump (counted from 0 in the segment) was dropped in [t_from, t_to]
void kap_m_record_lost(int64_t t_from, int64_t t_to, int ch, int dump);
int kap_m_check(void);
int kap_m_message_count(void);
const char *kap_m_message(int index);
int kap_m_expected(int index, uint64_t beat[8]);
uint64_t kap_m_fed_samples(void);
// Samples taken but not yet in a packed block: those still in the mitigation front end's
// pipeline and those of the block being packed
int kap_m_pack_phase(void);
uint64_t kap_m_dumps_expected(void);
int kap_m_write_expect(uint32_t addr, uint32_t data, uint32_t strb);
int kap_m_era(void);
uint64_t kap_m_count(void);
uint32_t kap_m_drops(void);
// Mitigation front end output for input samples named by the time each was taken
int kap_m_front_end(const int64_t *t, int8_t *i, int8_t *q, uint64_t count);

#ifdef __cplusplus
}
#endif

#endif
