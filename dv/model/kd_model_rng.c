#include <math.h>

#include "kd_model_int.h"

static uint64_t splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void kd_rng_seed(kd_rng *r, uint64_t seed, uint64_t stream) {
  uint64_t state = seed * 0x2545F4914F6CDD1Dull + stream * 0x9E3779B97F4A7C15ull + 1;
  int i;
  for (i = 0; i < 4; i++) r->s[i] = splitmix64(&state);
}

/* xoshiro256** */
uint64_t kd_rng_next(kd_rng *r) {
  uint64_t *s = r->s;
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

double kd_rng_uniform(kd_rng *r) { return (double)(kd_rng_next(r) >> 11) * (1.0 / 9007199254740992.0); }

/* Box-Muller, one value per call so that the stream does not depend on call pairing */
double kd_rng_gauss(kd_rng *r) {
  double u1 = 1.0 - kd_rng_uniform(r);
  double u2 = kd_rng_uniform(r);
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}
