// Tracking arithmetic of one channel over one block, commit decisions and records

#include <string.h>

#include "kap_model.h"

// Record bits left out of the comparison: none, the loop model fills every field
const uint64_t kap_loop_field_mask[8] = {0, 0, 0, 0, 0, 0, 0, 0};

int32_t kap_sat24(int64_t value) {
  if (value > KAP_SUM_MAX) return KAP_SUM_MAX;
  if (value < KAP_SUM_MIN) return KAP_SUM_MIN;
  return (int32_t)value;
}

// Signed 32 x unsigned 32 product, exact, shifted arithmetically by 32
uint32_t kap_derived_inc(uint32_t rate, uint32_t dopp, uint32_t ratio, int64_t *exact) {
  int64_t product = (int64_t)(int32_t)dopp * (int64_t)ratio;
  uint64_t high = (uint64_t)product >> 32;
  if (product < 0) high |= 0xFFFFFFFF00000000ull;
  int64_t shifted = (int64_t)high;
  int64_t sum = (int64_t)rate + shifted;
  if (exact) *exact = sum;
  return (uint32_t)sum;
}

// Code phase at T_start: phase(T_s) + (T_start - T_s) x inc, chip taken modulo L
uint64_t kap_handoff_phase(uint32_t chip, uint32_t frac, uint64_t t_s, uint64_t t_start,
                           uint32_t inc, int length) {
  unsigned __int128 sum = ((unsigned __int128)chip << 32) | frac;
  sum += (unsigned __int128)(t_start - t_s) * inc;
  uint64_t fraction = (uint64_t)(sum & 0xFFFFFFFFu);
  uint64_t whole = (uint64_t)((sum >> 32) % (unsigned __int128)length);
  return (whole << 32) | fraction;
}

// First epoch at or after sample 'after' of a channel started at t_start, no gaps
uint64_t kap_next_epoch(uint64_t t_start, uint32_t chip, uint32_t frac, uint32_t inc,
                        int length, uint64_t after) {
  uint64_t span = (uint64_t)length << 32;
  uint64_t phase = ((uint64_t)chip << 32) | frac;
  uint64_t first = t_start + (span - phase + inc - 1) / inc;
  uint64_t epoch = first;
  uint64_t residue = (phase + (first - t_start) * (unsigned __int128)inc) - span;
  while (epoch < after) {
    uint64_t step = (span - residue + inc - 1) / inc;
    residue = residue + step * inc - span;
    epoch += step;
  }
  return epoch;
}

void kap_dump_pack(const kap_dump *d, uint64_t beat[8]) {
  beat[0] = (1ull << 56) | ((uint64_t)(d->ch & 0x3F) << 50) | ((uint64_t)(d->first & 1) << 49) |
            ((uint64_t)(d->partial & 1) << 48) | ((uint64_t)(d->loss & 1) << 47) |
            ((uint64_t)(d->stop & 1) << 46) | ((uint64_t)d->gen << 32) |
            ((uint64_t)d->seq << 24) | ((uint64_t)d->run << 16) | d->epochs;
  beat[1] = (d->epoch_sample & KAP_MASK48) | (((d->theta >> 32) & 0xFFFFull) << 48);
  beat[2] = (d->theta & 0xFFFFFFFFull) | ((uint64_t)d->carr_word << 32);
  beat[3] = d->code_inc;
  beat[0] |= kap_loop_beat0(&d->loop_out);
  beat[3] |= kap_loop_beat3(&d->loop_out);
  for (int k = 0; k < 4; k++) {
    beat[4 + k] = ((uint64_t)(uint32_t)d->sum[2 * k] & 0xFFFFFFull) |
                  (((uint64_t)(uint32_t)d->sum[2 * k + 1] & 0xFFFFFFull) << 24);
  }
}

static int32_t sext24(uint64_t value) {
  int32_t v = (int32_t)(value & 0xFFFFFFu);
  return v >= (1 << 23) ? v - (1 << 24) : v;
}

void kap_dump_unpack(const uint64_t beat[8], kap_dump *d) {
  memset(d, 0, sizeof *d);
  d->ch = (beat[0] >> 50) & 0x3F;
  d->first = (beat[0] >> 49) & 1;
  d->partial = (beat[0] >> 48) & 1;
  d->loss = (beat[0] >> 47) & 1;
  d->stop = (beat[0] >> 46) & 1;
  d->gen = (beat[0] >> 32) & 0xFF;
  d->seq = (beat[0] >> 24) & 0xFF;
  d->run = (beat[0] >> 16) & 0xFF;
  d->epochs = beat[0] & 0xFFFF;
  d->epoch_sample = beat[1] & KAP_MASK48;
  d->theta = ((beat[1] >> 48) << 32) | (beat[2] & 0xFFFFFFFFull);
  d->carr_word = (uint32_t)(beat[2] >> 32);
  d->code_inc = (uint32_t)beat[3];
  for (int k = 0; k < 4; k++) {
    d->sum[2 * k] = sext24(beat[4 + k]);
    d->sum[2 * k + 1] = sext24(beat[4 + k] >> 24);
  }
  kap_loop_unpack(beat, &d->loop_out);
}

void kap_chan_reset(kap_chan *chan) { memset(chan, 0, sizeof *chan); }

static int commit_equal(const kap_commit *a, const kap_commit *b) {
  return a->kind == b->kind && a->seq == b->seq && a->era == b->era && a->jump == b->jump &&
         a->code == b->code && a->carr_word == b->carr_word && a->code_inc == b->code_inc &&
         a->phase == b->phase && a->t_start == b->t_start && a->loop == b->loop;
}

static int entry_equal(const kap_latch_entry *a, const kap_latch_entry *b) {
  return a->arm == b->arm && a->seq == b->seq && a->valid == b->valid && a->idle == b->idle &&
         a->pending == b->pending && a->loss == b->loss && a->waiting == b->waiting &&
         a->gen == b->gen && a->epochs == b->epochs && a->chip == b->chip &&
         a->frac == b->frac && a->cycles == b->cycles && a->theta_frac == b->theta_frac;
}

int kap_chan_equal(const kap_chan *a, const kap_chan *b) {
  if (a->active != b->active || a->pending != b->pending || a->has_entry != b->has_entry) return 0;
  if (a->dumps != b->dumps || a->start_lates != b->start_lates) return 0;
  if (a->loss != b->loss || a->gen != b->gen || a->run != b->run) return 0;
  if (a->seq_landed != b->seq_landed || a->seq_issued != b->seq_issued) return 0;
  if (a->pending && !commit_equal(&a->pend, &b->pend)) return 0;
  if (a->has_entry && !entry_equal(&a->entry, &b->entry)) return 0;
  if (!kap_loop_equal(&a->loop_proc, &b->loop_proc)) return 0;
  if (!a->active) return 1;
  if (a->code != b->code || a->carr_word != b->carr_word || a->code_inc != b->code_inc) return 0;
  if (a->loop != b->loop || a->theta != b->theta || a->phase != b->phase) return 0;
  if (a->first != b->first || a->partial != b->partial || a->epochs != b->epochs) return 0;
  return memcmp(a->acc, b->acc, sizeof a->acc) == 0;
}

static int is_start(int kind) { return kind == KAP_M_START || kind == KAP_M_START_HO; }

// Merge table; returns the B response and updates the pending entry
int kap_decide(kap_chan *chan, const kap_commit *commit, uint8_t current_era) {
  int kind = commit->kind;
  int pend_kind = chan->pending ? chan->pend.kind : -1;
  int accept = 0;

  if (kind == KAP_M_START_HO && commit->era != current_era) return KAP_SLVERR;

  if (kind == KAP_M_STOP) {
    if (pend_kind == KAP_M_STOP) return KAP_OKAY;
    if (pend_kind < 0 && !chan->active) return KAP_OKAY;
    if (is_start(pend_kind)) {
      chan->pending = 0;
      return KAP_OKAY;
    }
    accept = 1;
  } else if (is_start(kind)) {
    if (pend_kind < 0) {
      accept = !chan->active;
    } else {
      accept = is_start(pend_kind);
    }
  } else {
    if (pend_kind < 0) {
      accept = chan->active;
    } else {
      accept = pend_kind == KAP_M_RECONF || pend_kind == KAP_M_RETUNE;
    }
  }
  if (!accept) return KAP_SLVERR;

  chan->seq_issued++;
  chan->pend = *commit;
  chan->pend.seq = chan->seq_issued;
  chan->pend.era = current_era;
  chan->pending = 1;
  return KAP_OKAY;
}

static void capture(kap_chan *chan, const kap_block *block) {
  kap_latch_entry *e = &chan->entry;
  memset(e, 0, sizeof *e);
  e->arm = block->latch_arm;
  e->seq = block->latch_seq;
  e->idle = !chan->active;
  e->pending = (uint8_t)chan->pending;
  e->loss = chan->loss;
  e->waiting = chan->pending && is_start(chan->pend.kind);
  e->valid = chan->active && !chan->pending && !chan->loss;
  e->gen = chan->gen;
  if (chan->active) {
    e->epochs = chan->epochs;
    e->chip = (uint16_t)(chan->phase >> 32);
    e->frac = (uint32_t)chan->phase;
    e->cycles = (uint16_t)(chan->theta >> 32);
    e->theta_frac = (uint32_t)chan->theta;
  }
  chan->has_entry = 1;
}

static void land_start(kap_chan *chan) {
  const kap_commit *c = &chan->pend;
  chan->active = 1;
  chan->code = c->code;
  chan->carr_word = c->carr_word;
  chan->code_inc = c->code_inc;
  chan->loop = c->loop;
  chan->theta = 0;
  chan->phase = c->phase;
  chan->gen++;
  chan->run++;
  chan->epochs = 0;
  chan->seq_landed = c->seq;
  chan->loss = 0;
  chan->first = 1;
  chan->partial = 1;
  memset(chan->acc, 0, sizeof chan->acc);
  chan->pending = 0;
}

static void accumulate(const kap_chan *chan, int sample_i, int sample_q, int64_t *lane_sum) {
  const kap_code_table *code = chan->code;
  int length = code->length;
  int index = (int)((chan->theta >> 26) & 63u);
  int c = kap_wipe_cos[index];
  int s = kap_wipe_sin[index];
  int64_t ib = (int64_t)sample_i * c + (int64_t)sample_q * s;
  int64_t qb = (int64_t)sample_q * c - (int64_t)sample_i * s;

  uint64_t p = chan->phase;
  int prompt = (int)(p >> 32);
  int early = (int)((p + 0x80000000ull) >> 32);
  if (early >= length) early -= length;
  int late = p >= 0x80000000ull ? (int)((p - 0x80000000ull) >> 32) : length - 1;

  int sp = code->chip[prompt] ? -1 : 1;
  int se = code->chip[early] ? -1 : 1;
  int sl = code->chip[late] ? -1 : 1;
  int sn = code->noise[prompt] ? -1 : 1;
  lane_sum[KAP_P_I] += sp * ib;
  lane_sum[KAP_P_Q] += sp * qb;
  lane_sum[KAP_E_I] += se * ib;
  lane_sum[KAP_E_Q] += se * qb;
  lane_sum[KAP_L_I] += sl * ib;
  lane_sum[KAP_L_Q] += sl * qb;
  lane_sum[KAP_N_I] += sn * ib;
  lane_sum[KAP_N_Q] += sn * qb;
}

static void fold(kap_chan *chan, int64_t *lane_sum) {
  for (int k = 0; k < 8; k++) {
    chan->acc[k] = kap_sat24((int64_t)chan->acc[k] + lane_sum[k]);
    lane_sum[k] = 0;
  }
}

// One slot: the channel's share of one block's pass
int kap_slot(kap_chan *chan, int ch, const kap_block *block, kap_emit_fn emit, void *context) {
  int64_t lane_sum[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int start_lane = -1;
  int status = 0;

  if (block->gap && chan->active) chan->loss = 1;

  if (chan->pending && is_start(chan->pend.kind)) {
    if (chan->pend.era != block->era || chan->pend.t_start < block->tag) {
      chan->pending = 0;
      chan->start_lates++;
      if (emit) status |= emit(context, KAP_EV_START_LATE, block);
    } else if (chan->pend.t_start <= block->tag + 7) {
      start_lane = (int)(chan->pend.t_start - block->tag);
    }
  }

  for (int lane = 0; lane < 8; lane++) {
    if (!chan->active && lane == start_lane) land_start(chan);

    if (chan->active) {
      uint64_t span = (uint64_t)chan->code->length << 32;
      if (chan->phase >= span) {
        chan->phase -= span;
        int landing = chan->pending && !is_start(chan->pend.kind);
        kap_dump d;

        fold(chan, lane_sum);
        memset(&d, 0, sizeof d);
        d.ch = (uint8_t)ch;
        d.first = chan->first;
        d.partial = chan->partial;
        d.loss = chan->loss;
        d.stop = landing && chan->pend.kind == KAP_M_STOP;
        d.gen = chan->gen;
        d.seq = chan->seq_landed;
        d.run = chan->run;
        d.epochs = (uint16_t)(chan->epochs + 1);
        d.epoch_sample = (block->tag + lane) & KAP_MASK48;
        d.theta = chan->theta;
        d.carr_word = chan->carr_word;
        d.code_inc = chan->code_inc;
        memcpy(d.sum, chan->acc, sizeof d.sum);
        chan->dumps++;

        // Loop processor: record fields of this dump, and the update of the last
        // one applied at this epoch unless a reconfigure or stop lands here
        {
          kap_loop_dump view = {d.first, d.partial, d.stop, d.run, d.epochs,
                                d.carr_word, d.code_inc, chan->loop, d.sum};
          int discard = landing && (chan->pend.kind == KAP_M_RECONF || chan->pend.kind == KAP_M_STOP);
          kap_loop_epoch(&chan->loop_proc, &view, discard, &chan->carr_word, &chan->code_inc,
                         &d.loop_out);
        }
        if (emit) status |= emit(context, KAP_EV_DUMP, &d);

        chan->epochs++;
        chan->first = 0;
        chan->partial = 0;
        memset(chan->acc, 0, sizeof chan->acc);

        if (landing) {
          const kap_commit *c = &chan->pend;
          chan->gen++;
          chan->seq_landed = c->seq;
          chan->pending = 0;
          if (c->kind == KAP_M_STOP) {
            chan->active = 0;
          } else {
            chan->loop = c->loop;
            if (c->kind == KAP_M_RECONF) {
              chan->code = c->code;
              chan->carr_word = c->carr_word;
              chan->code_inc = c->code_inc;
              chan->run++;
              chan->epochs = 0;
              chan->loss = 0;
              chan->first = 1;
              if (c->jump) {
                chan->phase = c->phase;
                chan->partial = 1;
              }
            }
          }
        }
      }
    }

    if (chan->active) accumulate(chan, block->i[lane], block->q[lane], lane_sum);
    if (lane == block->latch_lane) {
      capture(chan, block);
      if (emit) status |= emit(context, KAP_EV_LATCH, &chan->entry);
    }
    if (chan->active) {
      chan->phase += chan->code_inc;
      chan->theta = (chan->theta + (uint64_t)(int64_t)(int32_t)chan->carr_word) & KAP_MASK48;
    }
  }
  if (chan->active) fold(chan, lane_sum);
  return status;
}
