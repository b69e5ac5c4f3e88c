// Interference mitigation reference model: blanker, notch stages, requantizer, windows

#ifndef KAP_IMF_MODEL_H
#define KAP_IMF_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Pipeline
#define KAP_IMF_DELAY 16
#define KAP_IMF_LATENCY 19
#define KAP_IMF_DET_RING 512

// Configuration words, in bundle order
#define KAP_IMF_CFG_WORDS 9
#define KAP_IMF_CFG_CTRL 0
#define KAP_IMF_CFG_BLANK 1
#define KAP_IMF_CFG_BLANK_THR 2
#define KAP_IMF_CFG_BLANK_LIMIT 3
#define KAP_IMF_CFG_N1_CFG 4
#define KAP_IMF_CFG_N1_Z 5
#define KAP_IMF_CFG_N2_CFG 6
#define KAP_IMF_CFG_N2_Z 7
#define KAP_IMF_CFG_GAIN 8

// Register reset values
#define KAP_IMF_RESET_CTRL 0x00000A00u
#define KAP_IMF_RESET_BLANK 0x10040408u
#define KAP_IMF_RESET_BLANK_THR 0x00180100u
#define KAP_IMF_RESET_BLANK_LIMIT 0x00000020u
#define KAP_IMF_RESET_N_CFG 0x18300426u
#define KAP_IMF_RESET_N_Z 0x00004000u
#define KAP_IMF_RESET_GAIN 0x00503820u

// Status words, in bundle order (register 0x4040 + 4k)
#define KAP_IMF_STAT_WORDS 16
#define KAP_IMF_STAT_WINDOW 0
#define KAP_IMF_STAT_APPLY 1
#define KAP_IMF_STAT_APPLY_COUNT 2
#define KAP_IMF_STAT_N1_Z 3
#define KAP_IMF_STAT_N1_PIN 4
#define KAP_IMF_STAT_N1_POUT 5
#define KAP_IMF_STAT_N2_Z 6
#define KAP_IMF_STAT_N2_PIN 7
#define KAP_IMF_STAT_N2_POUT 8
#define KAP_IMF_STAT_GAIN 9
#define KAP_IMF_STAT_THR 10
#define KAP_IMF_STAT_BLANKED 11
#define KAP_IMF_STAT_PULSES 12
#define KAP_IMF_STAT_BLANKED_TOTAL 13
#define KAP_IMF_STAT_PULSES_TOTAL 14
#define KAP_IMF_STAT_FLAGS 15

// Event bits
#define KAP_IMF_EVENT_ENGAGE1 0x01u
#define KAP_IMF_EVENT_ENGAGE2 0x02u
#define KAP_IMF_EVENT_RELEASE1 0x04u
#define KAP_IMF_EVENT_RELEASE2 0x08u
#define KAP_IMF_EVENT_BLANK_LIMIT 0x10u

// Sticky flag bits
#define KAP_IMF_FLAG_Z1 0x01u
#define KAP_IMF_FLAG_Y1 0x02u
#define KAP_IMF_FLAG_E1 0x04u
#define KAP_IMF_FLAG_Z2 0x08u
#define KAP_IMF_FLAG_Y2 0x10u
#define KAP_IMF_FLAG_E2 0x20u
#define KAP_IMF_FLAG_REQUANT 0x40u

// Stage modes
#define KAP_IMF_MODE_OFF 0
#define KAP_IMF_MODE_MONITOR 1
#define KAP_IMF_MODE_AUTO 2
#define KAP_IMF_MODE_FORCED 3

// Return bits of kap_imf_step
#define KAP_IMF_OUT 0x1u
#define KAP_IMF_WINDOW 0x2u

// One word of the chain between the delay line and the select
typedef struct {
  int32_t word_i;
  int32_t word_q;
  int raw_i;
  int raw_q;
  int blanked;
  int filtered;
} kap_imf_word;

// The zero z is za >>> 8, refreshed with every change of za
typedef struct {
  int32_t za_i;
  int32_t za_q;
  int32_t z_i;
  int32_t z_q;
  int64_t y1_i;
  int64_t y1_q;
  int engaged;
  int hold;
  int pexp;
  uint64_t sum_in;
  uint64_t sum_out;
} kap_imf_stage;

// Values a window end computes; they take effect after the step that follows
typedef struct {
  unsigned threshold;
  int pexp[2];
  int engaged[2];
  int hold[2];
  unsigned gain;
  unsigned events;
  uint32_t stat[KAP_IMF_STAT_WORDS];
} kap_imf_window_end;

struct kap_imf_model {
  // Configuration in effect and the bundle waiting for the next step
  uint32_t cfg[KAP_IMF_CFG_WORDS];
  unsigned seq;
  int loaded;
  uint32_t apply_count;
  int load_pending;
  uint32_t load_cfg[KAP_IMF_CFG_WORDS];
  unsigned load_seq;

  uint64_t steps;

  // Blanker
  int delay_i[KAP_IMF_DELAY];
  int delay_q[KAP_IMF_DELAY];
  unsigned above;
  uint8_t det[KAP_IMF_DET_RING];
  int det_previous;
  unsigned threshold;
  uint64_t clip_sum;
  uint32_t blanked_window;
  uint32_t pulses_window;
  uint32_t blanked_total;
  uint32_t pulses_total;

  // Notch stages and the chain registers behind each part
  kap_imf_stage stage[2];
  kap_imf_word after_stage1;
  kap_imf_word after_stage2;
  kap_imf_word after_requant;

  // Gain
  unsigned gain;
  uint64_t amp_sum;

  // Windows and status
  uint64_t window_steps;
  uint32_t window_count;
  int window_end_pending;
  kap_imf_window_end window_end;
  unsigned flags;
  unsigned events;
  uint32_t stat[KAP_IMF_STAT_WORDS];
};

typedef struct kap_imf_model kap_imf_model;

// Sample-side reset: reset configuration, not loaded, pipeline zero, step 0 next
void kap_imf_init(kap_imf_model *m);

// A configuration bundle that is loaded at the next kap_imf_step call (the load step)
void kap_imf_load(kap_imf_model *m, const uint32_t cfg[9], unsigned seq);

// One step with the input sample (in_i, in_q), each -8 to 7. Returns KAP_IMF_OUT when an
// output sample was emitted in *out_i, *out_q (from step 19 on). Returns KAP_IMF_WINDOW at
// the step right after a window's last step s, that is the call for step s + 1, where the
// window-end processing takes place and the status bundle is complete; kap_imf_status()
// then returns that bundle. The values computed there take effect from step s + 2.
unsigned kap_imf_step(kap_imf_model *m, int in_i, int in_q, int *out_i, int *out_q);

// The last window-end bundle as if no window was skipped (skip count 0), and the events
// raised since the last kap_imf_events_taken call
void kap_imf_status(const kap_imf_model *m, uint32_t stat[16], unsigned *events);

// A bundle carried the sticky events: clear them
void kap_imf_events_taken(kap_imf_model *m);

// Steps taken since kap_imf_init
uint64_t kap_imf_steps(const kap_imf_model *m);

// Helpers, exposed for the self-test
extern const unsigned kap_imf_gain_table[8];
void kap_imf_reset_cfg(uint32_t cfg[9]);
int kap_imf_lg(uint64_t value);
int kap_imf_requant(int32_t word, unsigned gain, int *saturated);
int64_t kap_imf_shift(int64_t value, int bits);

#ifdef __cplusplus
}
#endif

#endif
