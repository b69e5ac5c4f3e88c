// Code generators and the carrier wipe-off table

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "kap_model.h"

// IS-GPS-200, Table 3-Ia: G2 taps and the first ten chips (octal) of PRN 1 to 32
const int kap_gps_taps[32][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9},
    {3, 10}, {2, 3}, {3, 4}, {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10},
    {1, 4}, {2, 5}, {3, 6}, {4, 7}, {5, 8}, {6, 9}, {1, 3}, {4, 6},
    {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};

const uint16_t kap_gps_first_chips_octal[32] = {
    01440, 01620, 01710, 01744, 01133, 01455, 01131, 01454,
    01626, 01504, 01642, 01750, 01764, 01772, 01775, 01776,
    01156, 01467, 01633, 01715, 01746, 01763, 01063, 01706,
    01743, 01761, 01770, 01774, 01127, 01453, 01625, 01712};

uint32_t kap_parity(uint32_t value) {
  value ^= value >> 16;
  value ^= value >> 8;
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return value & 1u;
}

int kap_code_length(uint32_t mode) { return mode ? KAP_SINGLE_LEN : KAP_GOLD_LEN; }

uint32_t kap_lfsr_step(uint32_t state, uint32_t poly, uint32_t mode) {
  uint32_t fb = kap_parity(state & poly);
  if (mode) return ((state & 0xFFu) << 1) | fb;
  return ((state & 0x1FFu) << 1) | fb;
}

void kap_code_build(const kap_code_cfg *cfg, kap_code_table *table) {
  uint32_t mode = cfg->mode & 1u;
  uint32_t width = mode ? 0x1FFu : 0x3FFu;
  uint32_t g1 = cfg->g1_init & width;
  uint32_t g2 = cfg->g2_init & 0x3FFu;

  memset(table, 0, sizeof *table);
  table->cfg = *cfg;
  table->length = kap_code_length(mode);
  for (int n = 0; n < table->length; n++) {
    uint32_t chip = kap_parity(g1 & cfg->g1_mask);
    uint32_t noise = kap_parity(g1 & cfg->g1_noise_mask);
    if (!mode) {
      chip ^= kap_parity(g2 & cfg->g2_mask);
      noise ^= kap_parity(g2 & cfg->g2_noise_mask);
    }
    table->chip[n] = (uint8_t)chip;
    table->noise[n] = (uint8_t)noise;
    g1 = kap_lfsr_step(g1, cfg->g1_poly, mode);
    if (!mode) g2 = kap_lfsr_step(g2, cfg->g2_poly, 0);
  }
}

// Tables are immutable once built, so commits and channel states share them
#define KAP_CODE_CACHE 256

static kap_code_table *code_cache[KAP_CODE_CACHE];
static int code_cache_count;

static int cfg_equal(const kap_code_cfg *a, const kap_code_cfg *b) {
  uint32_t width = a->mode ? 0x1FFu : 0x3FFu;
  if ((a->mode & 1u) != (b->mode & 1u)) return 0;
  if ((a->g1_init & width) != (b->g1_init & width)) return 0;
  if (a->g1_poly != b->g1_poly || a->g1_mask != b->g1_mask) return 0;
  if (a->g1_noise_mask != b->g1_noise_mask) return 0;
  if (a->mode & 1u) return 1;
  return a->g2_poly == b->g2_poly && a->g2_init == b->g2_init &&
         a->g2_mask == b->g2_mask && a->g2_noise_mask == b->g2_noise_mask;
}

const kap_code_table *kap_code_get(const kap_code_cfg *cfg) {
  for (int k = 0; k < code_cache_count; k++) {
    if (cfg_equal(&code_cache[k]->cfg, cfg)) return code_cache[k];
  }
  // A full cache is recycled from the start; tests use far fewer codes
  int slot = code_cache_count < KAP_CODE_CACHE ? code_cache_count++ : 0;
  if (!code_cache[slot]) code_cache[slot] = (kap_code_table *)malloc(sizeof(kap_code_table));
  kap_code_build(cfg, code_cache[slot]);
  return code_cache[slot];
}

void kap_code_gold(int tap_a, int tap_b, kap_code_cfg *cfg) {
  memset(cfg, 0, sizeof *cfg);
  cfg->mode = 0;
  cfg->g1_poly = 0x204;
  cfg->g2_poly = 0x3A6;
  cfg->g1_init = 0x3FF;
  cfg->g2_init = 0x3FF;
  cfg->g1_mask = 0x200;
  cfg->g2_mask = (1u << (tap_a - 1)) | (1u << (tap_b - 1));
  // Noise code: G1 with another G2 tap pair, far from every GPS pair in use
  cfg->g1_noise_mask = 0x200;
  cfg->g2_noise_mask = 0x00A;
}

void kap_code_gps(int prn, kap_code_cfg *cfg) {
  kap_code_gold(kap_gps_taps[prn - 1][0], kap_gps_taps[prn - 1][1], cfg);
}

void kap_code_glonass(kap_code_cfg *cfg) {
  memset(cfg, 0, sizeof *cfg);
  cfg->mode = 1;
  cfg->g1_poly = 0x110;
  cfg->g1_init = 0x1FF;
  cfg->g1_mask = 0x040;
  cfg->g1_noise_mask = 0x001;
}

// Wipe-off table
int kap_wipe_cos[64];
int kap_wipe_sin[64];

void kap_wipe_init(void) {
  for (int i = 0; i < 64; i++) {
    double angle = 2.0 * M_PI * (i + 0.5) / 64.0;
    kap_wipe_cos[i] = (int)lround(15.0 * cos(angle));
    kap_wipe_sin[i] = (int)lround(15.0 * sin(angle));
  }
}
