// Timeline of one test at the ports, checked against the model after the test

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kap_imf_model.h"
#include "kap_model.h"

// Register map
#define REG_ID 0x0000u
#define REG_BUILD 0x0004u
#define REG_STATUS 0x0008u
#define REG_SAMPLE_COUNT_LO 0x0010u
#define REG_SAMPLE_COUNT_HI 0x0014u
#define REG_SAMPLE_DROPS 0x0018u
#define REG_DUMP_DROPS 0x001Cu
#define REG_MEAS_DROPS 0x0020u
#define REG_MEAS_LEVEL 0x0024u
#define REG_IRQ_STATUS 0x0030u
#define REG_IRQ_ENABLE 0x0034u
#define REG_STG_FIRST 0x0100u
#define REG_STG_CODE_MODE 0x0100u
#define REG_STG_POLY 0x0104u
#define REG_STG_INIT 0x0108u
#define REG_STG_MASK 0x010Cu
#define REG_STG_NZ_MASK 0x0110u
#define REG_STG_CARR_IF 0x0114u
#define REG_STG_CARR_DOPP 0x0118u
#define REG_STG_CODE_RATE 0x011Cu
#define REG_STG_CODE_RATIO 0x0120u
#define REG_STG_CODE_CHIP 0x0124u
#define REG_STG_CODE_FRAC 0x0128u
#define REG_STG_LOOP0 0x012Cu
#define REG_STG_LOOP1 0x0130u
#define REG_STG_T_START_LO 0x0134u
#define REG_STG_T_START_HI 0x0138u
#define REG_STG_HO_CHIP 0x013Cu
#define REG_STG_HO_FRAC 0x0140u
#define REG_STG_HO_TS_LO 0x0144u
#define REG_STG_HO_TS_HI 0x0148u
#define REG_STG_HO_ERA 0x014Cu
#define REG_COMMIT 0x0150u
#define REG_LATCH_T_LO 0x0180u
#define REG_LATCH_T_HI 0x0184u
#define REG_LATCH_ARM 0x0188u
#define REG_LATCH_STATUS 0x018Cu
#define REG_CH_STATUS 0x1000u
#define REG_LATCH_RES 0x2000u
#define REG_ACQ_FIRST 0x3000u
#define REG_ACQ_LAST 0x3FFFu
#define REG_IMF_CTRL 0x4000u
#define REG_IMF_BLANK 0x4004u
#define REG_IMF_BLANK_THR 0x4008u
#define REG_IMF_BLANK_LIMIT 0x400Cu
#define REG_IMF_N1_CFG 0x4010u
#define REG_IMF_N1_Z 0x4014u
#define REG_IMF_N2_CFG 0x4018u
#define REG_IMF_N2_Z 0x401Cu
#define REG_IMF_GAIN 0x4020u
#define REG_IMF_APPLY 0x4030u
#define REG_IMF_APPLY_STATUS 0x4034u
#define REG_IMF_STAT_WINDOW 0x4040u
#define REG_IMF_STAT_APPLY 0x4044u
#define REG_IMF_STAT_APPLY_COUNT 0x4048u
#define REG_IMF_STAT_LAST 0x407Cu

#define KAP_ID_VALUE 0x4B415042u
#define KAP_VERSION 0x0100u
#define IRQ_BITS 14
#define IRQ_SAMPLE_OVERFLOW 0
#define IRQ_DUMP_DROP 1
#define IRQ_MEAS_DROP 2
#define IRQ_LOOP_LATE 3
#define IRQ_START_LATE 4
#define IRQ_LATCH_DONE 5
#define IRQ_LATCH_LATE 6
#define IRQ_LOCK_CHANGE 7
#define IRQ_IMF_ENGAGE 11
#define IRQ_IMF_RELEASE 12
#define IRQ_IMF_BLANK_LIMIT 13
#define FIFO_BLOCKS 8
#define DROP_SATURATED 0xFFFFu
#define MAX_SEGMENTS 64
#define MAX_MESSAGES 400
#define NODE_LIMIT 400000
#define LOOP_DRAIN_PS 400000000ll
#define IMF_LATENCY 19
#define IMF_CFG_WORDS 9
#define IMF_STAT_WORDS 16
#define IMF_WIN_MIN_STEPS 64

enum { REG_UNMAPPED = 0, REG_RW, REG_RO, REG_WO, REG_W1C, REG_ACQ };
enum { CE_DECIDE = 0, CE_STATUS, CE_LATCH };

typedef struct {
  int64_t t_a;
  int64_t t_b;
  int is_write;
  uint32_t addr;
  uint32_t data;
  uint32_t strb;
  int resp;
  int order;
  int segment;
} axi_event;

typedef struct {
  int64_t t;
  uint64_t beat[8];
  int segment;
  int ch;
} dut_record;

typedef struct {
  int64_t start;
  int64_t end;
  int first_block;
  int end_block;
} segment_info;

typedef struct {
  int64_t t;
  int segment;
  int carrier;
} drop_event;

// A record that the test made the measurement FIFO drop: dump number 'dump' of a
// channel since the segment began, dropped somewhere in [t_from, t_to]
typedef struct {
  int64_t t_from;
  int64_t t_to;
  int segment;
  int ch;
  int dump;
} lost_record;

typedef struct {
  int type;
  int lo;
  int hi;
  kap_commit commit;
  int resp;
  uint32_t data;
  int word;
  uint32_t latch_arm_now;
  int axi;
} chan_event;

typedef struct {
  int segment;
  int64_t t_a;
  int64_t t_b;
  uint64_t t_l;
  uint8_t seq;
  int outcome;
  int block;
  int lo;
  int hi;
  uint32_t index;
} latch_arm;

enum { LATCH_PENDING = 0, LATCH_CAPTURED, LATCH_LATE, LATCH_REPLACED, LATCH_UNKNOWN };

// Mitigation front end. An epoch runs from one sample-side reset to the next; its steps
// are the samples the DUT took in it, kept so that the front end can be run once the
// load steps are known.
typedef struct {
  int64_t start;
  int segment;
  int64_t first;
  int64_t count;
  int active;
} imf_epoch;

typedef struct {
  int segment;
  uint8_t seq;
  uint32_t cfg[IMF_CFG_WORDS];
  int64_t t_a;
  int64_t t_b;
} imf_applied;

typedef struct {
  int epoch;
  int64_t step;
  int apply;
  int learned;
} imf_load;

typedef struct {
  int epoch;
  int segment;
  int64_t t;
  uint32_t word[IMF_STAT_WORDS];
  unsigned events;
  int skip_known;
} imf_bundle;

typedef struct {
  int64_t t_a;
  int64_t t_b;
  uint32_t addr;
  uint32_t data;
  int segment;
} imf_read;

typedef struct {
  int64_t from;
  int64_t to;
} time_span;

static struct {
  int channels;
  int has_glonass;
  int has_fine;
  int64_t period;
  int64_t latency;

  int pack_count;
  int8_t pack_i[8];
  int8_t pack_q[8];
  int paused;
  int fifo_count;
  int pause_first_block;
  uint32_t drop_run;
  int pending_unknown;
  int core_in_reset;
  uint64_t tag_next;
  uint8_t era;

  kap_block *blocks;
  int nblocks;
  int cap_blocks;
  segment_info seg[MAX_SEGMENTS];
  int nseg;
  drop_event *drops;
  int ndrops;
  int cap_drops;
  axi_event *axi;
  int naxi;
  int cap_axi;
  dut_record *rec;
  int nrec;
  int cap_rec;
  lost_record *lost;
  int nlost;
  int cap_lost;
  uint64_t (*expected)[8];
  uint8_t *expected_valid;
  latch_arm *arms;
  int narms;
  int cap_arms;
  int *late_blocks;
  int nlate;
  int cap_late;
  uint64_t dumps_expected;
  uint64_t fed_samples;

  int64_t *step_t;
  int8_t *step_i;
  int8_t *step_q;
  int64_t nsteps;
  int64_t cap_steps;
  imf_epoch *epochs;
  int nepochs;
  int cap_epochs;
  int64_t *block_src;
  int64_t cap_block_src;
  int64_t pack_src;
  int64_t last_sample_t;
  int64_t sample_period;
  time_span *pauses;
  int npauses;
  int cap_pauses;
  imf_applied *applies;
  int napplies;
  int cap_applies;
  imf_load *loads;
  int nloads;
  int cap_loads;
  imf_bundle *bundles;
  int nbundles;
  int cap_bundles;
  imf_read *imf_reads;
  int nimf_reads;
  int cap_imf_reads;
  int imf_unreported;
  char imf_unreported_text[256];
  int8_t *out_i;
  int8_t *out_q;
  int64_t cap_out;
  int quiet;

  char *msg[MAX_MESSAGES];
  int nmsg;
  int errors;
  int dropped_messages;
} M;

static void message(int is_error, const char *format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  if (M.quiet) return;
  if (is_error) M.errors++;
  if (M.nmsg >= MAX_MESSAGES) {
    M.dropped_messages++;
    return;
  }
  size_t length = strlen(buffer) + 8;
  M.msg[M.nmsg] = (char *)malloc(length);
  snprintf(M.msg[M.nmsg], length, "%s%s", is_error ? "ERROR " : "NOTE ", buffer);
  M.nmsg++;
}

#define GROW(array, count, cap, type)                                    \
  do {                                                                   \
    if ((count) >= (cap)) {                                              \
      (cap) = (cap) ? 2 * (cap) : 256;                                   \
      (array) = (type *)realloc((array), (size_t)(cap) * sizeof(type));  \
    }                                                                    \
  } while (0)

void kap_m_begin(int channels, int has_glonass, int has_fine, int64_t latency_ps) {
  for (int k = 0; k < M.nmsg; k++) free(M.msg[k]);
  free(M.blocks);
  free(M.drops);
  free(M.axi);
  free(M.rec);
  free(M.lost);
  free(M.expected);
  free(M.expected_valid);
  free(M.arms);
  free(M.late_blocks);
  free(M.step_t);
  free(M.step_i);
  free(M.step_q);
  free(M.epochs);
  free(M.block_src);
  free(M.pauses);
  free(M.applies);
  free(M.loads);
  free(M.bundles);
  free(M.imf_reads);
  free(M.out_i);
  free(M.out_q);
  memset(&M, 0, sizeof M);
  M.channels = channels;
  M.has_glonass = has_glonass;
  M.has_fine = has_fine;
  M.latency = latency_ps;
  M.period = 2500;
  M.nseg = 1;
  M.seg[0].start = 0;
  M.seg[0].end = INT64_MAX;
  M.core_in_reset = 1;
  M.last_sample_t = -1;
  kap_wipe_init();
}

// A sample-side reset, or the copy of a core reset, starts a new epoch
static void imf_new_epoch(int64_t t) {
  if (M.nepochs && M.epochs[M.nepochs - 1].count == 0) {
    M.epochs[M.nepochs - 1].start = t;
    M.epochs[M.nepochs - 1].segment = M.nseg - 1;
    return;
  }
  GROW(M.epochs, M.nepochs, M.cap_epochs, imf_epoch);
  imf_epoch *e = &M.epochs[M.nepochs++];
  memset(e, 0, sizeof *e);
  e->start = t;
  e->segment = M.nseg - 1;
  e->first = M.nsteps;
  M.last_sample_t = -1;
}

static void imf_log_step(int64_t t, int i, int q) {
  // The first epoch starts at the core release, before its first sample is stored, so
  // that step 0 is that sample and a load estimated from the release falls on step 0
  if (!M.nepochs) imf_new_epoch(M.seg[M.nseg - 1].start);
  if (M.nsteps >= M.cap_steps) {
    M.cap_steps = M.cap_steps ? 2 * M.cap_steps : 1 << 16;
    M.step_t = (int64_t *)realloc(M.step_t, (size_t)M.cap_steps * sizeof(int64_t));
    M.step_i = (int8_t *)realloc(M.step_i, (size_t)M.cap_steps);
    M.step_q = (int8_t *)realloc(M.step_q, (size_t)M.cap_steps);
  }
  M.step_t[M.nsteps] = t;
  M.step_i[M.nsteps] = (int8_t)i;
  M.step_q[M.nsteps] = (int8_t)q;
  M.nsteps++;
  M.epochs[M.nepochs - 1].count++;
  if (M.last_sample_t >= 0 && (M.sample_period == 0 || t - M.last_sample_t < M.sample_period)) {
    M.sample_period = t - M.last_sample_t;
  }
  M.last_sample_t = t;
}

// Samples still filling the pipeline of the current epoch
static int imf_fill(void) {
  if (!M.nepochs) return 0;
  int64_t count = M.epochs[M.nepochs - 1].count;
  return count < IMF_LATENCY ? (int)count : IMF_LATENCY;
}

void kap_m_set_period(int64_t period_ps) { M.period = period_ps; }

// Sample side
static void append_block(int64_t t) {
  GROW(M.blocks, M.nblocks, M.cap_blocks, kap_block);
  kap_block *b = &M.blocks[M.nblocks];
  memset(b, 0, sizeof *b);
  memcpy(b->i, M.pack_i, 8);
  memcpy(b->q, M.pack_q, 8);
  b->segment = M.nseg - 1;
  b->fed_time = t;
  b->latch_lane = -1;
  if (M.nblocks >= M.cap_block_src) {
    M.cap_block_src = M.cap_block_src ? 2 * M.cap_block_src : 256;
    M.block_src = (int64_t *)realloc(M.block_src, (size_t)M.cap_block_src * sizeof(int64_t));
  }
  M.block_src[M.nblocks] = M.pack_src;

  int unknown_gap = M.pending_unknown || M.drop_run >= DROP_SATURATED;
  if (unknown_gap) {
    b->gap = 1;
    M.era = (uint8_t)((M.era + 1) & 0xF);
  } else if (M.drop_run) {
    b->gap = 1;
    M.tag_next += 8ull * M.drop_run;
  }
  // Blocks lost in a gap of unknown length are not counted in SAMPLE_DROPS
  for (int k = M.ndrops - 1; k >= 0 && M.drops[k].carrier == -1; k--) {
    M.drops[k].carrier = unknown_gap ? -2 : M.nblocks;
  }
  M.pending_unknown = 0;
  M.drop_run = 0;
  b->era = M.era;
  b->tag = M.tag_next & KAP_MASK48;
  M.tag_next += 8;
  M.nblocks++;
  M.seg[M.nseg - 1].end_block = M.nblocks;
}

// Each sample taken is a step of the front end; the sample it emits is the one taken
// IMF_LATENCY steps earlier. The packed values are the input for now and are replaced
// by the front end's output when the test is checked.
void kap_m_sample(int64_t t, int i, int q) {
  M.fed_samples++;
  imf_log_step(t, i, q);
  if (M.epochs[M.nepochs - 1].count <= IMF_LATENCY) return;
  int64_t src = M.nsteps - 1 - IMF_LATENCY;
  if (M.pack_count == 0) M.pack_src = src;
  M.pack_i[M.pack_count] = M.step_i[src];
  M.pack_q[M.pack_count] = M.step_q[src];
  if (++M.pack_count < 8) return;
  M.pack_count = 0;

  if (M.paused && M.fifo_count >= FIFO_BLOCKS) {
    if (M.drop_run < DROP_SATURATED) M.drop_run++;
    GROW(M.drops, M.ndrops, M.cap_drops, drop_event);
    M.drops[M.ndrops].t = t;
    M.drops[M.ndrops].segment = M.nseg - 1;
    M.drops[M.ndrops].carrier = -1;
    M.ndrops++;
    return;
  }
  if (M.paused) M.fifo_count++;
  append_block(t);
}

void kap_m_core_reset(int64_t t) {
  if (M.pack_count) {
    message(0, "core reset at %lld ps with %d samples of a block packed; they are discarded",
            (long long)t, M.pack_count);
  }
  M.pack_count = 0;
  M.seg[M.nseg - 1].end = t;
  if (M.nseg >= MAX_SEGMENTS) {
    message(1, "more than %d core resets in one test", MAX_SEGMENTS);
    return;
  }
  segment_info *s = &M.seg[M.nseg++];
  s->start = t;
  s->end = INT64_MAX;
  s->first_block = M.nblocks;
  s->end_block = M.nblocks;
  M.tag_next = 0;
  M.era = 0;
  M.drop_run = 0;
  M.pending_unknown = 0;
  M.paused = 0;
  M.fifo_count = 0;
  M.core_in_reset = 1;
  imf_new_epoch(t);
}

void kap_m_core_release(int64_t t) {
  M.seg[M.nseg - 1].start = t;
  M.core_in_reset = 0;
}

// A sample reset within a core reset is not a gap: the count starts again anyway
void kap_m_sample_reset(int64_t t) {
  M.pack_count = 0;
  imf_new_epoch(t);
  M.drop_run = 0;
  if (!M.core_in_reset) M.pending_unknown = 1;
}

// The count read while the sample domain is held in reset tells how many packed
// blocks reached the core before the FIFO was emptied.
void kap_m_resolve_count(int64_t t, uint64_t count) {
  int first = M.seg[M.nseg - 1].first_block;
  if (count > M.tag_next || (M.tag_next - count) % 8) {
    message(1, "sample count 0x%llx read in a sample reset at %lld ps, model count 0x%llx",
            (unsigned long long)count, (long long)t, (unsigned long long)M.tag_next);
    return;
  }
  uint64_t lost = (M.tag_next - count) / 8;
  if (lost > FIFO_BLOCKS || lost > (uint64_t)(M.nblocks - first)) {
    message(1, "sample reset at %lld ps lost %llu blocks, more than the FIFO holds",
            (long long)t, (unsigned long long)lost);
    return;
  }
  if (lost) message(0, "sample reset at %lld ps emptied %llu blocks from the FIFO", (long long)t,
                    (unsigned long long)lost);
  M.nblocks -= (int)lost;
  M.seg[M.nseg - 1].end_block = M.nblocks;
  M.tag_next = count;
}

void kap_m_core_pause(int64_t t) {
  if (M.nblocks && M.blocks[M.nblocks - 1].fed_time + M.latency > t) {
    message(0, "core clock paused at %lld ps with a block possibly still in the FIFO",
            (long long)t);
  }
  M.paused = 1;
  M.fifo_count = 0;
  M.pause_first_block = M.nblocks;
  GROW(M.pauses, M.npauses, M.cap_pauses, time_span);
  M.pauses[M.npauses].from = t;
  M.pauses[M.npauses].to = INT64_MAX;
  M.npauses++;
}

void kap_m_core_resume(int64_t t) {
  if (M.npauses) M.pauses[M.npauses - 1].to = t;
  for (int k = M.pause_first_block; k < M.nblocks; k++) M.blocks[k].fed_time = t;
  M.paused = 0;
}

// AXI and stream log
void kap_m_write(int64_t t_a, int64_t t_b, uint32_t addr, uint32_t data, uint32_t strb, int resp) {
  GROW(M.axi, M.naxi, M.cap_axi, axi_event);
  axi_event *e = &M.axi[M.naxi];
  e->t_a = t_a;
  e->t_b = t_b;
  e->is_write = 1;
  e->addr = addr & 0xFFFCu;
  e->data = data;
  e->strb = strb;
  e->resp = resp;
  e->order = M.naxi++;
}

void kap_m_read(int64_t t_a, int64_t t_b, uint32_t addr, uint32_t data, int resp) {
  GROW(M.axi, M.naxi, M.cap_axi, axi_event);
  axi_event *e = &M.axi[M.naxi];
  e->t_a = t_a;
  e->t_b = t_b;
  e->is_write = 0;
  e->addr = addr & 0xFFFCu;
  e->data = data;
  e->strb = 0;
  e->resp = resp;
  e->order = M.naxi++;
}

void kap_m_record(int64_t t, const uint64_t beat[8]) {
  GROW(M.rec, M.nrec, M.cap_rec, dut_record);
  dut_record *r = &M.rec[M.nrec++];
  r->t = t;
  memcpy(r->beat, beat, sizeof r->beat);
  r->ch = (int)((beat[0] >> 50) & 0x3F);
  r->segment = 0;
}

void kap_m_record_lost(int64_t t_from, int64_t t_to, int ch, int dump) {
  GROW(M.lost, M.nlost, M.cap_lost, lost_record);
  lost_record *l = &M.lost[M.nlost++];
  l->t_from = t_from;
  l->t_to = t_to;
  l->segment = 0;
  l->ch = ch;
  l->dump = dump;
}

uint64_t kap_m_fed_samples(void) { return M.fed_samples; }
int kap_m_pack_phase(void) { return M.pack_count + imf_fill(); }
uint64_t kap_m_dumps_expected(void) { return M.dumps_expected; }
int kap_m_era(void) { return M.era; }
uint64_t kap_m_count(void) { return M.tag_next; }

uint32_t kap_m_drops(void) {
  uint32_t n = 0;
  for (int k = 0; k < M.ndrops; k++) {
    if (M.drops[k].segment == M.nseg - 1 && n < 0xFFFFFFFFu) n++;
  }
  return n;
}

int kap_m_message_count(void) { return M.nmsg; }
const char *kap_m_message(int index) { return index < M.nmsg ? M.msg[index] : ""; }

int kap_m_expected(int index, uint64_t beat[8]) {
  if (index < 0 || index >= M.nrec || !M.expected_valid || !M.expected_valid[index]) return 0;
  memcpy(beat, M.expected[index], sizeof M.expected[index]);
  return 1;
}

// Register map decode
static int reg_class(uint32_t addr, int channels) {
  addr &= 0xFFFCu;
  switch (addr) {
    case REG_ID:
    case REG_BUILD:
    case REG_STATUS:
    case REG_SAMPLE_COUNT_LO:
    case REG_SAMPLE_COUNT_HI:
    case REG_SAMPLE_DROPS:
    case REG_DUMP_DROPS:
    case REG_MEAS_DROPS:
    case REG_MEAS_LEVEL:
    case REG_LATCH_STATUS:
      return REG_RO;
    case REG_IRQ_STATUS:
      return REG_W1C;
    case REG_IRQ_ENABLE:
    case REG_LATCH_T_LO:
    case REG_LATCH_T_HI:
      return REG_RW;
    case REG_COMMIT:
    case REG_LATCH_ARM:
      return REG_WO;
    default:
      break;
  }
  if (addr >= REG_STG_FIRST && addr < REG_COMMIT) return REG_RW;
  if (addr >= REG_CH_STATUS && addr < REG_CH_STATUS + 4u * (uint32_t)channels) return REG_RO;
  if (addr >= REG_LATCH_RES && addr < REG_LATCH_RES + 32u * (uint32_t)channels &&
      ((addr - REG_LATCH_RES) % 32u) < 20u) {
    return REG_RO;
  }
  if (addr >= REG_ACQ_FIRST && addr <= REG_ACQ_LAST) return REG_ACQ;
  if (addr >= REG_IMF_CTRL && addr <= REG_IMF_GAIN) return REG_RW;
  if (addr == REG_IMF_APPLY) return REG_WO;
  if (addr == REG_IMF_APPLY_STATUS) return REG_RO;
  if (addr >= REG_IMF_STAT_WINDOW && addr <= REG_IMF_STAT_LAST) return REG_RO;
  return REG_UNMAPPED;
}

// Mitigation configuration registers: fields kept, reset values and range checks
static const uint32_t imf_reset_value[IMF_CFG_WORDS] = {
    0x00000A00u, 0x10040408u, 0x00180100u, 0x00000020u, 0x18300426u,
    0x00004000u, 0x18300426u, 0x00004000u, 0x00503820u};

static const uint32_t imf_field_mask[IMF_CFG_WORDS] = {
    0x80001F7Fu, 0xFF0F1F1Fu, 0x003F0FFFu, 0x000000FFu, 0xFFFF0FFFu,
    0xFFFFFFFFu, 0xFFFF0FFFu, 0xFFFFFFFFu, 0x00FFFF3Fu};

static int imf_value_ok(uint32_t addr, uint32_t data) {
  switch (addr) {
    case REG_IMF_CTRL: {
      uint32_t win = (data >> 8) & 0x1Fu;
      return win >= 6 && win <= 16;
    }
    case REG_IMF_BLANK: {
      uint32_t w = data & 0x1Fu;
      uint32_t n = (data >> 8) & 0x1Fu;
      return w >= 1 && w <= 16 && n >= 1 && n <= w;
    }
    case REG_IMF_BLANK_THR: {
      uint32_t k = (data >> 16) & 0x3Fu;
      return k >= 9;
    }
    case REG_IMF_N1_CFG:
    case REG_IMF_N2_CFG: {
      uint32_t m = data & 0xFu;
      uint32_t h = (data >> 8) & 0xFu;
      uint32_t r_on = (data >> 16) & 0xFFu;
      uint32_t r_off = (data >> 24) & 0xFFu;
      return m >= 2 && m <= 9 && h >= 1 && r_on >= 0x10 && r_off >= 0x10 && r_off <= r_on;
    }
    case REG_IMF_GAIN: {
      uint32_t low = (data >> 8) & 0xFFu;
      uint32_t high = (data >> 16) & 0xFFu;
      return high >= low + (low >> 3) + 2;
    }
    default:
      return 1;
  }
}

static uint32_t rw_mask(uint32_t addr) {
  switch (addr) {
    case REG_IRQ_ENABLE:
      return (1u << IRQ_BITS) - 1u;
    case REG_LATCH_T_HI:
    case REG_STG_T_START_HI:
    case REG_STG_HO_TS_HI:
      return 0xFFFFu;
    case REG_STG_CODE_MODE:
      return 0x1u;
    case REG_STG_POLY:
    case REG_STG_INIT:
    case REG_STG_MASK:
    case REG_STG_NZ_MASK:
      return 0x03FF03FFu;
    case REG_STG_CODE_CHIP:
      return 0x800003FFu;
    case REG_STG_HO_CHIP:
      return 0x3FFu;
    case REG_STG_HO_ERA:
      return 0xFu;
    default:
      if (addr >= REG_IMF_CTRL && addr <= REG_IMF_GAIN) return imf_field_mask[(addr - REG_IMF_CTRL) / 4];
      return 0xFFFFFFFFu;
  }
}

int kap_m_write_expect(uint32_t addr, uint32_t data, uint32_t strb) {
  if ((strb & 0xFu) != 0xFu) return KAP_SLVERR;
  int cls = reg_class(addr, M.channels);
  if (cls == REG_UNMAPPED) return KAP_SLVERR;
  if (!imf_value_ok(addr & 0xFFFCu, data)) return KAP_SLVERR;
  return KAP_OKAY;
}

// Field names for messages
static const char *field_diff(const uint64_t got[8], const uint64_t want[8]) {
  static char text[256];
  kap_dump g, w;
  kap_dump_unpack(got, &g);
  kap_dump_unpack(want, &w);
  static const char *sums[8] = {"prompt I", "prompt Q", "early I", "early Q",
                                "late I",   "late Q",   "noise I", "noise Q"};
#define DIFF(name, field)                                                               \
  if (g.field != w.field) {                                                             \
    snprintf(text, sizeof text, "%s got 0x%llx expected 0x%llx", name,                  \
             (unsigned long long)g.field, (unsigned long long)w.field);                 \
    return text;                                                                        \
  }
  DIFF("epoch sample count", epoch_sample);
  DIFF("generation", gen);
  DIFF("sequence", seq);
  DIFF("run", run);
  DIFF("epoch counter", epochs);
  DIFF("first", first);
  DIFF("partial", partial);
  DIFF("loss", loss);
  DIFF("stop", stop);
  DIFF("carrier phase", theta);
  DIFF("carrier word", carr_word);
  DIFF("code increment", code_inc);
  DIFF("carrier lock", loop_out.carr_lock);
  DIFF("code lock", loop_out.code_lock);
  DIFF("bit sync", loop_out.bit_sync);
  DIFF("navigation bit valid", loop_out.nav_valid);
  DIFF("navigation bit", loop_out.nav_bit);
  DIFF("C/N0", loop_out.cn0);
#undef DIFF
  for (int k = 0; k < 8; k++) {
    if (g.sum[k] != w.sum[k]) {
      snprintf(text, sizeof text, "%s sum got %d expected %d", sums[k], g.sum[k], w.sum[k]);
      return text;
    }
  }
  for (int k = 0; k < 8; k++) {
    if ((got[k] ^ want[k]) & ~kap_loop_field_mask[k]) {
      snprintf(text, sizeof text, "beat %d got 0x%016llx expected 0x%016llx", k,
               (unsigned long long)got[k], (unsigned long long)want[k]);
      return text;
    }
  }
  return "no difference";
}

static int record_equal(const uint64_t got[8], const uint64_t want[8]) {
  for (int k = 0; k < 8; k++) {
    if ((got[k] ^ want[k]) & ~kap_loop_field_mask[k]) return 0;
  }
  return 1;
}

// Block windows
static int first_block_fed_after(int segment, int64_t t) {
  int lo = M.seg[segment].first_block;
  int hi = M.seg[segment].end_block;
  while (lo < hi) {
    int mid = (lo + hi) / 2;
    if (M.blocks[mid].fed_time > t) {
      hi = mid;
    } else {
      lo = mid + 1;
    }
  }
  return lo;
}

// First block whose slot may come after time t
static int first_block_maybe_after(int segment, int64_t t) {
  return first_block_fed_after(segment, t - M.latency - 1);
}

static int segment_of(int64_t t) {
  for (int s = M.nseg - 1; s >= 0; s--) {
    if (t >= M.seg[s].start) return s;
  }
  return 0;
}

// Declared lost records of a channel among its first 'dumps' dumps
static int records_lost(int segment, int ch, int dumps) {
  int n = 0;
  for (int k = 0; k < M.nlost; k++) {
    const lost_record *l = &M.lost[k];
    if (l->segment == segment && l->ch == ch && l->dump < dumps) n++;
  }
  return n;
}

static int record_lost(int segment, int ch, int dump) {
  return records_lost(segment, ch, dump + 1) > records_lost(segment, ch, dump);
}

static int in_reset(int64_t t) {
  for (int s = 1; s < M.nseg; s++) {
    if (t >= M.seg[s - 1].end && t < M.seg[s].start) return 1;
  }
  return 0;
}

// Does a write to one of the given registers overlap the read in time?
static int overlaps_write(const axi_event *r, uint32_t addr_a, uint32_t addr_b) {
  for (int k = 0; k < M.naxi; k++) {
    const axi_event *w = &M.axi[k];
    if (!w->is_write || (w->addr != addr_a && w->addr != addr_b)) continue;
    if (w->t_a <= r->t_b && w->t_b >= r->t_a) return 1;
  }
  return 0;
}

static int compare_axi(const void *a, const void *b) {
  const axi_event *x = (const axi_event *)a;
  const axi_event *y = (const axi_event *)b;
  if (x->t_a != y->t_a) return x->t_a < y->t_a ? -1 : 1;
  if (x->is_write != y->is_write) return x->is_write ? 1 : -1;
  return x->order - y->order;
}

// Per-channel landing search. The ports do not show where a commit decision or a
// read fell between the channel's slots, only a window of blocks. We try positions
// in each window, in order, and keep the first assignment under which every
// response, read and record matches; positions that leave the channel in the same
// state are skipped.
typedef struct {
  int ch;
  int segment;
  int first;
  int end;
  chan_event *ev;
  int nev;
  int *rec_index;
  int nrec;
  int64_t truncate_time;

  long nodes;
  int probe;
  int report;
  int *path;
  int *best_path;
  long best_score;
  int have_best;
  char best_msg[512];
  char msg[512];
  int cur_block;
  kap_chan *cur_chan;
  int report_errors;
  int truncated;
} chan_search;

static int search_emit(void *context, int type, const void *payload) {
  chan_search *S = (chan_search *)context;
  const kap_block *block = &M.blocks[S->cur_block];

  if (type == KAP_EV_START_LATE) {
    if (S->report) {
      GROW(M.late_blocks, M.nlate, M.cap_late, int);
      M.late_blocks[M.nlate++] = S->cur_block;
    }
    return 0;
  }
  if (type != KAP_EV_DUMP) return 0;

  const kap_dump *d = (const kap_dump *)payload;
  int index = (int)S->cur_chan->dumps - 1;
  uint64_t want[8];
  kap_dump_pack(d, want);
  if (S->report) M.dumps_expected++;
  if (record_lost(S->segment, S->ch, index)) return 0;
  index -= records_lost(S->segment, S->ch, index);

  if (index >= S->nrec) {
    if (block->fed_time >= S->truncate_time) {
      if (S->report) S->truncated++;
      return 0;
    }
    snprintf(S->msg, sizeof S->msg,
             "channel %d: no record for the dump closing at sample 0x%llx (dump %d)", S->ch,
             (unsigned long long)d->epoch_sample, index);
    if (S->report && S->report_errors++ < 4) message(1, "%s", S->msg);
    return S->report ? 0 : 1;
  }
  const dut_record *r = &M.rec[S->rec_index[index]];
  if (S->report) {
    memcpy(M.expected[S->rec_index[index]], want, sizeof want);
    M.expected_valid[S->rec_index[index]] = 1;
  }
  if (!record_equal(r->beat, want)) {
    snprintf(S->msg, sizeof S->msg, "channel %d record %d (epoch at sample 0x%llx): %s", S->ch,
             index, (unsigned long long)d->epoch_sample, field_diff(r->beat, want));
    if (S->report && S->report_errors++ < 4) message(1, "%s", S->msg);
    return S->report ? 0 : 1;
  }
  return 0;
}

static uint8_t era_at(const chan_search *S, int position) {
  return position > S->first ? M.blocks[position - 1].era : 0;
}

uint32_t kap_status_word(const kap_chan *c) {
  uint32_t w = (uint32_t)(c->active ? 1 : 0) | ((uint32_t)(c->pending ? 1 : 0) << 1) |
               ((uint32_t)(c->loss ? 1 : 0) << 5) | ((uint32_t)c->seq_issued << 16);
  if (c->pending) w |= (uint32_t)(c->pend.kind & 7) << 2;
  return w;
}

// Valid needs the entry's own arm, not only its 8-bit sequence number
uint32_t kap_latch_word(const kap_latch_entry *e, int word, uint32_t arm_now) {
  switch (word) {
    case 0:
      return (uint32_t)e->seq | ((uint32_t)(e->valid && e->arm == arm_now) << 8) |
             ((uint32_t)e->idle << 9) | ((uint32_t)e->pending << 10) |
             ((uint32_t)e->loss << 11) | ((uint32_t)e->waiting << 12) |
             ((uint32_t)e->gen << 16);
    case 1:
      return (uint32_t)e->epochs | ((uint32_t)(e->chip & 0x3FF) << 16);
    case 2:
      return e->frac;
    case 3:
      return e->cycles;
    default:
      return e->theta_frac;
  }
}

static int apply_event(chan_search *S, kap_chan *c, int e, int position) {
  const chan_event *ev = &S->ev[e];
  const axi_event *a = &M.axi[ev->axi];

  if (ev->type == CE_DECIDE) {
    int resp = kap_decide(c, &ev->commit, era_at(S, position));
    if (resp != ev->resp) {
      snprintf(S->msg, sizeof S->msg,
               "channel %d: COMMIT kind %d written at %lld ps got %s, expected %s "
               "(channel %s, pending %s)",
               S->ch, ev->commit.kind, (long long)a->t_a, ev->resp ? "SLVERR" : "OKAY",
               resp ? "SLVERR" : "OKAY", c->active ? "active" : "idle",
               c->pending ? "yes" : "no");
      if (S->report && S->report_errors++ < 4) message(1, "%s", S->msg);
      return S->report ? 0 : 1;
    }
    return 0;
  }

  uint32_t want, mask;
  if (ev->type == CE_STATUS) {
    want = kap_status_word(c);
    mask = 0xFFFFF8FFu;
  } else if (!c->has_entry) {
    // Entries not written since reset read 0
    want = 0;
    mask = 0xFFFFFFFFu;
  } else {
    // The phase fields of an idle channel read 0, as the capture leaves them
    want = kap_latch_word(&c->entry, ev->word, ev->latch_arm_now);
    mask = 0xFFFFFFFFu;
  }
  if ((ev->data ^ want) & mask) {
    snprintf(S->msg, sizeof S->msg, "channel %d: read of 0x%04x at %lld ps got 0x%08x, expected 0x%08x (mask 0x%08x)",
             S->ch, a->addr, (long long)a->t_a, ev->data, want, mask);
    if (S->report && S->report_errors++ < 4) message(1, "%s", S->msg);
    return S->report ? 0 : 1;
  }
  return 0;
}

static int advance(chan_search *S, kap_chan *c, int from, int to) {
  for (int b = from; b < to; b++) {
    S->cur_block = b;
    S->cur_chan = c;
    if (kap_slot(c, S->ch, &M.blocks[b], search_emit, S)) return 1;
  }
  return 0;
}

static void note_failure(chan_search *S, int e, const kap_chan *c) {
  if (S->probe) return;
  long score = (long)c->dumps * 4 + e;
  if (!S->have_best || score > S->best_score) {
    S->have_best = 1;
    S->best_score = score;
    memcpy(S->best_path, S->path, sizeof(int) * (size_t)(S->nev ? S->nev : 1));
    for (int k = e + 1; k < S->nev; k++) S->best_path[k] = -1;
    snprintf(S->best_msg, sizeof S->best_msg, "%s", S->msg);
  }
}

static int dfs(chan_search *S, int e, const kap_chan *in, int position) {
  if (++S->nodes > NODE_LIMIT) {
    snprintf(S->msg, sizeof S->msg, "channel %d: landing search gave up after %d steps", S->ch,
             NODE_LIMIT);
    return 1;
  }
  kap_chan st = *in;

  if (e == S->nev) {
    S->msg[0] = 0;
    int failed = advance(S, &st, position, S->end);
    int recorded = (int)st.dumps - records_lost(S->segment, S->ch, (int)st.dumps);
    if (!failed && recorded < S->nrec) {
      snprintf(S->msg, sizeof S->msg, "channel %d: %d records but the model closed %u dumps",
               S->ch, S->nrec, st.dumps);
      failed = 1;
    }
    if (failed) note_failure(S, e, &st);
    return failed;
  }

  const chan_event *ev = &S->ev[e];
  int lo = ev->lo > position ? ev->lo : position;
  int hi = ev->hi < S->end ? ev->hi : S->end;
  if (lo > hi) {
    snprintf(S->msg, sizeof S->msg, "channel %d: event at %lld ps cannot follow the previous one",
             S->ch, (long long)M.axi[ev->axi].t_a);
    note_failure(S, e, &st);
    return 1;
  }
  if (advance(S, &st, position, lo)) {
    note_failure(S, e, &st);
    return 1;
  }

  int skip = 0;
  for (int b = lo;; b++) {
    if (!skip) {
      kap_chan cand = st;
      S->path[e] = b;
      if (apply_event(S, &cand, e, b)) {
        note_failure(S, e, &cand);
      } else if (!dfs(S, e + 1, &cand, b)) {
        return 0;
      }
    }
    if (b >= hi) break;

    // Next position; skip it when it leaves the channel in the same state
    kap_chan next = st;
    if (advance(S, &next, b, b + 1)) {
      note_failure(S, e, &next);
      return 1;
    }
    S->probe++;
    kap_chan x = st;
    kap_chan y = next;
    int same = !apply_event(S, &x, e, b) && !advance(S, &x, b, b + 1) &&
               !apply_event(S, &y, e, b + 1) && kap_chan_equal(&x, &y);
    S->probe--;
    skip = same;
    st = next;
  }
  return 1;
}

static void replay(chan_search *S, const int *path) {
  kap_chan st;
  kap_chan_reset(&st);
  int position = S->first;
  S->report = 1;
  for (int e = 0; e < S->nev; e++) {
    const chan_event *ev = &S->ev[e];
    int b = path[e];
    if (b < 0) b = ev->lo;
    if (b < position) b = position;
    if (b > S->end) b = S->end;
    advance(S, &st, position, b);
    apply_event(S, &st, e, b);
    position = b;
  }
  advance(S, &st, position, S->end);
  if ((int)st.dumps - records_lost(S->segment, S->ch, (int)st.dumps) < S->nrec) {
    message(1, "channel %d segment %d: %d records but the model closed %u dumps", S->ch,
            S->segment, S->nrec, st.dumps);
  }
  for (int k = 0; k < M.nlost; k++) {
    const lost_record *l = &M.lost[k];
    if (l->segment == S->segment && l->ch == S->ch && l->dump >= (int)st.dumps) {
      message(1, "channel %d: the record of dump %d is declared lost but the model closed %u dumps",
              S->ch, l->dump, st.dumps);
    }
  }
  if (S->truncated) {
    message(0, "channel %d: %d dumps closed just before a core reset had no record", S->ch,
            S->truncated);
  }
  S->report = 0;
}

// Global limit checks of a COMMIT against the staged fields
static int commit_limits(const uint32_t *staging, uint32_t data, kap_commit *out,
                         int *channel, const char **reason) {
  int ch = (int)(data & 0x3F);
  int kind = (int)((data >> 8) & 7);
  uint32_t mode = staging[(REG_STG_CODE_MODE - REG_STG_FIRST) / 4] & 1u;
  int length = kap_code_length(mode);
  int64_t exact;
  uint32_t rate = staging[(REG_STG_CODE_RATE - REG_STG_FIRST) / 4];
  uint32_t dopp = staging[(REG_STG_CARR_DOPP - REG_STG_FIRST) / 4];
  uint32_t ratio = staging[(REG_STG_CODE_RATIO - REG_STG_FIRST) / 4];
  uint32_t inc = kap_derived_inc(rate, dopp, ratio, &exact);
  uint32_t chip_reg = staging[(REG_STG_CODE_CHIP - REG_STG_FIRST) / 4];
  uint32_t chip = chip_reg & 0x3FFu;
  int jump = (int)(chip_reg >> 31);
  uint64_t t_start = ((uint64_t)(staging[(REG_STG_T_START_HI - REG_STG_FIRST) / 4] & 0xFFFFu) << 32) |
                     staging[(REG_STG_T_START_LO - REG_STG_FIRST) / 4];
  uint64_t t_s = ((uint64_t)(staging[(REG_STG_HO_TS_HI - REG_STG_FIRST) / 4] & 0xFFFFu) << 32) |
                 staging[(REG_STG_HO_TS_LO - REG_STG_FIRST) / 4];
  int takes_config = kind == KAP_M_RECONF || kind == KAP_M_START || kind == KAP_M_START_HO;

  *channel = ch;
  *reason = NULL;
  if (ch >= M.channels || kind > KAP_M_STOP) {
    *reason = "channel or kind out of range";
    return KAP_SLVERR;
  }
  if (takes_config && mode == 1 && !M.has_glonass) {
    *reason = "single-register code mode in a build without GLONASS";
    return KAP_SLVERR;
  }
  if (takes_config && (exact < (int64_t)KAP_INC_MIN || exact >= (int64_t)KAP_INC_LIMIT)) {
    *reason = "derived code increment out of range";
    return KAP_SLVERR;
  }
  if ((kind == KAP_M_START || (kind == KAP_M_RECONF && jump)) && chip >= (uint32_t)length) {
    *reason = "staged chip not below L";
    return KAP_SLVERR;
  }
  if (kind == KAP_M_RECONF && jump && chip == (uint32_t)(length - 1)) {
    *reason = "jump to chip L-1";
    return KAP_SLVERR;
  }
  if (kind == KAP_M_START_HO && t_start < t_s) {
    *reason = "T_start before T_s";
    return KAP_SLVERR;
  }

  kap_code_cfg cfg;
  memset(&cfg, 0, sizeof cfg);
  cfg.mode = mode;
  cfg.g1_poly = staging[(REG_STG_POLY - REG_STG_FIRST) / 4] & 0x3FFu;
  cfg.g2_poly = (staging[(REG_STG_POLY - REG_STG_FIRST) / 4] >> 16) & 0x3FFu;
  cfg.g1_init = staging[(REG_STG_INIT - REG_STG_FIRST) / 4] & 0x3FFu;
  cfg.g2_init = (staging[(REG_STG_INIT - REG_STG_FIRST) / 4] >> 16) & 0x3FFu;
  cfg.g1_mask = staging[(REG_STG_MASK - REG_STG_FIRST) / 4] & 0x3FFu;
  cfg.g2_mask = (staging[(REG_STG_MASK - REG_STG_FIRST) / 4] >> 16) & 0x3FFu;
  cfg.g1_noise_mask = staging[(REG_STG_NZ_MASK - REG_STG_FIRST) / 4] & 0x3FFu;
  cfg.g2_noise_mask = (staging[(REG_STG_NZ_MASK - REG_STG_FIRST) / 4] >> 16) & 0x3FFu;

  memset(out, 0, sizeof *out);
  out->kind = kind;
  out->jump = kind == KAP_M_RECONF ? jump : 0;
  out->code = kap_code_get(&cfg);
  out->carr_word = staging[(REG_STG_CARR_IF - REG_STG_FIRST) / 4] + dopp;
  out->code_inc = inc;
  out->phase = ((uint64_t)chip << 32) | staging[(REG_STG_CODE_FRAC - REG_STG_FIRST) / 4];
  out->t_start = t_start;
  out->loop = ((uint64_t)staging[(REG_STG_LOOP1 - REG_STG_FIRST) / 4] << 32) |
              staging[(REG_STG_LOOP0 - REG_STG_FIRST) / 4];
  out->era = (uint8_t)(staging[(REG_STG_HO_ERA - REG_STG_FIRST) / 4] & 0xFu);
  if (kind == KAP_M_START_HO) {
    out->phase = kap_handoff_phase(staging[(REG_STG_HO_CHIP - REG_STG_FIRST) / 4] & 0x3FFu,
                                   staging[(REG_STG_HO_FRAC - REG_STG_FIRST) / 4], t_s, t_start, inc,
                                   length);
  }
  return -1;
}

// Latch arms: the first pass that samples an arm lies in a window; the outcome
// (capture or late) is fixed by the window where it can be, and otherwise taken
// from a later LATCH_STATUS read.
static int block_holding(int segment, uint64_t t) {
  for (int b = M.seg[segment].first_block; b < M.seg[segment].end_block; b++) {
    if (M.blocks[b].tag <= t && t <= M.blocks[b].tag + 7) return b;
    if (M.blocks[b].tag > t) return -1 - b;
  }
  return -1 - M.seg[segment].end_block;
}

static void resolve_latches(const axi_event *sorted, int count) {
  for (int k = 0; k < M.narms; k++) {
    latch_arm *a = &M.arms[k];
    int segment = a->segment;
    int end = M.seg[segment].end_block;
    int lo = first_block_maybe_after(segment, a->t_a);
    int hi = first_block_fed_after(segment, a->t_b);
    int x = block_holding(segment, a->t_l);
    int can_capture, can_late, late_lo, late_hi;

    // The pass that first sees the arm is some b in [lo, hi]. With T_L in block x
    // it captures when b <= x; otherwise it is late at max(b, first block after T_L).
    if (x >= 0) {
      can_capture = lo <= x;
      late_lo = lo > x + 1 ? lo : x + 1;
      late_hi = hi;
    } else {
      int after = -1 - x;
      can_capture = 0;
      late_lo = lo > after ? lo : after;
      late_hi = hi > after ? hi : after;
    }
    can_late = late_lo <= late_hi && late_lo < end;
    if (late_hi >= end) late_hi = end - 1;

    // A later arm in the same segment may replace this one before it resolves
    int replaced = 0;
    if (k + 1 < M.narms && M.arms[k + 1].segment == segment) {
      int resolve_block = can_late ? late_hi : x;
      if (resolve_block < 0 || resolve_block >= end ||
          M.blocks[resolve_block].fed_time + M.latency >= M.arms[k + 1].t_a) {
        replaced = 1;
      }
    }

    // Outcome seen in a later LATCH_STATUS read of the same sequence number
    int observed = LATCH_UNKNOWN;
    for (int r = 0; r < count; r++) {
      const axi_event *e = &sorted[r];
      if (e->is_write || e->addr != REG_LATCH_STATUS || e->segment != segment) continue;
      if (e->t_a <= a->t_b || (e->data & 0xFFu) != a->seq || (e->data & 0x100u)) continue;
      if (e->data & 0x200u) observed = LATCH_CAPTURED;
      if (e->data & 0x400u) observed = LATCH_LATE;
      if (observed != LATCH_UNKNOWN) break;
    }

    a->lo = late_lo;
    a->hi = late_hi;
    if (replaced) {
      a->outcome = LATCH_REPLACED;
      if (observed == LATCH_CAPTURED && can_capture) {
        a->outcome = LATCH_CAPTURED;
      } else if (observed == LATCH_LATE && can_late) {
        a->outcome = LATCH_LATE;
      }
    } else if (!can_capture && !can_late) {
      a->outcome = LATCH_PENDING;
    } else if (can_capture && !can_late) {
      a->outcome = LATCH_CAPTURED;
    } else if (!can_capture && can_late) {
      a->outcome = LATCH_LATE;
    } else if (observed == LATCH_UNKNOWN) {
      message(1, "latch %u (T_L 0x%llx) could capture or be late and no LATCH_STATUS read tells",
              a->seq, (unsigned long long)a->t_l);
      a->outcome = LATCH_CAPTURED;
    } else {
      a->outcome = observed;
    }
    if (observed != LATCH_UNKNOWN && observed != a->outcome && a->outcome != LATCH_REPLACED) {
      message(1, "latch %u (T_L 0x%llx, armed at %lld ps) %s, but the window allows only %s",
              a->seq, (unsigned long long)a->t_l, (long long)a->t_a,
              observed == LATCH_CAPTURED ? "captured" : "was late",
              a->outcome == LATCH_CAPTURED ? "a capture" : a->outcome == LATCH_LATE ? "late" : "waiting");
    }
    if (a->outcome == LATCH_CAPTURED) {
      a->block = x;
      M.blocks[x].latch_lane = (int)(a->t_l - M.blocks[x].tag);
      M.blocks[x].latch_seq = a->seq;
      M.blocks[x].latch_arm = a->index;
    }
  }
}

// Mitigation front end: loads, replay and status
static int64_t imf_sample_period(void) { return M.sample_period ? M.sample_period : 62500; }

// A bundle reaches the core within a few sample and core cycles of its capture
static int64_t imf_margin(void) { return 4 * imf_sample_period() + 12 * M.period; }

static int64_t steps_before(const imf_epoch *e, int64_t t) {
  int64_t lo = 0;
  int64_t hi = e->count;
  while (lo < hi) {
    int64_t mid = (lo + hi) / 2;
    if (M.step_t[e->first + mid] < t) {
      lo = mid + 1;
    } else {
      hi = mid;
    }
  }
  return lo;
}

static int64_t step_time(const imf_epoch *e, int64_t step) { return M.step_t[e->first + step]; }

// The latest apply of the segment accepted before t, or -1 for the reset set
static int imf_applied_at(int segment, int64_t t) {
  int found = -1;
  for (int k = 0; k < M.napplies; k++) {
    if (M.applies[k].segment == segment && M.applies[k].t_a < t) found = k;
  }
  return found;
}

static int imf_apply_for_seq(int segment, unsigned seq, int64_t t) {
  int found = -1;
  for (int k = 0; k < M.napplies; k++) {
    if (M.applies[k].segment == segment && M.applies[k].t_a < t && M.applies[k].seq == seq) found = k;
  }
  return found;
}

static int imf_paused_between(int64_t from, int64_t to) {
  for (int k = 0; k < M.npauses; k++) {
    if (M.pauses[k].from <= to && M.pauses[k].to >= from) return 1;
  }
  return 0;
}

static void imf_add_load(int epoch, int64_t step, int apply, int learned) {
  GROW(M.loads, M.nloads, M.cap_loads, imf_load);
  imf_load *l = &M.loads[M.nloads++];
  l->epoch = epoch;
  l->step = step;
  l->apply = apply;
  l->learned = learned;
}

static int compare_load(const void *a, const void *b) {
  const imf_load *x = (const imf_load *)a;
  const imf_load *y = (const imf_load *)b;
  if (x->epoch != y->epoch) return x->epoch - y->epoch;
  if (x->step != y->step) return x->step < y->step ? -1 : 1;
  return x->apply - y->apply;
}

// Index of the IMF_STAT_WINDOW read whose copy a status read returns, or -1
static int *imf_read_set(void) {
  int *set = (int *)malloc(sizeof(int) * (size_t)(M.nimf_reads ? M.nimf_reads : 1));
  int current = -1;
  int segment = -1;
  for (int k = 0; k < M.nimf_reads; k++) {
    const imf_read *r = &M.imf_reads[k];
    if (r->segment != segment) {
      segment = r->segment;
      current = -1;
    }
    if (r->addr == REG_IMF_STAT_WINDOW) current = k;
    set[k] = r->addr == REG_IMF_APPLY_STATUS ? -1 : current;
  }
  return set;
}

static int imf_read_word(const int *set, int window_read, uint32_t addr, uint32_t *data) {
  for (int k = window_read + 1; k < M.nimf_reads && set[k] == window_read; k++) {
    if (M.imf_reads[k].addr == addr) {
      *data = M.imf_reads[k].data;
      return 1;
    }
  }
  return 0;
}

// The DUT reports the load in effect at a window end: the sequence number and the
// output count at the load step minus IMF_LATENCY. The load belongs to the latest
// epoch that had taken that step, and a full window after it, before the read.
static void imf_learn(const int *set) {
  for (int k = 0; k < M.nimf_reads; k++) {
    const imf_read *r = &M.imf_reads[k];
    uint32_t apply_word, count;
    if (r->addr != REG_IMF_STAT_WINDOW || r->data == 0) continue;
    if (!imf_read_word(set, k, REG_IMF_STAT_APPLY, &apply_word)) continue;
    if (!imf_read_word(set, k, REG_IMF_STAT_APPLY_COUNT, &count)) continue;
    if (!(apply_word & 0x10u)) continue;
    unsigned seq = apply_word & 0xFu;
    int64_t step = (int64_t)(uint32_t)(count + IMF_LATENCY);
    int epoch = -1;
    for (int e = M.nepochs - 1; e >= 0 && epoch < 0; e--) {
      const imf_epoch *E = &M.epochs[e];
      if (E->segment != r->segment || E->start > r->t_a || step >= E->count) continue;
      if (step_time(E, step) >= r->t_a) continue;
      if (steps_before(E, r->t_a) < step + IMF_WIN_MIN_STEPS) continue;
      epoch = e;
    }
    if (epoch < 0) {
      message(1, "IMF status read at %lld ps reports sequence %u loaded at output count 0x%08x, "
              "a step that no epoch had taken a window before the read",
              (long long)r->t_a, seq, count);
      continue;
    }
    int apply = imf_apply_for_seq(r->segment, seq, step_time(&M.epochs[epoch], step));
    if (apply < 0 && seq != 0) {
      message(1, "IMF status read at %lld ps reports sequence %u loaded at step %lld, "
              "but no apply with that number was accepted before that step",
              (long long)r->t_a, seq, (long long)step);
      continue;
    }
    int known = 0;
    for (int l = 0; l < M.nloads; l++) {
      const imf_load *x = &M.loads[l];
      if (x->epoch != epoch || x->step != step) continue;
      known = 1;
      if (x->apply != apply) {
        message(1, "IMF status read at %lld ps reports sequence %u loaded at step %lld, where "
                "an earlier read reported another set", (long long)r->t_a, seq, (long long)step);
      }
    }
    if (!known) imf_add_load(epoch, step, apply, 1);
  }
}

// Every epoch loads the applied set current at its start, and each apply written in
// it. Loads that no read reported are placed a few cycles after the write, unless a
// reported load of a later apply comes first.
static void imf_estimate(void) {
  int64_t delay = 2 * imf_sample_period() + 3 * M.period;
  int learned = M.nloads;
  for (int e = 0; e < M.nepochs; e++) {
    const imf_epoch *E = &M.epochs[e];
    int64_t end = INT64_MAX;
    for (int f = e + 1; f < M.nepochs; f++) {
      if (M.epochs[f].segment == E->segment) {
        end = M.epochs[f].start;
        break;
      }
    }
    if (E->count == 0) continue;
    for (int k = -1; k < M.napplies; k++) {
      int apply;
      int64_t from;
      if (k < 0) {
        apply = imf_applied_at(E->segment, E->start);
        from = E->start;
      } else {
        if (M.applies[k].segment != E->segment) continue;
        if (M.applies[k].t_a < E->start || M.applies[k].t_a >= end) continue;
        apply = k;
        from = M.applies[k].t_b;
      }
      int seen = 0;
      for (int l = 0; l < learned; l++) {
        if (M.loads[l].epoch == e && M.loads[l].apply == apply) seen = 1;
      }
      if (seen) continue;
      int64_t step = steps_before(E, from + delay);
      if (step >= E->count) continue;
      int later = 0;
      for (int l = 0; l < learned; l++) {
        if (M.loads[l].epoch == e && M.loads[l].apply > apply && M.loads[l].step <= step) later = 1;
      }
      if (later) continue;
      if (apply >= 0 && !M.imf_unreported++) {
        snprintf(M.imf_unreported_text, sizeof M.imf_unreported_text,
                 "IMF apply %u written at %lld ps: no status read reported its load in the epoch "
                 "from %lld ps, so it is taken at step %lld", M.applies[apply].seq,
                 (long long)M.applies[apply].t_a, (long long)E->start, (long long)step);
      }
      imf_add_load(e, step, apply, 0);
    }
  }
  qsort(M.loads, (size_t)M.nloads, sizeof(imf_load), compare_load);
}

static int imf_segment_active(int segment) {
  for (int k = 0; k < M.napplies; k++) {
    if (M.applies[k].segment == segment) return 1;
  }
  for (int k = 0; k < M.nimf_reads; k++) {
    if (M.imf_reads[k].segment == segment) return 1;
  }
  return 0;
}

// Runs the front end over every epoch that may differ from a plain delay, and replaces
// the packed values with its output
static void imf_replay(void) {
  if (M.nsteps > M.cap_out) {
    M.cap_out = M.cap_steps;
    M.out_i = (int8_t *)realloc(M.out_i, (size_t)M.cap_out);
    M.out_q = (int8_t *)realloc(M.out_q, (size_t)M.cap_out);
  }
  int8_t *out_i = M.out_i;
  int8_t *out_q = M.out_q;
  if (M.nsteps) {
    memcpy(out_i, M.step_i, (size_t)M.nsteps);
    memcpy(out_q, M.step_q, (size_t)M.nsteps);
  }
  kap_imf_model *model = (kap_imf_model *)malloc(sizeof *model);
  int next_load = 0;
  M.nbundles = 0;

  for (int e = 0; e < M.nepochs; e++) {
    imf_epoch *E = &M.epochs[e];
    while (next_load < M.nloads && M.loads[next_load].epoch < e) next_load++;
    E->active = imf_segment_active(E->segment);
    if (!E->active) continue;
    kap_imf_init(model);
    int mismatch = 0;
    for (int64_t n = 0; n < E->count; n++) {
      while (next_load < M.nloads && M.loads[next_load].epoch == e && M.loads[next_load].step == n) {
        int apply = M.loads[next_load].apply;
        if (apply >= 0) {
          kap_imf_load(model, M.applies[apply].cfg, M.applies[apply].seq);
        } else {
          kap_imf_load(model, imf_reset_value, 0);
        }
        next_load++;
      }
      int64_t g = E->first + n;
      int oi = 0;
      int oq = 0;
      unsigned result = kap_imf_step(model, M.step_i[g], M.step_q[g], &oi, &oq);
      if (((result & KAP_IMF_OUT) != 0) != (n >= IMF_LATENCY) && !mismatch) {
        message(1, "front end model %s an output at step %lld", n >= IMF_LATENCY ? "gave no" : "gave",
                (long long)n);
        mismatch = 1;
      }
      if ((result & KAP_IMF_OUT) && n >= IMF_LATENCY) {
        out_i[g - IMF_LATENCY] = (int8_t)oi;
        out_q[g - IMF_LATENCY] = (int8_t)oq;
      }
      if (result & KAP_IMF_WINDOW) {
        GROW(M.bundles, M.nbundles, M.cap_bundles, imf_bundle);
        imf_bundle *b = &M.bundles[M.nbundles++];
        b->epoch = e;
        b->segment = E->segment;
        b->t = M.step_t[g];
        kap_imf_status(model, b->word, &b->events);
        kap_imf_events_taken(model);
        b->skip_known = !imf_paused_between(E->start, b->t);
      }
    }
  }
  free(model);

  for (int b = 0; b < M.nblocks; b++) {
    for (int k = 0; k < 8; k++) {
      int64_t src = M.block_src[b] + k;
      M.blocks[b].i[k] = out_i[src];
      M.blocks[b].q[k] = out_q[src];
    }
  }
}

// The status read copy: which bundles may have been live when IMF_STAT_WINDOW was read
static int imf_window_bundle(const imf_read *r, int *found) {
  int64_t margin = imf_margin();
  int first = -1;
  int last = -1;
  for (int k = 0; k < M.nbundles; k++) {
    if (M.bundles[k].segment != r->segment) continue;
    if (first < 0) first = k;
    last = k;
  }
  *found = 0;
  int match = -2;
  for (int j = last; j >= first - 1 && first >= 0; j--) {
    if (j >= first && M.bundles[j].segment != r->segment) continue;
    int next = -1;
    for (int k = j + 1; k <= last; k++) {
      if (M.bundles[k].segment == r->segment) {
        next = k;
        break;
      }
    }
    int arrived = j < first || M.bundles[j].t <= r->t_b;
    int replaced = next >= 0 && M.bundles[next].t + margin < r->t_a;
    if (!arrived || replaced) continue;
    uint32_t window = j < first ? 0 : M.bundles[j].word[0];
    if (window == r->data) {
      match = j < first ? -1 : j;
      break;
    }
  }
  if (first < 0 && r->data == 0) match = -1;
  *found = match != -2;
  return match;
}

static const char *const imf_stat_names[IMF_STAT_WORDS] = {
    "IMF_STAT_WINDOW",        "IMF_STAT_APPLY",        "IMF_STAT_APPLY_COUNT", "IMF_STAT_N1_Z",
    "IMF_STAT_N1_PIN",        "IMF_STAT_N1_POUT",      "IMF_STAT_N2_Z",        "IMF_STAT_N2_PIN",
    "IMF_STAT_N2_POUT",       "IMF_STAT_GAIN",         "IMF_STAT_THR",         "IMF_STAT_BLANKED",
    "IMF_STAT_PULSES",        "IMF_STAT_BLANKED_TOTAL", "IMF_STAT_PULSES_TOTAL", "IMF_STAT_FLAGS"};

static void imf_check_status(const int *set) {
  int unchecked = 0;
  int *copy = (int *)malloc(sizeof(int) * (size_t)(M.nimf_reads ? M.nimf_reads : 1));
  for (int k = 0; k < M.nimf_reads; k++) {
    const imf_read *r = &M.imf_reads[k];
    copy[k] = -2;
    if (r->addr != REG_IMF_STAT_WINDOW) continue;
    int found;
    int bundle = imf_window_bundle(r, &found);
    if (!found) {
      message(1, "IMF_STAT_WINDOW read at %lld ps got %u, a window count that no bundle of the "
              "model could have left in the live status", (long long)r->t_a, r->data);
      continue;
    }
    copy[k] = bundle;
  }

  for (int k = 0; k < M.nimf_reads; k++) {
    const imf_read *r = &M.imf_reads[k];
    if (r->addr == REG_IMF_APPLY_STATUS || r->addr == REG_IMF_STAT_WINDOW) continue;
    int word = (int)((r->addr - REG_IMF_STAT_WINDOW) / 4);
    uint32_t want = 0;
    uint32_t mask = 0xFFFFFFFFu;
    if (set[k] >= 0) {
      int bundle = copy[set[k]];
      if (bundle == -2) {
        unchecked++;
        continue;
      }
      if (bundle >= 0) {
        want = M.bundles[bundle].word[word];
        if (word == 1 && !M.bundles[bundle].skip_known) mask = 0xFFFF00FFu;
      }
    }
    if ((r->data ^ want) & mask) {
      message(1, "%s read at %lld ps got 0x%08x, expected 0x%08x (copy of window %u)",
              imf_stat_names[word], (long long)r->t_a, r->data, want,
              set[k] >= 0 && copy[set[k]] >= 0 ? M.bundles[copy[set[k]]].word[0] : 0);
    }
  }
  if (unchecked) message(0, "%d IMF status reads followed an unexplained window count", unchecked);
  free(copy);
}

// IMF_APPLY_STATUS: the number of the last apply, and BUSY where the ports tell it
static void imf_check_apply_status(void) {
  int64_t margin = imf_margin();
  for (int k = 0; k < M.nimf_reads; k++) {
    const imf_read *r = &M.imf_reads[k];
    if (r->addr != REG_IMF_APPLY_STATUS) continue;
    int last = -1;
    int racing = 0;
    for (int a = 0; a < M.napplies; a++) {
      if (M.applies[a].segment != r->segment) continue;
      if (M.applies[a].t_a < r->t_a && M.applies[a].t_b + M.period < r->t_a) last = a;
      else if (M.applies[a].t_a <= r->t_b) racing = 1;
    }
    if (racing) continue;
    uint32_t want = last >= 0 ? M.applies[last].seq : 0;
    uint32_t mask = 0xFu;
    if (last >= 0) {
      int64_t loaded_at = -1;
      int steps_after = 0;
      for (int e = 0; e < M.nepochs; e++) {
        const imf_epoch *E = &M.epochs[e];
        if (E->segment != r->segment) continue;
        if (steps_before(E, r->t_b) > steps_before(E, M.applies[last].t_a)) steps_after = 1;
      }
      for (int l = 0; l < M.nloads && loaded_at < 0; l++) {
        const imf_load *x = &M.loads[l];
        if (x->apply != last || !x->learned) continue;
        loaded_at = step_time(&M.epochs[x->epoch], x->step);
      }
      int reset_since = 0;
      for (int e = 0; e < M.nepochs; e++) {
        if (M.epochs[e].segment == r->segment && loaded_at >= 0 && M.epochs[e].start > loaded_at &&
            M.epochs[e].start <= r->t_b) {
          reset_since = 1;
        }
      }
      if (!steps_after) {
        // A load happens only at a step
        want |= 0x10u;
        mask |= 0x10u;
      } else if (loaded_at >= 0 && r->t_b < loaded_at) {
        want |= 0x10u;
        mask |= 0x10u;
      } else if (loaded_at >= 0 && r->t_a > loaded_at + margin && !reset_since) {
        mask |= 0x10u;
      }
    }
    mask |= 0xFFFFFFE0u;
    if ((r->data ^ want) & mask) {
      message(1, "IMF_APPLY_STATUS read at %lld ps got 0x%08x, expected 0x%08x (mask 0x%08x)",
              (long long)r->t_a, r->data, want, mask);
    }
  }
}

// Applies and IMF status reads of the AXI log, in acceptance order
static void imf_collect(const axi_event *sorted, int count) {
  uint32_t regs[IMF_CFG_WORDS];
  uint8_t seq = 0;
  int current_segment = 0;
  memcpy(regs, imf_reset_value, sizeof regs);
  M.napplies = 0;
  M.nimf_reads = 0;
  for (int k = 0; k < count; k++) {
    const axi_event *e = &sorted[k];
    if (e->segment != current_segment) {
      memcpy(regs, imf_reset_value, sizeof regs);
      seq = 0;
      current_segment = e->segment;
    }
    if (e->resp < 0 || in_reset(e->t_a)) continue;
    if (e->is_write) {
      if (kap_m_write_expect(e->addr, e->data, e->strb) != KAP_OKAY) continue;
      if (e->addr >= REG_IMF_CTRL && e->addr <= REG_IMF_GAIN) {
        regs[(e->addr - REG_IMF_CTRL) / 4] = e->data & rw_mask(e->addr);
      } else if (e->addr == REG_IMF_APPLY) {
        seq = (uint8_t)((seq + 1) & 0xFu);
        GROW(M.applies, M.napplies, M.cap_applies, imf_applied);
        imf_applied *a = &M.applies[M.napplies++];
        a->segment = e->segment;
        a->seq = seq;
        memcpy(a->cfg, regs, sizeof a->cfg);
        a->t_a = e->t_a;
        a->t_b = e->t_b;
      }
      continue;
    }
    if (e->resp != KAP_OKAY) continue;
    if (e->addr == REG_IMF_APPLY_STATUS ||
        (e->addr >= REG_IMF_STAT_WINDOW && e->addr <= REG_IMF_STAT_LAST)) {
      GROW(M.imf_reads, M.nimf_reads, M.cap_imf_reads, imf_read);
      imf_read *x = &M.imf_reads[M.nimf_reads++];
      x->t_a = e->t_a;
      x->t_b = e->t_b;
      x->addr = e->addr;
      x->data = e->data;
      x->segment = e->segment;
    }
  }
}

// Loads as the status reads report them or as estimated, and the front end run with them
static int *imf_run(const axi_event *sorted, int count) {
  imf_collect(sorted, count);
  M.nloads = 0;
  M.imf_unreported = 0;
  int *set = imf_read_set();
  imf_learn(set);
  imf_estimate();
  imf_replay();
  return set;
}

static void imf_check(const axi_event *sorted, int count) {
  int *set = imf_run(sorted, count);
  imf_check_status(set);
  imf_check_apply_status();
  free(set);
}

// The AXI log in acceptance order, each access with its segment
static axi_event *sorted_axi(void) {
  axi_event *sorted = (axi_event *)malloc(sizeof(axi_event) * (size_t)(M.naxi ? M.naxi : 1));
  memcpy(sorted, M.axi, sizeof(axi_event) * (size_t)M.naxi);
  qsort(sorted, (size_t)M.naxi, sizeof(axi_event), compare_axi);
  for (int k = 0; k < M.naxi; k++) sorted[k].segment = segment_of(sorted[k].t_a);
  return sorted;
}

// The front end's output for input samples logged elsewhere, each named by the time it
// was taken, with the loads known so far. The run is quiet because kap_m_check reports
// what it finds at the end of the test. Returns the number of samples not logged here.
int kap_m_front_end(const int64_t *t, int8_t *i, int8_t *q, uint64_t count) {
  if (!count) return 0;
  axi_event *sorted = sorted_axi();
  M.quiet = 1;
  free(imf_run(sorted, M.naxi));
  M.quiet = 0;
  free(sorted);

  int64_t lo = 0;
  int64_t hi = M.nsteps;
  while (lo < hi) {
    int64_t mid = (lo + hi) / 2;
    if (M.step_t[mid] < t[0]) {
      lo = mid + 1;
    } else {
      hi = mid;
    }
  }
  int missing = 0;
  int64_t g = lo;
  for (uint64_t k = 0; k < count; k++) {
    while (g < M.nsteps && M.step_t[g] < t[k]) g++;
    if (g >= M.nsteps || M.step_t[g] != t[k]) {
      missing++;
      continue;
    }
    i[k] = M.out_i[g];
    q[k] = M.out_q[g];
  }
  return missing;
}

// Interrupt expectations at IRQ_STATUS reads
typedef struct {
  int64_t from;
  int64_t to;
} interval;

static void check_irq_read(const axi_event *r, const axi_event *sorted, int count) {
  uint32_t certain = 0;
  uint32_t maybe = 0;
  int segment = r->segment;
  int64_t last_clear[IRQ_BITS];
  int64_t last_clear_start[IRQ_BITS];

  for (int bit = 0; bit < IRQ_BITS; bit++) {
    last_clear[bit] = M.seg[segment].start;
    last_clear_start[bit] = M.seg[segment].start;
  }
  for (int k = 0; k < count; k++) {
    const axi_event *w = &sorted[k];
    if (!w->is_write || w->addr != REG_IRQ_STATUS || w->segment != segment) continue;
    if (w->t_a > r->t_b || w->resp != KAP_OKAY) continue;
    for (int bit = 0; bit < IRQ_BITS; bit++) {
      if (w->data & (1u << bit)) {
        last_clear[bit] = w->t_b;
        last_clear_start[bit] = w->t_a;
      }
    }
  }

  // An event somewhere in [from, to]; the read samples somewhere in [t_a, t_b]
#define EVENT(bit, t_from, t_to)                                                     \
  do {                                                                               \
    int64_t f_ = (t_from), t_ = (t_to);                                              \
    if (f_ > last_clear[bit] && t_ < r->t_a) {                                       \
      certain |= 1u << (bit);                                                        \
    } else if (f_ <= r->t_b && t_ >= last_clear_start[bit]) {                        \
      maybe |= 1u << (bit);                                                          \
    }                                                                                \
  } while (0)

  for (int b = M.seg[segment].first_block; b < M.seg[segment].end_block; b++) {
    if (M.blocks[b].gap) EVENT(IRQ_SAMPLE_OVERFLOW, M.blocks[b].fed_time, M.blocks[b].fed_time + M.latency);
  }
  for (int k = 0; k < M.nlate; k++) {
    const kap_block *b = &M.blocks[M.late_blocks[k]];
    if (b->segment == segment) EVENT(IRQ_START_LATE, b->fed_time, b->fed_time + M.latency);
  }
  for (int k = 0; k < M.nlost; k++) {
    if (M.lost[k].segment == segment) EVENT(IRQ_MEAS_DROP, M.lost[k].t_from, M.lost[k].t_to);
  }
  for (int k = 0; k < M.narms; k++) {
    const latch_arm *a = &M.arms[k];
    if (a->segment != segment) continue;
    if (a->outcome == LATCH_CAPTURED) {
      const kap_block *b = &M.blocks[a->block];
      EVENT(IRQ_LATCH_DONE, b->fed_time, b->fed_time + M.latency);
    } else if (a->outcome == LATCH_LATE) {
      EVENT(IRQ_LATCH_LATE, M.blocks[a->lo].fed_time, M.blocks[a->hi].fed_time + M.latency);
    } else if (a->outcome == LATCH_REPLACED) {
      EVENT(IRQ_LATCH_DONE, a->t_a, INT64_MAX / 2);
      EVENT(IRQ_LATCH_LATE, a->t_a, INT64_MAX / 2);
    }
  }
  for (int k = 0; k < M.nbundles; k++) {
    const imf_bundle *b = &M.bundles[k];
    if (b->segment != segment || !b->events) continue;
    // A bundle that may have been skipped hands its events to a later one
    int64_t to = b->skip_known ? b->t + imf_margin() : INT64_MAX / 2;
    if (b->events & 0x3u) EVENT(IRQ_IMF_ENGAGE, b->t, to);
    if (b->events & 0xCu) EVENT(IRQ_IMF_RELEASE, b->t, to);
    if (b->events & 0x10u) EVENT(IRQ_IMF_BLANK_LIMIT, b->t, to);
  }
#undef EVENT

  uint32_t mask = ((1u << IRQ_BITS) - 1u) & ~(1u << IRQ_LOCK_CHANGE) & ~maybe;
  mask |= 0xFFFFFFFFu << IRQ_BITS;
  if ((r->data ^ certain) & mask) {
    message(1, "IRQ_STATUS read at %lld ps got 0x%04x, expected 0x%04x (bits 0x%04x unchecked)",
            (long long)r->t_a, r->data, certain, ~mask & ((1u << IRQ_BITS) - 1u));
  }
}

static uint32_t arms_before_full(int segment, int64_t t) {
  uint32_t n = 0;
  for (int k = 0; k < M.narms; k++) {
    if (M.arms[k].segment == segment && M.arms[k].t_a < t) n++;
  }
  return n;
}

static uint8_t arms_before(int segment, int64_t t) { return (uint8_t)arms_before_full(segment, t); }

static void check_latch_status(const axi_event *r) {
  int segment = r->segment;
  const latch_arm *last = NULL;
  for (int k = 0; k < M.narms; k++) {
    if (M.arms[k].segment == segment && M.arms[k].t_b < r->t_a) last = &M.arms[k];
  }
  uint32_t want = arms_before(segment, r->t_a);
  uint32_t mask = 0x7FFu;
  if (last) {
    int64_t first_at = -1, last_at = -1;
    if (last->outcome == LATCH_CAPTURED) first_at = last_at = M.blocks[last->block].fed_time;
    if (last->outcome == LATCH_LATE) {
      first_at = M.blocks[last->lo].fed_time;
      last_at = M.blocks[last->hi].fed_time;
    }
    if (last->outcome == LATCH_PENDING || (first_at >= 0 && first_at > r->t_b)) {
      want |= 0x100u;
    } else if (last_at >= 0 && last_at + M.latency < r->t_a) {
      want |= last->outcome == LATCH_CAPTURED ? 0x200u : 0x400u;
    } else {
      mask = 0xFFu;
    }
  }
  if ((r->data ^ want) & mask) {
    message(1, "LATCH_STATUS read at %lld ps got 0x%03x, expected 0x%03x", (long long)r->t_a,
            r->data, want);
  }
}

// Global registers as they stand after the slots of blocks before position p
static uint64_t count_at(int segment, int p) {
  return p > M.seg[segment].first_block ? (M.blocks[p - 1].tag + 8) & KAP_MASK48 : 0;
}

static uint32_t era_at_position(int segment, int p) {
  return p > M.seg[segment].first_block ? M.blocks[p - 1].era : 0;
}

static uint32_t drops_at(int segment, int p) {
  uint32_t n = 0;
  for (int k = 0; k < M.ndrops; k++) {
    if (M.drops[k].segment == segment && M.drops[k].carrier >= 0 && M.drops[k].carrier < p &&
        n < 0xFFFFFFFFu) {
      n++;
    }
  }
  return n;
}

// The register may show the state after any position in [lo, hi]
static void check_global_read(const axi_event *r, int lo, int hi, uint32_t *count_hi_set,
                              int *count_hi_n) {
  int segment = r->segment;
  int match = 0;
  uint32_t want = 0;

  switch (r->addr) {
    case REG_STATUS:
      for (int p = lo; p <= hi && !match; p++) {
        want = era_at_position(segment, p);
        match = r->data == want;
      }
      break;
    case REG_SAMPLE_COUNT_LO:
      *count_hi_n = 0;
      for (int p = lo; p <= hi; p++) {
        uint64_t count = count_at(segment, p);
        if (r->data == (uint32_t)count) {
          match = 1;
          if (*count_hi_n < 64) count_hi_set[(*count_hi_n)++] = (uint32_t)(count >> 32);
        }
        want = (uint32_t)count;
      }
      if (!match) *count_hi_n = -1;
      break;
    case REG_SAMPLE_COUNT_HI:
      if (*count_hi_n < 0) return;
      for (int k = 0; k < *count_hi_n && !match; k++) match = r->data == count_hi_set[k];
      want = *count_hi_n ? count_hi_set[0] : 0;
      break;
    case REG_SAMPLE_DROPS: {
      uint32_t low = drops_at(segment, lo);
      uint32_t high = drops_at(segment, hi);
      // Blocks dropped since the last carrier may already be counted
      for (int k = 0; k < M.ndrops; k++) {
        if (M.drops[k].segment == segment && M.drops[k].t < r->t_b && M.drops[k].carrier == -1) high++;
      }
      match = r->data >= low && r->data <= high;
      want = low;
      break;
    }
    default:
      return;
  }
  if (!match) {
    message(1, "read of 0x%04x at %lld ps got 0x%08x, expected 0x%08x", r->addr, (long long)r->t_a,
            r->data, want);
  }
}

int kap_m_check(void) {
  // Segments of the stream
  for (int k = 0; k < M.nrec; k++) M.rec[k].segment = segment_of(M.rec[k].t);
  for (int k = 0; k < M.nlost; k++) M.lost[k].segment = segment_of(M.lost[k].t_from);
  free(M.expected);
  free(M.expected_valid);
  M.expected = (uint64_t(*)[8])calloc((size_t)(M.nrec ? M.nrec : 1), sizeof(uint64_t[8]));
  M.expected_valid = (uint8_t *)calloc((size_t)(M.nrec ? M.nrec : 1), 1);
  M.dumps_expected = 0;
  M.nlate = 0;
  M.narms = 0;

  axi_event *sorted = sorted_axi();

  // Register semantics in acceptance order
  uint32_t staging[(REG_COMMIT - REG_STG_FIRST) / 4];
  uint32_t irq_enable = 0;
  uint32_t latch_lo = 0, latch_hi = 0;
  int current_segment = 0;
  uint32_t count_hi_set[64];
  int count_hi_n = -1;
  uint32_t imf_regs[IMF_CFG_WORDS];
  memset(staging, 0, sizeof staging);
  memcpy(imf_regs, imf_reset_value, sizeof imf_regs);

  chan_event **events = (chan_event **)calloc((size_t)M.nseg * 64, sizeof(chan_event *));
  int *event_count = (int *)calloc((size_t)M.nseg * 64, sizeof(int));
  int *event_cap = (int *)calloc((size_t)M.nseg * 64, sizeof(int));
  int unchecked_reads = 0;

  for (int k = 0; k < M.naxi; k++) {
    axi_event *e = &sorted[k];
    int segment = e->segment;
    if (segment != current_segment) {
      memset(staging, 0, sizeof staging);
      irq_enable = 0;
      latch_lo = latch_hi = 0;
      count_hi_n = -1;
      memcpy(imf_regs, imf_reset_value, sizeof imf_regs);
      current_segment = segment;
    }
    if (e->resp < 0 || in_reset(e->t_a)) continue;
    int cls = reg_class(e->addr, M.channels);
    if (cls == REG_ACQ) continue;

    if (e->is_write) {
      int want = ((e->strb & 0xFu) != 0xFu || cls == REG_UNMAPPED) ? KAP_SLVERR : KAP_OKAY;
      if (want == KAP_OKAY && !imf_value_ok(e->addr, e->data)) want = KAP_SLVERR;
      if (want == KAP_SLVERR || e->addr != REG_COMMIT) {
        if (e->resp != want) {
          message(1, "write of 0x%08x to 0x%04x (strobe 0x%x) at %lld ps got %s, expected %s",
                  e->data, e->addr, e->strb, (long long)e->t_a, e->resp ? "SLVERR" : "OKAY",
                  want ? "SLVERR" : "OKAY");
        }
        if (want == KAP_SLVERR) continue;
      }
      if (e->addr >= REG_STG_FIRST && e->addr < REG_COMMIT) {
        staging[(e->addr - REG_STG_FIRST) / 4] = e->data & rw_mask(e->addr);
      } else if (e->addr >= REG_IMF_CTRL && e->addr <= REG_IMF_GAIN) {
        imf_regs[(e->addr - REG_IMF_CTRL) / 4] = e->data & rw_mask(e->addr);
      } else if (e->addr == REG_IRQ_ENABLE) {
        irq_enable = e->data & rw_mask(e->addr);
      } else if (e->addr == REG_LATCH_T_LO) {
        latch_lo = e->data;
      } else if (e->addr == REG_LATCH_T_HI) {
        latch_hi = e->data & 0xFFFFu;
      } else if (e->addr == REG_LATCH_ARM) {
        GROW(M.arms, M.narms, M.cap_arms, latch_arm);
        latch_arm *a = &M.arms[M.narms++];
        memset(a, 0, sizeof *a);
        a->segment = segment;
        a->t_a = e->t_a;
        a->t_b = e->t_b;
        a->t_l = ((uint64_t)latch_hi << 32) | latch_lo;
        a->index = arms_before_full(segment, e->t_a + 1);
        a->seq = (uint8_t)a->index;
      } else if (e->addr == REG_COMMIT) {
        kap_commit commit;
        int ch;
        const char *reason;
        int limit = commit_limits(staging, e->data, &commit, &ch, &reason);
        if (limit == KAP_SLVERR) {
          if (e->resp != KAP_SLVERR) {
            message(1, "COMMIT 0x%04x at %lld ps was accepted but must be refused: %s", e->data,
                    (long long)e->t_a, reason);
          }
          continue;
        }
        int slot = segment * 64 + ch;
        GROW(events[slot], event_count[slot], event_cap[slot], chan_event);
        chan_event *ce = &events[slot][event_count[slot]++];
        memset(ce, 0, sizeof *ce);
        ce->type = CE_DECIDE;
        ce->commit = commit;
        ce->resp = e->resp;
        ce->axi = e->order;
        ce->lo = first_block_maybe_after(segment, e->t_a);
        ce->hi = first_block_fed_after(segment, e->t_b);
      }
      continue;
    }

    // Reads
    uint32_t want = 0;
    int known = 1;
    int want_resp = cls == REG_UNMAPPED ? KAP_SLVERR : KAP_OKAY;
    if (e->resp != want_resp) {
      message(1, "read of 0x%04x at %lld ps got %s, expected %s", e->addr, (long long)e->t_a,
              e->resp ? "SLVERR" : "OKAY", want_resp ? "SLVERR" : "OKAY");
    }
    if (cls == REG_UNMAPPED || cls == REG_WO) {
      want = 0;
    } else if (e->addr >= REG_STG_FIRST && e->addr < REG_COMMIT) {
      want = staging[(e->addr - REG_STG_FIRST) / 4];
    } else if (e->addr >= REG_IMF_CTRL && e->addr <= REG_IMF_GAIN) {
      want = imf_regs[(e->addr - REG_IMF_CTRL) / 4];
    } else if (e->addr == REG_IMF_APPLY_STATUS ||
               (e->addr >= REG_IMF_STAT_WINDOW && e->addr <= REG_IMF_STAT_LAST)) {
      continue;
    } else if (e->addr == REG_ID) {
      want = KAP_ID_VALUE;
    } else if (e->addr == REG_BUILD) {
      want = (uint32_t)(M.has_glonass ? 1 : 0) | ((uint32_t)(M.has_fine ? 1 : 0) << 1) |
             ((uint32_t)M.channels << 8) | (KAP_VERSION << 16);
    } else if (e->addr == REG_IRQ_ENABLE) {
      want = irq_enable;
    } else if (e->addr == REG_LATCH_T_LO) {
      want = latch_lo;
    } else if (e->addr == REG_LATCH_T_HI) {
      want = latch_hi;
    } else if (e->addr == REG_DUMP_DROPS) {
      want = 0;
    } else if (e->addr == REG_MEAS_DROPS) {
      // A read while declared drops may be happening is not compared
      int uncertain = 0;
      for (int l = 0; l < M.nlost; l++) {
        if (M.lost[l].segment != segment) continue;
        if (M.lost[l].t_to < e->t_a) {
          want++;
        } else if (M.lost[l].t_from <= e->t_b) {
          uncertain = 1;
        }
      }
      if (uncertain) continue;
    } else {
      known = 0;
    }

    // A write to the same register accepted in the same cycle is not yet seen; one
    // accepted before the read but answered after it may or may not be
    int racing = 0;
    for (int w = 0; w < M.naxi && known; w++) {
      const axi_event *x = &M.axi[w];
      if (x->is_write && x->addr == e->addr && x->t_a < e->t_a && x->t_b + M.period >= e->t_a) racing = 1;
    }
    if (known && !racing && e->data != want) {
      message(1, "read of 0x%04x at %lld ps got 0x%08x, expected 0x%08x", e->addr,
              (long long)e->t_a, e->data, want);
    }
    if (known) continue;

    int lo = first_block_maybe_after(segment, e->t_a);
    int hi = first_block_fed_after(segment, e->t_b);
    if (e->addr >= REG_CH_STATUS && e->addr < REG_LATCH_RES) {
      if (overlaps_write(e, REG_COMMIT, REG_COMMIT)) {
        unchecked_reads++;
        continue;
      }
      int ch = (int)((e->addr - REG_CH_STATUS) / 4);
      int slot = segment * 64 + ch;
      GROW(events[slot], event_count[slot], event_cap[slot], chan_event);
      chan_event *ce = &events[slot][event_count[slot]++];
      memset(ce, 0, sizeof *ce);
      ce->type = CE_STATUS;
      ce->data = e->data;
      ce->axi = e->order;
      ce->lo = lo;
      ce->hi = hi;
      continue;
    }
    if (e->addr >= REG_LATCH_RES && e->addr < REG_ACQ_FIRST) {
      if (overlaps_write(e, REG_LATCH_ARM, REG_COMMIT)) {
        unchecked_reads++;
        continue;
      }
      int ch = (int)((e->addr - REG_LATCH_RES) / 32);
      int slot = segment * 64 + ch;
      GROW(events[slot], event_count[slot], event_cap[slot], chan_event);
      chan_event *ce = &events[slot][event_count[slot]++];
      memset(ce, 0, sizeof *ce);
      ce->type = CE_LATCH;
      ce->data = e->data;
      ce->word = (int)(((e->addr - REG_LATCH_RES) % 32) / 4);
      ce->latch_arm_now = arms_before_full(segment, e->t_a);
      ce->axi = e->order;
      ce->lo = lo;
      ce->hi = hi;
      continue;
    }
    check_global_read(e, lo, hi, count_hi_set, &count_hi_n);
  }

  // The front end's output replaces the packed input before the channels see it
  imf_check(sorted, M.naxi);

  resolve_latches(sorted, M.naxi);

  // Records go to their channel in arrival order
  for (int k = 0; k < M.nrec; k++) {
    const dut_record *r = &M.rec[k];
    if ((r->beat[0] >> 56) != 0x01 || r->ch >= M.channels) {
      message(1, "record %d: type 0x%02x channel %d", k, (unsigned)(r->beat[0] >> 56), r->ch);
    }
  }

  for (int segment = 0; segment < M.nseg; segment++) {
    for (int ch = 0; ch < M.channels; ch++) {
      int slot = segment * 64 + ch;
      chan_search S;
      memset(&S, 0, sizeof S);
      S.ch = ch;
      S.segment = segment;
      S.first = M.seg[segment].first_block;
      S.end = M.seg[segment].end_block;
      S.ev = events[slot];
      S.nev = event_count[slot];
      S.truncate_time = segment + 1 < M.nseg ? M.seg[segment].end - LOOP_DRAIN_PS : INT64_MAX;
      S.rec_index = (int *)malloc(sizeof(int) * (size_t)(M.nrec ? M.nrec : 1));
      for (int k = 0; k < M.nrec; k++) {
        if (M.rec[k].segment == segment && M.rec[k].ch == ch) S.rec_index[S.nrec++] = k;
      }
      if (S.nev == 0 && S.nrec == 0) {
        free(S.rec_index);
        continue;
      }
      S.path = (int *)calloc((size_t)(S.nev + 1), sizeof(int));
      S.best_path = (int *)calloc((size_t)(S.nev + 1), sizeof(int));

      kap_chan start;
      kap_chan_reset(&start);
      int failed = dfs(&S, 0, &start, S.first);
      if (failed) {
        message(1, "segment %d %s", segment, S.have_best ? S.best_msg : S.msg);
        replay(&S, S.have_best ? S.best_path : S.path);
      } else {
        replay(&S, S.path);
      }
      free(S.path);
      free(S.best_path);
      free(S.rec_index);
    }
  }

  // Interrupts and latch status need the start-late events of every channel
  for (int k = 0; k < M.naxi; k++) {
    const axi_event *e = &sorted[k];
    if (e->is_write || e->resp != KAP_OKAY || in_reset(e->t_a)) continue;
    if (e->addr != REG_IRQ_STATUS && e->addr != REG_LATCH_STATUS) continue;
    if (e->addr == REG_IRQ_STATUS) {
      check_irq_read(e, sorted, M.naxi);
    } else {
      check_latch_status(e);
    }
  }

  for (int k = 0; k < M.nrec; k++) {
    if (!M.expected_valid[k] && M.rec[k].ch < M.channels) {
      message(1, "record %d (channel %d, epoch at sample 0x%llx) has no dump in the model", k,
              M.rec[k].ch, (unsigned long long)(M.rec[k].beat[1] & KAP_MASK48));
    }
  }
  if (unchecked_reads) {
    message(0, "%d reads of channel registers overlapped a commit or latch arm and were not compared",
            unchecked_reads);
  }
  if (M.imf_unreported) {
    message(0, "%s (%d such loads)", M.imf_unreported_text, M.imf_unreported);
  }
  if (M.dropped_messages) message(0, "%d further messages not kept", M.dropped_messages);

  for (int k = 0; k < M.nseg * 64; k++) free(events[k]);
  free(events);
  free(event_count);
  free(event_cap);
  free(sorted);
  return M.errors;
}
