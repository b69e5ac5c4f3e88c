/* Interference mitigation unit testbench: the reference model behind the DUT's ports.
 *
 * The load step of an apply is only seen at the ports through the status bundles, which
 * carry the sequence number in effect and its load output count. So we keep every input
 * and output since the last sample-side reset, keep the model at the last step up to
 * which every load is known (after a window's last step), and replay it from there when
 * a bundle arrives. A load that a later load hid inside the same window is found by
 * trying each step between the two against the outputs and the bundle. */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/kap_imf_model.h"

/* Some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define TB_MAX_STEPS (1 << 21)
#define TB_MAX_APPLIES 4096
#define TB_MAX_LOADS 1024
#define TB_MAX_WINDOWS 65536
#define TB_SEARCH_STEPS 512
#define TB_REPORT_LIMIT 12
#define TB_ALTERNATIVES 64

typedef struct {
  uint32_t cfg[KAP_IMF_CFG_WORDS];
  unsigned seq;
  int era;
  uint64_t step;
} tb_apply;

typedef struct {
  uint64_t step;
  int apply;
} tb_load;

typedef struct {
  int present;
  uint32_t stat[KAP_IMF_STAT_WORDS];
  unsigned events;
} tb_bundle;

static int8_t input_i[TB_MAX_STEPS];
static int8_t input_q[TB_MAX_STEPS];
static int8_t rtl_i[TB_MAX_STEPS];
static int8_t rtl_q[TB_MAX_STEPS];
static uint64_t input_count;
static uint64_t output_count;

static tb_apply applies[TB_MAX_APPLIES];
static int apply_count;
static uint32_t staged_cfg[KAP_IMF_CFG_WORDS];

static tb_load loads[TB_MAX_LOADS];
static int load_count;

static tb_bundle rtl_bundles[TB_MAX_WINDOWS];
static uint32_t last_received;
static uint32_t last_resolved;

/* Model at the last confirmed step, and the outputs compared so far */
static kap_imf_model base;
static uint64_t outputs_checked;

/* The state before the last load that more than one guess fitted, and the guesses not
 * taken, to go back to when a later bundle disagrees. A guess is the reported load alone
 * (length 1) or a hidden load before it (length 2). */
typedef struct {
  int active;
  kap_imf_model base;
  uint64_t outputs_checked;
  uint64_t bundles_checked;
  uint32_t last_resolved;
  int load_count;
  int alternatives;
  int next;
  int current;
  int length[TB_ALTERNATIVES];
  tb_load pair[TB_ALTERNATIVES][2];
} tb_checkpoint;

static tb_checkpoint checkpoint;

static int errors;
static int reported;
static uint64_t bundles_checked;
static uint64_t outputs_total;
static uint64_t windows_skipped;
static uint64_t outputs_unchecked;
static int inferred_loads;
static int era;
static uint32_t last_stat[KAP_IMF_STAT_WORDS];

static const char *stat_names[KAP_IMF_STAT_WORDS] = {
    "WINDOW", "APPLY",   "APPLY_COUNT", "N1_Z",          "N1_PIN",        "N1_POUT",
    "N2_Z",   "N2_PIN",  "N2_POUT",     "GAIN",          "THR",           "BLANKED",
    "PULSES", "BLANKED_TOTAL", "PULSES_TOTAL", "FLAGS"};

static void fail(const char *text) {
  errors++;
  if (reported < TB_REPORT_LIMIT) {
    printf("ERROR imf model: era %d: %s\n", era, text);
    fflush(stdout);
  }
  reported++;
}

/* Stimulus side */

void imf_tb_stage_word(int index, int value) {
  if (index >= 0 && index < KAP_IMF_CFG_WORDS) staged_cfg[index] = (uint32_t)value;
}

/* A host apply with the staged words: returns its sequence number */
int imf_tb_apply(int seq) {
  if (apply_count >= TB_MAX_APPLIES) {
    fail("too many applies for the testbench");
    return seq;
  }
  memcpy(applies[apply_count].cfg, staged_cfg, sizeof staged_cfg);
  applies[apply_count].seq = (unsigned)seq & 0xFu;
  applies[apply_count].era = era;
  applies[apply_count].step = input_count;
  apply_count++;
  return seq;
}

static void new_era(void) {
  era++;
  input_count = 0;
  output_count = 0;
  load_count = 0;
  memset(rtl_bundles, 0, sizeof rtl_bundles);
  last_received = 0;
  last_resolved = 0;
  kap_imf_init(&base);
  outputs_checked = 0;
  checkpoint.active = 0;
}

void imf_tb_input(int in_i, int in_q) {
  if (input_count >= TB_MAX_STEPS) {
    fail("too many steps for the testbench");
    return;
  }
  input_i[input_count] = (int8_t)in_i;
  input_q[input_count] = (int8_t)in_q;
  input_count++;
}

void imf_tb_output(int out_i, int out_q) {
  if (output_count >= TB_MAX_STEPS) return;
  rtl_i[output_count] = (int8_t)out_i;
  rtl_q[output_count] = (int8_t)out_q;
  output_count++;
}

/* Replay */

typedef struct {
  int output_errors;
  int bundle_errors;
  uint64_t first_bad_output;
  int expect_i, expect_q, seen_i, seen_q;
  uint32_t expect_stat[KAP_IMF_STAT_WORDS];
  unsigned expect_events;
  uint64_t end_step;
  int reached;
} tb_run;

static int find_load(const tb_load *list, int count, uint64_t step) {
  for (int k = 0; k < count; k++)
    if (list[k].step == step) return k;
  return -1;
}

/* Compares one model bundle with the RTL's */
static int compare_bundle(uint32_t window, const uint32_t *stat, unsigned events, uint32_t previous,
                          int print) {
  const tb_bundle *b = &rtl_bundles[window];
  int bad = 0;
  char text[256];
  for (int k = 0; k < KAP_IMF_STAT_WORDS; k++) {
    uint32_t expect = stat[k];
    if (k == KAP_IMF_STAT_APPLY) {
      uint32_t skipped = window - previous - 1;
      if (skipped > 255) skipped = 255;
      expect |= skipped << 8;
    }
    if (b->stat[k] != expect) {
      bad++;
      if (print) {
        snprintf(text, sizeof text, "window %u status %s expected 0x%08x, seen 0x%08x", window,
                 stat_names[k], expect, b->stat[k]);
        fail(text);
      }
    }
  }
  if (b->events != events) {
    bad++;
    if (print) {
      snprintf(text, sizeof text, "window %u events expected 0x%02x, seen 0x%02x", window, events, b->events);
      fail(text);
    }
  }
  return bad;
}

/* Runs a copy of the model from base with the given loads up to and including the step
 * that completes window target (or to the last input when target is 0). On success the
 * state after the window's last step is left in *stop, and stop_outputs tells how many
 * outputs it had emitted. */
static void replay(const tb_load *list, int count, uint32_t target, int print, tb_run *run,
                   kap_imf_model *stop, uint64_t *stop_outputs) {
  static kap_imf_model m;
  static kap_imf_model previous;
  memset(run, 0, sizeof *run);
  m = base;
  uint64_t outputs = outputs_checked;
  uint32_t received = last_resolved;
  uint32_t compared = last_resolved;
  char text[256];
  while (kap_imf_steps(&m) < input_count) {
    uint64_t n = kap_imf_steps(&m);
    previous = m;
    int k = find_load(list, count, n);
    if (k >= 0) kap_imf_load(&m, applies[list[k].apply].cfg, applies[list[k].apply].seq);
    int out_i = 0, out_q = 0;
    unsigned r = kap_imf_step(&m, input_i[n], input_q[n], &out_i, &out_q);
    if (r & KAP_IMF_OUT) {
      /* An output the DUT has not shown yet is compared at a later replay */
      if (outputs < output_count && (out_i != rtl_i[outputs] || out_q != rtl_q[outputs])) {
        if (!run->output_errors) {
          run->first_bad_output = outputs;
          run->expect_i = out_i;
          run->expect_q = out_q;
          run->seen_i = rtl_i[outputs];
          run->seen_q = rtl_q[outputs];
        }
        run->output_errors++;
      }
      outputs++;
    }
    if (r & KAP_IMF_WINDOW) {
      uint32_t stat[KAP_IMF_STAT_WORDS];
      unsigned events;
      kap_imf_status(&m, stat, &events);
      uint32_t window = stat[KAP_IMF_STAT_WINDOW];
      if (window <= compared) {
        /* Carried by a bundle that was already compared */
        kap_imf_events_taken(&m);
      } else if (window < TB_MAX_WINDOWS && rtl_bundles[window].present) {
        int bad = compare_bundle(window, stat, events, received, print);
        run->bundle_errors += bad;
        if (bad && print && reported <= TB_REPORT_LIMIT) {
          printf("imf model: configuration in effect, sequence %u loaded at output count %u:", m.seq, m.apply_count);
          for (int w = 0; w < KAP_IMF_CFG_WORDS; w++) printf(" %08x", m.cfg[w]);
          printf("\nimf model: after window %u: engaged %d %d, hold %d %d, gain %u, threshold %u\n", window,
                 m.stage[0].engaged, m.stage[1].engaged, m.stage[0].hold, m.stage[1].hold, m.gain, m.threshold);
          for (int l = count > 3 ? count - 3 : 0; l < count; l++) {
            const tb_apply *a = &applies[list[l].apply];
            printf("imf model: load at step %llu, sequence %u:", (unsigned long long)list[l].step, a->seq);
            for (int w = 0; w < KAP_IMF_CFG_WORDS; w++) printf(" %08x", a->cfg[w]);
            printf("\n");
          }
        }
        if (!bad && print) bundles_checked++;
        received = window;
        compared = window;
        kap_imf_events_taken(&m);
      } else {
        compared = window;
      }
      if (target && window == target) {
        run->reached = 1;
        run->end_step = kap_imf_steps(&previous);
        memcpy(run->expect_stat, stat, sizeof stat);
        run->expect_events = events;
        *stop = previous;
        *stop_outputs = outputs - ((r & KAP_IMF_OUT) ? 1 : 0);
        break;
      }
    }
  }
  if (!target) {
    run->reached = 1;
    run->end_step = kap_imf_steps(&m);
    *stop = m;
    *stop_outputs = outputs;
  }
  if (print && run->output_errors) {
    snprintf(text, sizeof text,
             "%d output samples differ, first output %llu (input step %llu): expected (%d, %d), seen "
             "(%d, %d)",
             run->output_errors, (unsigned long long)run->first_bad_output,
             (unsigned long long)(run->first_bad_output + KAP_IMF_LATENCY), run->expect_i, run->expect_q,
             run->seen_i, run->seen_q);
    fail(text);
  }
}

static int latest_apply(unsigned seq) {
  for (int k = apply_count - 1; k >= 0; k--)
    if (applies[k].seq == seq) return k;
  return -1;
}

/* Resolves the bundle of window target: its load tells the last load before the
 * window's last step */
static void resolve(uint32_t target) {
  const tb_bundle *b = &rtl_bundles[target];
  int loaded = (b->stat[KAP_IMF_STAT_APPLY] >> 4) & 1;
  unsigned seq = b->stat[KAP_IMF_STAT_APPLY] & 0xFu;
  uint64_t load_step = (uint32_t)(b->stat[KAP_IMF_STAT_APPLY_COUNT] + KAP_IMF_LATENCY);
  char text[256];

  static tb_load trial[TB_MAX_LOADS];
  int count = load_count;
  memcpy(trial, loads, sizeof(tb_load) * (size_t)load_count);
  int previous_apply = load_count ? loads[load_count - 1].apply : -1;
  uint64_t previous_step = load_count ? loads[load_count - 1].step : 0;
  int new_apply = -1;
  if (loaded && (load_count == 0 || previous_step != load_step)) {
    new_apply = latest_apply(seq);
    if (new_apply < 0) {
      snprintf(text, sizeof text, "window %u reports sequence %u, which was never applied", target, seq);
      fail(text);
    } else if (load_step < kap_imf_steps(&base) || load_step >= input_count) {
      snprintf(text, sizeof text,
               "window %u reports a load at step %llu, outside the unconfirmed steps %llu to %llu", target,
               (unsigned long long)load_step, (unsigned long long)kap_imf_steps(&base),
               (unsigned long long)input_count);
      fail(text);
      new_apply = -1;
    } else if (count < TB_MAX_LOADS) {
      trial[count].step = load_step;
      trial[count].apply = new_apply;
      count++;
    }
  } else if (!loaded && load_count) {
    snprintf(text, sizeof text, "window %u reports not loaded after a load in this era", target);
    fail(text);
  }

  kap_imf_model stop;
  uint64_t stop_outputs = 0;
  tb_run run;
  replay(trial, count, target, 0, &run, &stop, &stop_outputs);
  int good = run.reached && !run.output_errors && !run.bundle_errors;

  /* A load hidden by the next one in the same window: try each apply in between at each
   * step before the reported load, but not before the apply was written. Several steps
   * can fit the outputs and the bundle and still leave different fraction bits in a
   * stage's zero accumulator, and so can the reported load alone where an apply in
   * between was loaded for a few steps only. We take the reported load alone when it
   * fits, else the earliest hidden load, and keep the other guesses in case a later
   * bundle disagrees. */
  if (new_apply >= 0 && count == load_count + 1 && count < TB_MAX_LOADS - 1 &&
      (!good || new_apply - 1 > previous_apply)) {
    int first_apply = previous_apply < 0 ? 0 : previous_apply;
    if (good) first_apply = previous_apply + 1;
    uint64_t first_step = kap_imf_steps(&base);
    if (load_step > TB_SEARCH_STEPS && first_step < load_step - TB_SEARCH_STEPS)
      first_step = load_step - TB_SEARCH_STEPS;
    static tb_load hidden[TB_MAX_LOADS];
    static tb_checkpoint found;
    found.alternatives = 0;
    if (good) {
      found.pair[0][0] = trial[load_count];
      found.length[0] = 1;
      found.alternatives = 1;
    }
    if (first_apply < new_apply - 4) first_apply = new_apply - 4;
    for (int a = new_apply - 1; a >= first_apply && found.alternatives < TB_ALTERNATIVES; a--) {
      uint64_t written = applies[a].era == era ? applies[a].step : 0;
      for (uint64_t t = written > first_step ? written : first_step;
           t < load_step && found.alternatives < TB_ALTERNATIVES; t++) {
        if (find_load(loads, load_count, t) >= 0) continue;
        memcpy(hidden, loads, sizeof(tb_load) * (size_t)load_count);
        hidden[load_count].step = t;
        hidden[load_count].apply = a;
        hidden[load_count + 1].step = load_step;
        hidden[load_count + 1].apply = new_apply;
        tb_run attempt;
        kap_imf_model attempt_stop;
        uint64_t attempt_outputs = 0;
        replay(hidden, load_count + 2, target, 0, &attempt, &attempt_stop, &attempt_outputs);
        if (attempt.reached && !attempt.output_errors && !attempt.bundle_errors) {
          found.pair[found.alternatives][0] = hidden[load_count];
          found.pair[found.alternatives][1] = hidden[load_count + 1];
          found.length[found.alternatives] = 2;
          found.alternatives++;
        }
      }
    }
    if (found.alternatives && !good) {
      good = 1;
      memcpy(trial, loads, sizeof(tb_load) * (size_t)load_count);
      trial[load_count] = found.pair[0][0];
      trial[load_count + 1] = found.pair[0][1];
      count = load_count + 2;
      inferred_loads++;
      printf("imf model: era %d: sequence %u loaded at step %llu before sequence %u at step %llu\n", era,
             applies[found.pair[0][0].apply].seq, (unsigned long long)found.pair[0][0].step, seq,
             (unsigned long long)load_step);
    }
    if (found.alternatives > 1) {
      checkpoint = found;
      checkpoint.active = 1;
      checkpoint.next = 1;
      checkpoint.current = 0;
      checkpoint.base = base;
      checkpoint.outputs_checked = outputs_checked;
      checkpoint.bundles_checked = bundles_checked;
      checkpoint.last_resolved = last_resolved;
      checkpoint.load_count = load_count;
    }
  }

  /* Back to the last ambiguous load, with the loads found since */
  if (!good && checkpoint.active) {
    static tb_load revised[TB_MAX_LOADS];
    int first_later = checkpoint.load_count + checkpoint.length[checkpoint.current];
    int later = count - first_later;
    kap_imf_model saved_base = base;
    uint64_t saved_outputs = outputs_checked;
    uint32_t saved_resolved = last_resolved;
    base = checkpoint.base;
    outputs_checked = checkpoint.outputs_checked;
    last_resolved = checkpoint.last_resolved;
    for (; checkpoint.next < checkpoint.alternatives && !good && later >= 0; checkpoint.next++) {
      int guess = checkpoint.next;
      int length = checkpoint.length[guess];
      int revised_count = checkpoint.load_count + length + later;
      if (revised_count > TB_MAX_LOADS) continue;
      memcpy(revised, trial, sizeof(tb_load) * (size_t)checkpoint.load_count);
      for (int k = 0; k < length; k++) revised[checkpoint.load_count + k] = checkpoint.pair[guess][k];
      memcpy(revised + checkpoint.load_count + length, trial + first_later, sizeof(tb_load) * (size_t)later);
      tb_run attempt;
      kap_imf_model attempt_stop;
      uint64_t attempt_outputs = 0;
      replay(revised, revised_count, target, 0, &attempt, &attempt_stop, &attempt_outputs);
      if (attempt.reached && !attempt.output_errors && !attempt.bundle_errors) {
        good = 1;
        memcpy(trial, revised, sizeof(tb_load) * (size_t)revised_count);
        count = revised_count;
        inferred_loads += length - checkpoint.length[checkpoint.current];
        checkpoint.current = guess;
        outputs_total -= saved_outputs - checkpoint.outputs_checked;
        bundles_checked = checkpoint.bundles_checked;
        if (length == 2) {
          printf("imf model: era %d: window %u puts a hidden load of sequence %u at step %llu\n", era, target,
                 applies[revised[checkpoint.load_count].apply].seq,
                 (unsigned long long)revised[checkpoint.load_count].step);
        } else {
          printf("imf model: era %d: window %u takes sequence %u at step %llu with no hidden load\n", era, target,
                 applies[revised[checkpoint.load_count].apply].seq,
                 (unsigned long long)revised[checkpoint.load_count].step);
        }
      }
    }
    if (!good) {
      base = saved_base;
      outputs_checked = saved_outputs;
      last_resolved = saved_resolved;
    }
  }

  /* Commit, printing what differs */
  replay(trial, count, target, 1, &run, &stop, &stop_outputs);
  if (!run.reached) {
    snprintf(text, sizeof text, "window %u arrived but the model does not reach it by step %llu", target,
             (unsigned long long)input_count);
    fail(text);
    return;
  }
  memcpy(loads, trial, sizeof(tb_load) * (size_t)count);
  load_count = count;
  base = stop;
  outputs_total += stop_outputs - outputs_checked;
  outputs_checked = stop_outputs;
  last_resolved = target;
}

/* A status bundle arrived at the core side */
void imf_tb_stat_word(int index, int value) {
  if (index >= 0 && index < KAP_IMF_STAT_WORDS) last_stat[index] = (uint32_t)value;
}

void imf_tb_bundle(int events) {
  uint32_t window = last_stat[KAP_IMF_STAT_WINDOW];
  char text[256];
  if (window == 0 || window >= TB_MAX_WINDOWS) {
    snprintf(text, sizeof text, "bundle with window count %u", window);
    fail(text);
    return;
  }
  if (window <= last_received) {
    snprintf(text, sizeof text, "bundle of window %u after window %u", window, last_received);
    fail(text);
    return;
  }
  tb_bundle *b = &rtl_bundles[window];
  b->present = 1;
  memcpy(b->stat, last_stat, sizeof last_stat);
  b->events = (unsigned)events & 0x1Fu;
  windows_skipped += window - last_received - 1;
  last_received = window;
  resolve(window);
}

/* End of an era (a reset) or of the test. With quiet set no load can still be on its
 * way, so every output seen since the last bundle is final and is compared. */
static void finish_era(int quiet) {
  uint64_t fill = input_count > KAP_IMF_LATENCY ? input_count - KAP_IMF_LATENCY : 0;
  char text[256];
  if (output_count != fill) {
    snprintf(text, sizeof text, "%llu output samples for %llu input steps, expected %llu",
             (unsigned long long)output_count, (unsigned long long)input_count, (unsigned long long)fill);
    fail(text);
  }
  if (quiet) {
    kap_imf_model stop;
    uint64_t stop_outputs = 0;
    tb_run run;
    replay(loads, load_count, 0, 1, &run, &stop, &stop_outputs);
    outputs_total += stop_outputs - outputs_checked;
    outputs_checked = stop_outputs;
    base = stop;
  } else {
    outputs_unchecked += output_count - outputs_checked;
  }
}

void imf_tb_sample_reset(int quiet) {
  finish_era(quiet);
  new_era();
}

void imf_tb_core_reset(int quiet) {
  finish_era(quiet);
  new_era();
  kap_imf_reset_cfg(staged_cfg);
  imf_tb_apply(0);
}

void imf_tb_start(void) {
  era = -1;
  apply_count = 0;
  errors = 0;
  reported = 0;
  new_era();
  kap_imf_reset_cfg(staged_cfg);
  imf_tb_apply(0);
}

void imf_tb_finish(int quiet) {
  finish_era(quiet);
  printf("imf model: %llu outputs and %llu bundles compared, %llu windows skipped, %d hidden loads found, "
         "%llu outputs left unchecked after an unresolved load\n",
         (unsigned long long)outputs_total, (unsigned long long)bundles_checked,
         (unsigned long long)windows_skipped, inferred_loads, (unsigned long long)outputs_unchecked);
  fflush(stdout);
}

int imf_tb_errors(void) { return errors; }
long long imf_tb_outputs_checked(void) { return (long long)outputs_total; }
long long imf_tb_bundles_checked(void) { return (long long)bundles_checked; }
long long imf_tb_steps(void) { return (long long)input_count; }
long long imf_tb_windows_skipped(void) { return (long long)windows_skipped; }

#ifdef __cplusplus
}
#endif
