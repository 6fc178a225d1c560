#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model.h"
#include "kd_model_int.h"

/* THEORY
 * Gray QPSK and Gray 16QAM on AWGN, Es/N0 per polarization. */
static double qfunc(double x) { return 0.5 * erfc(x / sqrt(2.0)); }

double kd_model_theory_ber(int mode_16qam, double esn0_db) {
  double esn0 = pow(10.0, esn0_db / 10.0);
  if (!mode_16qam) return qfunc(sqrt(esn0));
  {
    double a = sqrt(esn0 / 5.0);
    return 0.25 * (3.0 * qfunc(a) + 2.0 * qfunc(3.0 * a) - qfunc(5.0 * a));
  }
}

double kd_model_esn0_for_ber(int mode_16qam, double ber) {
  double low = -10.0;
  double high = 40.0;
  int step;
  for (step = 0; step < 200 && high - low > 1e-9; step++) {
    double mid = 0.5 * (low + high);
    if (kd_model_theory_ber(mode_16qam, mid) > ber)
      low = mid;
    else
      high = mid;
  }
  return 0.5 * (low + high);
}

/* IDEAL RECEIVER
 * Runs the model's own transmitter, sampler and noise with no impairment and no quantization,
 * then a matched filter from the 5/4 samples at the known symbol instants. Because the signal
 * and the pulse are both limited to 0.55 Rs, the product of the two stays below the 1.25 Rs
 * sample rate and the sampled sum equals the integral. */
#define KD_MF_SAMPLES 82
#define KD_SAMPLE_RING 4096

double kd_model_ideal_ber(int mode_16qam, double esn0_db, long long symbols, int seed) {
  kd_model_t *m = (kd_model_t *)calloc(1, sizeof(kd_model_t));
  kd_cplx(*ring)[2] = (kd_cplx(*)[2])calloc(KD_SAMPLE_RING, sizeof(kd_cplx[2]));
  double taps[4][KD_MF_SAMPLES];
  long long first_sample[4];
  long long samples = 0;
  long long next_symbol = 2 * KD_PULSE_HALF;
  long long last_symbol;
  long long bits = 0;
  long long errors = 0;
  double unit = mode_16qam ? sqrt(10.0) : sqrt(2.0);
  double t0;
  int phase;
  int i;

  kd_model_defaults(m);
  m->p = 16;
  m->mode_16qam = mode_16qam;
  m->seed = (uint32_t)seed;
  m->esn0_db = esn0_db;
  m->clock_ppm = 0.0;
  kd_model_init(m);
  t0 = m->t_next;
  last_symbol = next_symbol + symbols;

  /* matched-filter taps for the four sample phases of a symbol group */
  for (phase = 0; phase < 4; phase++) {
    first_sample[phase] = (long long)ceil((phase - KD_PULSE_HALF - t0) / m->sample_period - 1e-9);
    for (i = 0; i < KD_MF_SAMPLES; i++) {
      double t = t0 + (first_sample[phase] + i) * m->sample_period - phase;
      taps[phase][i] = m->sample_period * kd_pulse_at(m, t);
    }
  }

  while (next_symbol < last_symbol) {
    int index;
    kd_model_make_word(m, 0);
    for (index = 0; index < m->s; index++) {
      ring[samples & (KD_SAMPLE_RING - 1)][0] = m->field[0][index];
      ring[samples & (KD_SAMPLE_RING - 1)][1] = m->field[1][index];
      samples++;
    }

    for (;;) {
      int group_phase = (int)(next_symbol & 3);
      long long start = first_sample[group_phase] + 5 * (next_symbol >> 2);
      int pos;
      int pol;
      if (start + KD_MF_SAMPLES > samples || next_symbol >= last_symbol) break;

      pos = kd_sf_pos(m, next_symbol);
      if (!kd_pos_is_known(pos)) {
        for (pol = 0; pol < 2; pol++) {
          double re = 0.0;
          double im = 0.0;
          int sent = m->sym_bits[pol][next_symbol & (KD_SYM_RING - 1)];
          int decided;
          for (i = 0; i < KD_MF_SAMPLES; i++) {
            const kd_cplx *x = &ring[(start + i) & (KD_SAMPLE_RING - 1)][pol];
            re += taps[group_phase][i] * x->re;
            im += taps[group_phase][i] * x->im;
          }
          re *= unit;
          im *= unit;

          /* max-log LLR signs: sign bits from the sign, magnitude bits from |y| against 2 */
          decided = (re < 0.0) | ((im < 0.0) << 1);
          if (mode_16qam) decided |= ((fabs(re) > 2.0) << 2) | ((fabs(im) > 2.0) << 3);
          {
            int diff = decided ^ sent;
            errors += (diff & 1) + ((diff >> 1) & 1) + ((diff >> 2) & 1) + ((diff >> 3) & 1);
          }
          bits += mode_16qam ? 4 : 2;
        }
      }
      next_symbol++;
    }
  }

  kd_model_release(m);
  free(m);
  free(ring);
  return bits ? (double)errors / (double)bits : 1.0;
}

/* MMSE EQUALIZER TAPS
 * Least squares over the pulse response at T/2 offsets, with the noise as a ridge term, then
 * scaled so that the symbol itself has unit gain. */
#define KD_ISI_SPAN 40

static void mmse_taps(const kd_model_t *m, double lambda, double weights[KD_NTAP]) {
  double normal[KD_NTAP][KD_NTAP + 1];
  double gain = 0.0;
  int row;
  int col;
  int j;

  for (row = 0; row < KD_NTAP; row++) {
    double d_row = 0.5 * (row - KD_TAP_CENTRE - m->tap_shift);
    for (col = 0; col < KD_NTAP; col++) {
      double d_col = 0.5 * (col - KD_TAP_CENTRE - m->tap_shift);
      double sum = row == col ? lambda : 0.0;
      for (j = -KD_ISI_SPAN; j <= KD_ISI_SPAN; j++)
        sum += kd_pulse_at(m, d_row - j) * kd_pulse_at(m, d_col - j);
      normal[row][col] = sum;
    }
    normal[row][KD_NTAP] = kd_pulse_at(m, d_row);
  }

  /* Gaussian elimination, the matrix is symmetric positive definite */
  for (col = 0; col < KD_NTAP; col++) {
    for (row = col + 1; row < KD_NTAP; row++) {
      double factor = normal[row][col] / normal[col][col];
      int k;
      for (k = col; k <= KD_NTAP; k++) normal[row][k] -= factor * normal[col][k];
    }
  }
  for (row = KD_NTAP - 1; row >= 0; row--) {
    double sum = normal[row][KD_NTAP];
    for (col = row + 1; col < KD_NTAP; col++) sum -= normal[row][col] * weights[col];
    weights[row] = sum / normal[row][row];
  }

  for (row = 0; row < KD_NTAP; row++) gain += weights[row] * kd_pulse_at(m, 0.5 * (row - KD_TAP_CENTRE - m->tap_shift));
  for (row = 0; row < KD_NTAP; row++) weights[row] /= gain;
}

/* STATIC TAPS
 * T/2 matched filter scaled to the decision grid. The AGC sets the total power per real
 * component (signal and noise) to 4096 LSB^2, cdcomp and timing have unity gain, and the MIMO
 * output is the product sum shifted right by mimo_shift. */
kd_cplx kd_static_tap_value(const kd_model_t *m, int out_pol, int in_pol, int tap) {
  double esn0;
  double agc_gain;
  double grid;
  double mf_gain = 0.0;
  double scale;
  double base;
  kd_cplx inverse[2][2];
  kd_cplx value;
  int k;
  int row;
  int col;

  esn0 = pow(10.0, m->esn0_db / 10.0);
  agc_gain = 64.0 / sqrt(0.5 + (m->esn0_db >= 99.0 ? 0.0 : 0.5 / (esn0 * m->sample_period)));
  grid = m->mode_16qam ? 256.0 * sqrt(10.0) : 512.0 * sqrt(2.0);

  if (m->tap_design == 1) {
    double lambda = m->esn0_db >= 99.0 ? 1e-4 : 1.0 / (esn0 * m->sample_period);
    double weights[KD_NTAP];
    mmse_taps(m, lambda, weights);
    scale = grid * ldexp(1.0, m->mimo_shift) / agc_gain;
    base = scale * weights[tap];
  } else {
    for (k = 0; k < KD_NTAP; k++) {
      double g = kd_pulse_at(m, 0.5 * (k - KD_TAP_CENTRE - m->tap_shift));
      mf_gain += g * g;
    }
    scale = grid * ldexp(1.0, m->mimo_shift) / (agc_gain * mf_gain);
    base = scale * kd_pulse_at(m, 0.5 * (tap - KD_TAP_CENTRE - m->tap_shift));
  }

  /* inverse of the static part of the channel, (PDL R1)^-1 = R1^H PDL^-1 */
  for (row = 0; row < 2; row++) {
    for (col = 0; col < 2; col++) {
      inverse[row][col].re = m->sop_init[col][row].re / m->pdl_gain[col];
      inverse[row][col].im = -m->sop_init[col][row].im / m->pdl_gain[col];
    }
  }
  value.re = base * inverse[out_pol][in_pol].re;
  value.im = base * inverse[out_pol][in_pol].im;
  return value;
}

int kd_model_static_tap(int out_pol, int in_pol, int tap) {
  static int warned;
  kd_model_t *m = kd_model_dpi_instance();
  kd_cplx value;
  int re;
  int im;

  if (out_pol < 0 || out_pol > 1 || in_pol < 0 || in_pol > 1 || tap < 0 || tap >= KD_NTAP) return 0;
  if (!m->started) kd_model_start();
  value = kd_static_tap_value(m, out_pol, in_pol, tap);

  re = (int)floor(value.re + 0.5);
  im = (int)floor(value.im + 0.5);
  if (re > 2047 || re < -2048 || im > 2047 || im < -2048) {
    if (!warned)
      fprintf(stderr, "kd_model: static tap %d needs %d%+di, outside 12 bits, saturated\n", tap, re, im);
    warned = 1;
    re = re > 2047 ? 2047 : (re < -2048 ? -2048 : re);
    im = im > 2047 ? 2047 : (im < -2048 ? -2048 : im);
  }
  return (re & 0xFFF) | ((im & 0xFFF) << 16);
}
