// Seeded generator: splitmix64 seeding, xoshiro256** stream, Box-Muller normals

#include <math.h>

#include "kap_model.h"

uint64_t kap_splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void kap_rng_seed(kap_rng *rng, uint64_t seed) {
  uint64_t s = seed;
  for (int k = 0; k < 4; k++) rng->state[k] = kap_splitmix64(&s);
  rng->has_spare = 0;
  rng->spare = 0.0;
}

uint64_t kap_rng_next(kap_rng *rng) {
  uint64_t *s = rng->state;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double kap_rng_uniform(kap_rng *rng) { return (double)(kap_rng_next(rng) >> 11) * 0x1.0p-53; }

double kap_rng_gauss(kap_rng *rng) {
  if (rng->has_spare) {
    rng->has_spare = 0;
    return rng->spare;
  }
  double u1;
  do {
    u1 = kap_rng_uniform(rng);
  } while (u1 <= 0.0);
  double u2 = kap_rng_uniform(rng);
  double radius = sqrt(-2.0 * log(u1));
  rng->spare = radius * sin(2.0 * M_PI * u2);
  rng->has_spare = 1;
  return radius * cos(2.0 * M_PI * u2);
}

// Unbiased draw in [0, bound)
uint32_t kap_rng_below(kap_rng *rng, uint32_t bound) {
  if (bound <= 1) return 0;
  uint64_t limit = UINT64_MAX - (UINT64_MAX % bound);
  uint64_t x;
  do {
    x = kap_rng_next(rng);
  } while (x >= limit);
  return (uint32_t)(x % bound);
}
