#include <math.h>
#include <string.h>

#include "kd_model_int.h"

/* KNOWN SYMBOLS */
static const uint16_t known_seed[4] = {0x4E37, 0x2A5A, 0x1D0F, 0x6B3C};

static void prbs15_symbols(uint16_t seed, uint16_t *out, int count) {
  uint32_t state = seed;
  int k;
  for (k = 0; k < count; k++) {
    int bits = 0;
    int j;
    for (j = 0; j < 2; j++) {
      int bit = ((state >> 14) ^ (state >> 13)) & 1;
      state = ((state << 1) | (uint32_t)bit) & 0x7FFF;
      bits |= bit << j;
    }
    out[k] = (uint16_t)bits;
  }
}

int kd_pos_is_known(int pos) { return pos < KD_TRAIN_LEN || (pos % KD_PILOT_SPACING) == 0; }

int kd_sf_pos(const kd_model_t *m, long long index) {
  long long pos = (index + m->sf_phase) % KD_SF_SYMBOLS;
  if (pos < 0) pos += KD_SF_SYMBOLS;
  return (int)pos;
}

int kd_known_bits(const kd_model_t *m, int pol, int pos) {
  int bits;
  if (pos < KD_TRAIN_LEN)
    bits = m->train_bits[pol][pos % KD_TRAIN_HALF];
  else
    bits = m->pilot_bits[pol][(pos - KD_TRAIN_LEN) / KD_PILOT_SPACING];
  return m->mode_16qam ? (bits | 0xC) : bits;
}

/* DATA PRBS31, x^31 + x^28 + 1 */
static int prbs31_bit(uint32_t *state) {
  int bit = (int)(((*state >> 30) ^ (*state >> 27)) & 1);
  *state = ((*state << 1) | (uint32_t)bit) & 0x7FFFFFFFu;
  return bit;
}

/* MAPPING
 * Unit mean power over data symbols; 16QAM corners therefore sit at 1.8. */
kd_cplx kd_map_bits(int mode_16qam, int bits) {
  kd_cplx v;
  int c0 = bits & 1;
  int c1 = (bits >> 1) & 1;
  if (mode_16qam) {
    int c2 = (bits >> 2) & 1;
    int c3 = (bits >> 3) & 1;
    v.re = (1 - 2 * c0) * (1 + 2 * c2) / sqrt(10.0);
    v.im = (1 - 2 * c1) * (1 + 2 * c3) / sqrt(10.0);
  } else {
    v.re = (1 - 2 * c0) / sqrt(2.0);
    v.im = (1 - 2 * c1) / sqrt(2.0);
  }
  return v;
}

/* PULSE
 * Root raised cosine, unit energy over one symbol period, t in symbol periods. */
double kd_rrc(double t) {
  const double beta = KD_ROLLOFF;
  const double pi = 3.14159265358979323846;
  double x = 4.0 * beta * t;
  if (fabs(t) < 1e-12) return 1.0 - beta + 4.0 * beta / pi;
  if (fabs(fabs(x) - 1.0) < 1e-12) {
    return beta / sqrt(2.0) *
           ((1.0 + 2.0 / pi) * sin(pi / (4.0 * beta)) + (1.0 - 2.0 / pi) * cos(pi / (4.0 * beta)));
  }
  return (sin(pi * t * (1.0 - beta)) + x * cos(pi * t * (1.0 + beta))) / (pi * t * (1.0 - x * x));
}

double kd_pulse_at(const kd_model_t *m, double t) {
  if (fabs(t) > KD_PULSE_HALF) return 0.0;
  return kd_rrc(t) * m->pulse_norm;
}

void kd_tx_init(kd_model_t *m) {
  int pol;
  int r;
  int i;
  double energy = 0.0;

  for (pol = 0; pol < 2; pol++) {
    prbs15_symbols(known_seed[pol], m->train_bits[pol], KD_TRAIN_HALF);
    prbs15_symbols(known_seed[2 + pol], m->pilot_bits[pol], KD_NPILOT);
  }

  /* per-polarization data seeds, never zero */
  m->prbs[0] = 1u + (uint32_t)(((uint64_t)m->seed * 2654435761u + 0x0ACE1u) % 0x7FFFFFFEu);
  m->prbs[1] = 1u + (uint32_t)(((uint64_t)m->seed * 2246822519u + 0x05EEDu) % 0x7FFFFFFEu);

  /* grid point r/8 + L - i of the truncated pulse, scaled to unit energy on the grid */
  for (r = 0; r < KD_OVERSAMPLE; r++) {
    for (i = 0; i < KD_PULSE_TAPS; i++) {
      double t = (double)r / KD_OVERSAMPLE + KD_PULSE_HALF - i;
      m->pulse[r][i] = fabs(t) <= KD_PULSE_HALF ? kd_rrc(t) : 0.0;
      energy += m->pulse[r][i] * m->pulse[r][i];
    }
  }
  m->pulse_norm = 1.0 / sqrt(energy / KD_OVERSAMPLE);
  for (r = 0; r < KD_OVERSAMPLE; r++)
    for (i = 0; i < KD_PULSE_TAPS; i++) m->pulse[r][i] *= m->pulse_norm;

  m->sym_made = 0;
  m->tx_made = 0;
}

static void make_symbols(kd_model_t *m, long long upto) {
  while (m->sym_made < upto) {
    long long j = m->sym_made;
    int slot = (int)(j & (KD_SYM_RING - 1));
    int pos = kd_sf_pos(m, j);
    int pol;
    for (pol = 0; pol < 2; pol++) {
      int bits = 0;
      if (kd_pos_is_known(pos)) {
        bits = kd_known_bits(m, pol, pos);
      } else {
        int count = m->mode_16qam ? 4 : 2;
        int k;
        for (k = 0; k < count; k++) bits |= prbs31_bit(&m->prbs[pol]) << k;
      }
      m->sym_bits[pol][slot] = (unsigned char)bits;
      m->sym_value[pol][slot] = kd_map_bits(m->mode_16qam, bits);
    }
    m->sym_made++;
  }
}

/* TRANSMIT GRID
 * Point n sits at time n/8; symbols before index 0 are silent. */
void kd_tx_grid_fill(kd_model_t *m, long long upto) {
  make_symbols(m, upto / KD_OVERSAMPLE + KD_PULSE_HALF + 2);
  while (m->tx_made < upto) {
    long long n = m->tx_made;
    long long q = n / KD_OVERSAMPLE;
    int r = (int)(n % KD_OVERSAMPLE);
    const double *g = m->pulse[r];
    int pol;
    for (pol = 0; pol < 2; pol++) {
      double re = 0.0;
      double im = 0.0;
      int i;
      for (i = 0; i < KD_PULSE_TAPS; i++) {
        long long j = q - KD_PULSE_HALF + i;
        const kd_cplx *a;
        if (j < 0) continue;
        a = &m->sym_value[pol][j & (KD_SYM_RING - 1)];
        re += g[i] * a->re;
        im += g[i] * a->im;
      }
      m->tx_grid[pol][n & (KD_GRID_RING - 1)].re = re;
      m->tx_grid[pol][n & (KD_GRID_RING - 1)].im = im;
    }
    m->tx_made++;
  }
}
