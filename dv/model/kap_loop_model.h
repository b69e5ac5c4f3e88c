// Loop processor reference: loop state, tracking steps and the update slot

#ifndef KAP_LOOP_MODEL_H
#define KAP_LOOP_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Loop parameter fields: lowest bit and width
#define KAP_LP_PLL_K1_LSB 0
#define KAP_LP_PLL_K1_W 5
#define KAP_LP_PLL_K2_LSB 5
#define KAP_LP_PLL_K2_W 5
#define KAP_LP_FLL_KF_LSB 10
#define KAP_LP_FLL_KF_W 5
#define KAP_LP_DLL_KD_LSB 15
#define KAP_LP_DLL_KD_W 4
#define KAP_LP_EST_LOG_LSB 19
#define KAP_LP_EST_LOG_W 3
#define KAP_LP_CARR_ON_LSB 22
#define KAP_LP_CARR_ON_W 4
#define KAP_LP_CARR_OFF_LSB 26
#define KAP_LP_CARR_OFF_W 4
#define KAP_LP_PLD_LOG_LSB 30
#define KAP_LP_PLD_LOG_W 2
#define KAP_LP_AID_RATIO_LSB 32
#define KAP_LP_AID_RATIO_W 16
#define KAP_LP_CODE_ON_LSB 48
#define KAP_LP_CODE_ON_W 6
#define KAP_LP_BIT_LEN_LSB 54
#define KAP_LP_BIT_LEN_W 1
#define KAP_LP_BS_K_LSB 55
#define KAP_LP_BS_K_W 4
#define KAP_LP_FLL_WIDE_LSB 59
#define KAP_LP_FLL_WIDE_W 1

#define KAP_LP_FIELD(params, name) \
  ((unsigned)(((params) >> KAP_LP_##name##_LSB) & ((1ull << KAP_LP_##name##_W) - 1u)))

#define KAP_LOOP_HIST_BINS 20

// Record fields that the loop processor fills
typedef struct {
  uint8_t carr_lock;
  uint8_t code_lock;
  uint8_t bit_sync;
  uint8_t nav_valid;
  uint8_t nav_bit;
  uint16_t cn0;
} kap_loop_out;

// Per-channel state, each field held to its width in the specification
typedef struct {
  uint8_t valid;
  uint8_t run;
  uint16_t epoch;
  int32_t f0;
  uint32_t inc0;
  uint64_t nu;
  int32_t prev_i;
  int32_t prev_q;
  uint8_t prev_ok;
  uint8_t count;
  uint64_t p_acc;
  uint64_t n_acc;
  int64_t gi;
  int64_t gq;
  int64_t d_acc;
  uint64_t c_acc;
  uint16_t cn0;
  uint8_t carr_lock;
  uint8_t code_lock;
  uint8_t bit_sync;
  uint8_t hist[KAP_LOOP_HIST_BINS];
  uint8_t phase;
  uint8_t bit_start;
  int32_t nav_acc;
} kap_loop_state;

// Update slot of a channel, read by the correlator at the next epoch
typedef struct {
  uint8_t valid;
  uint8_t run;
  uint32_t carr_word;
  uint32_t code_inc;
} kap_loop_update;

typedef struct {
  kap_loop_state state;
  kap_loop_update slot;
} kap_loop_chan;

// Dump as the loop processor sees it
typedef struct {
  uint8_t first;
  uint8_t partial;
  uint8_t stop;
  uint8_t run;
  uint16_t epochs;
  uint32_t carr_word;
  uint32_t code_inc;
  uint64_t params;
  const int32_t *sum;
} kap_loop_dump;

// Arithmetic blocks
int32_t kap_loop_angle(int64_t x0, int64_t y0, int wide);
int64_t kap_loop_mag(int64_t x0, int64_t y0);
uint32_t kap_loop_div(uint64_t n, uint64_t d);
int32_t kap_loop_log(uint64_t x);
uint16_t kap_loop_cn0(uint64_t p_acc, uint64_t n_acc);
int kap_loop_examples(char *text, size_t length);
int kap_dpi_loop_examples(void);

// One dump through the loop processor: record fields out, update into the slot
void kap_loop_take(kap_loop_chan *chan, const kap_loop_dump *dump, kap_loop_out *out);

// Correlator side at an epoch: the slot's words for the next dump, unless discarded
int kap_loop_apply(kap_loop_chan *chan, uint8_t run, int discard, uint32_t *carr_word,
                   uint32_t *code_inc);

// Both halves at one epoch, in the order the correlator and loop processor meet them
void kap_loop_epoch(kap_loop_chan *chan, const kap_loop_dump *dump, int discard,
                    uint32_t *carr_word, uint32_t *code_inc, kap_loop_out *out);

int kap_loop_equal(const kap_loop_chan *a, const kap_loop_chan *b);

// Record packing of the loop fields
uint64_t kap_loop_beat0(const kap_loop_out *out);
uint64_t kap_loop_beat3(const kap_loop_out *out);
void kap_loop_unpack(const uint64_t beat[8], kap_loop_out *out);

#ifdef __cplusplus
}
#endif

#endif
