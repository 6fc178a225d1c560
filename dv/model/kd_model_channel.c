#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model_int.h"

#define KD_PI 3.14159265358979323846
#define KD_LAMBDA 1550e-9
#define KD_LIGHT 299792458.0

/* FFT
 * X[k] = sum x[n] exp(-j 2 pi k n / N), the inverse carries 1/N. */
void kd_fft_twiddles(kd_cplx *twiddle, int size) {
  int k;
  for (k = 0; k < size / 2; k++) {
    twiddle[k].re = cos(2.0 * KD_PI * k / size);
    twiddle[k].im = -sin(2.0 * KD_PI * k / size);
  }
}

void kd_fft(kd_cplx *data, int size, const kd_cplx *twiddle, int inverse) {
  int i;
  int j = 0;
  int len;

  for (i = 1; i < size; i++) {
    int bit = size >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      kd_cplx tmp = data[i];
      data[i] = data[j];
      data[j] = tmp;
    }
  }

  for (len = 2; len <= size; len <<= 1) {
    int step = size / len;
    int start;
    for (start = 0; start < size; start += len) {
      int k;
      for (k = 0; k < len / 2; k++) {
        kd_cplx w = twiddle[k * step];
        kd_cplx *a = &data[start + k];
        kd_cplx *b = &data[start + k + len / 2];
        double br;
        double bi;
        if (inverse) w.im = -w.im;
        br = b->re * w.re - b->im * w.im;
        bi = b->re * w.im + b->im * w.re;
        b->re = a->re - br;
        b->im = a->im - bi;
        a->re += br;
        a->im += bi;
      }
    }
  }

  if (inverse) {
    for (i = 0; i < size; i++) {
      data[i].re /= size;
      data[i].im /= size;
    }
  }
}

static kd_cplx cmul(kd_cplx a, kd_cplx b) {
  kd_cplx r;
  r.re = a.re * b.re - a.im * b.im;
  r.im = a.re * b.im + a.im * b.re;
  return r;
}

static kd_cplx cexpj(double phase) {
  kd_cplx r;
  r.re = cos(phase);
  r.im = sin(phase);
  return r;
}

/* CARRIER
 * Offset, sweep and phase bursts form one phase, rebased at the last sample whenever the
 * offset or the sweep changes, so that no change in mid-run makes the phase jump. */
double kd_carrier_phase(const kd_model_t *m, double t) {
  double elapsed = t - m->fo_base_t;
  double burst = m->burst_done;
  if (t >= m->burst_t + m->burst_len)
    burst += m->burst_rad;
  else if (t > m->burst_t)
    burst += m->burst_rad * (t - m->burst_t) / m->burst_len;
  return m->fo_base_phase + m->fo_rad * elapsed + 0.5 * m->fo_rate * elapsed * elapsed + burst;
}

double kd_carrier_rad_now(const kd_model_t *m) {
  return m->fo_rad + m->fo_rate * (m->t_last - m->fo_base_t);
}

void kd_carrier_retune(kd_model_t *m) {
  double t = m->t_last > 0.0 ? m->t_last : 0.0;
  double elapsed = t - m->fo_base_t;
  m->fo_base_phase += m->fo_rad * elapsed + 0.5 * m->fo_rate * elapsed * elapsed;
  m->fo_base_t = t;
  m->fo_rad = 2.0 * KD_PI * m->fo_hz / m->symbol_rate;
  m->fo_rate = 2.0 * KD_PI * m->fo_rate_hz_s / (m->symbol_rate * m->symbol_rate);
}

/* A burst turns the carrier by burst_request over burst_symbols, from burst_delay symbols after
 * the last sample on. */
void kd_carrier_burst(kd_model_t *m) {
  m->burst_done += m->burst_rad;
  m->burst_t = m->t_last + m->burst_delay;
  m->burst_len = m->burst_symbols > 1e-3 ? m->burst_symbols : 1e-3;
  m->burst_rad = m->burst_request;
}

/* SOP ROTATION
 * Rotation by theta about a Stokes axis n, U = cos(theta/2) I - j sin(theta/2) n.sigma
 * with sigma1 = diag(1,-1), sigma2 = [0 1; 1 0], sigma3 = [0 -j; j 0]. With sop_axis 0 the axis
 * is (1,1,1)/sqrt(3) of the channel frame. With sop_axis k of 1 to 3 it is Sk of the frame of
 * the transmitted polarizations, U = R0 V R0^H with V the rotation about Sk and R0 the initial
 * SOP, so the equalizer, which inverts R0, sees V itself. S2 or S3 mixes X and Y over the whole
 * rotation and S1 only turns their phases. */
static void sop_matrix(const kd_model_t *m, double theta, kd_cplx u[2][2]) {
  const double axis = 0.57735026918962576;
  double c = cos(0.5 * theta);
  double s = sin(0.5 * theta);
  kd_cplx v[2][2];
  kd_cplx rv[2][2];
  int row;
  int col;

  if (m->sop_axis == 0) {
    u[0][0].re = c;
    u[0][0].im = -s * axis;
    u[0][1].re = -s * axis;
    u[0][1].im = -s * axis;
    u[1][0].re = s * axis;
    u[1][0].im = -s * axis;
    u[1][1].re = c;
    u[1][1].im = s * axis;
    return;
  }

  memset(v, 0, sizeof(v));
  v[0][0].re = c;
  v[1][1].re = c;
  if (m->sop_axis == 1) {
    v[0][0].im = -s;
    v[1][1].im = s;
  } else if (m->sop_axis == 2) {
    v[0][1].im = -s;
    v[1][0].im = -s;
  } else {
    v[0][1].re = -s;
    v[1][0].re = s;
  }

  for (row = 0; row < 2; row++)
    for (col = 0; col < 2; col++) {
      kd_cplx t0 = cmul(m->sop_init[row][0], v[0][col]);
      kd_cplx t1 = cmul(m->sop_init[row][1], v[1][col]);
      rv[row][col].re = t0.re + t1.re;
      rv[row][col].im = t0.im + t1.im;
    }

  /* times R0^H */
  for (row = 0; row < 2; row++)
    for (col = 0; col < 2; col++) {
      kd_cplx h0 = m->sop_init[col][0];
      kd_cplx h1 = m->sop_init[col][1];
      kd_cplx t0;
      kd_cplx t1;
      h0.im = -h0.im;
      h1.im = -h1.im;
      t0 = cmul(rv[row][0], h0);
      t1 = cmul(rv[row][1], h1);
      u[row][col].re = t0.re + t1.re;
      u[row][col].im = t0.im + t1.im;
    }
}

static void rotate(const kd_cplx u[2][2], kd_cplx v[2]) {
  kd_cplx out[2];
  int a;
  for (a = 0; a < 2; a++) {
    kd_cplx t0 = cmul(u[a][0], v[0]);
    kd_cplx t1 = cmul(u[a][1], v[1]);
    out[a].re = t0.re + t1.re;
    out[a].im = t0.im + t1.im;
  }
  v[0] = out[0];
  v[1] = out[1];
}

static double sop_angle(const kd_model_t *m, long long n) {
  return m->sop_angle_base + m->sop_rate_t * (double)(n - m->sop_grid_base) / KD_OVERSAMPLE;
}

/* A rate set while the model runs continues from the angle reached at the next grid point. */
void kd_channel_sop_rate(kd_model_t *m, double rate_rad_s) {
  m->sop_angle_base = sop_angle(m, m->rx_made);
  m->sop_grid_base = m->rx_made;
  m->sop_rate_t = rate_rad_s / m->symbol_rate;
}

/* Rotation by angle about the S2 axis from the next grid point on; 180 degrees swaps X and Y. */
void kd_channel_sop_jump(kd_model_t *m, double angle_deg) {
  double half = 0.5 * angle_deg * KD_PI / 180.0;
  memset(m->sop_jump, 0, sizeof(m->sop_jump));
  m->sop_jump[0][0].re = cos(half);
  m->sop_jump[0][1].im = -sin(half);
  m->sop_jump[1][0].im = -sin(half);
  m->sop_jump[1][1].re = cos(half);
  m->sop_jump_on = angle_deg != 0.0;
}

static void apply_time_varying(kd_model_t *m, long long n, kd_cplx in[2]) {
  kd_cplx out[2];
  int a;
  out[0] = in[0];
  out[1] = in[1];
  if (m->sop_rate_t != 0.0 || m->sop_angle_base != 0.0) {
    kd_cplx u[2][2];
    sop_matrix(m, sop_angle(m, n), u);
    rotate(u, out);
  }
  if (m->sop_jump_on) rotate(m->sop_jump, out);
  for (a = 0; a < 2; a++) {
    kd_cplx *dst = &m->rx_grid[a][n & (KD_GRID_RING - 1)];
    dst->re = out[a].re * m->pdl_gain[a];
    dst->im = out[a].im * m->pdl_gain[a];
  }
}

void kd_channel_init(kd_model_t *m) {
  double theta = m->sop_theta_deg * KD_PI / 180.0;
  double phi = m->sop_phi_deg * KD_PI / 180.0;
  double rho = pow(10.0, -m->pdl_db / 10.0);
  double kd_s2 = KD_PI * KD_LAMBDA * KD_LAMBDA / KD_LIGHT * m->cd_ps_nm * 1e-3;
  int k;

  if (m->sop_axis < 0 || m->sop_axis > 3) {
    fprintf(stderr, "kd_channel_init: sop_axis %d is not 0 to 3\n", m->sop_axis);
    abort();
  }

  /* initial SOP maps X to the Stokes point (theta, phi) */
  m->sop_init[0][0].re = cos(0.5 * theta);
  m->sop_init[0][0].im = 0.0;
  m->sop_init[0][1].re = -sin(0.5 * theta) * cos(phi);
  m->sop_init[0][1].im = sin(0.5 * theta) * sin(phi);
  m->sop_init[1][0].re = sin(0.5 * theta) * cos(phi);
  m->sop_init[1][0].im = sin(0.5 * theta) * sin(phi);
  m->sop_init[1][1].re = cos(0.5 * theta);
  m->sop_init[1][1].im = 0.0;
  if (m->jones_sop) memcpy(m->sop_init, m->jones[0], sizeof(m->sop_init));

  /* PDL along X/Y after the SOP, total power kept */
  m->pdl_gain[0] = sqrt(2.0 / (1.0 + rho));
  m->pdl_gain[1] = m->pdl_gain[0] * sqrt(rho);

  m->channel_filtered = (m->cd_ps_nm != 0.0 || m->dgd_ps != 0.0 || m->jones_sop);
  m->rx_made = 0;
  if (!m->channel_filtered) return;

  /* FFT size from the impulse-response half span on the grid, edge of the taper at 1.0 Rs */
  {
    double span = fabs(kd_s2) * m->symbol_rate * m->symbol_rate / KD_PI * KD_OVERSAMPLE +
                  0.5 * m->dgd_t * KD_OVERSAMPLE + 64.0;
    int size = 512;
    if (!isfinite(span)) {
      fprintf(stderr, "kd_channel_init: channel span is not finite (cd %g ps/nm, dgd %g ps)\n",
              m->cd_ps_nm, m->dgd_ps);
      abort();
    }
    while (size < 4.0 * span && size < KD_GRID_RING / 4) size <<= 1;
    m->fft_size = size;
    m->fft_keep = size / 2;
  }

  m->fft_twiddle = (kd_cplx *)malloc(sizeof(kd_cplx) * (size_t)m->fft_size / 2);
  m->fft_buf[0] = (kd_cplx *)malloc(sizeof(kd_cplx) * (size_t)m->fft_size);
  m->fft_buf[1] = (kd_cplx *)malloc(sizeof(kd_cplx) * (size_t)m->fft_size);
  m->channel_h = (kd_cplx(*)[2][2])malloc(sizeof(kd_cplx[2][2]) * (size_t)m->fft_size);
  kd_fft_twiddles(m->fft_twiddle, m->fft_size);

  for (k = 0; k < m->fft_size; k++) {
    int bin = k < m->fft_size / 2 ? k : k - m->fft_size;
    double nu = (double)bin * KD_OVERSAMPLE / m->fft_size; /* frequency in units of Rs */
    double f = nu * m->symbol_rate;
    double a = fabs(nu);
    double taper;
    kd_cplx cd;
    kd_cplx dgd[2];
    int row;
    int col;

    /* clean-up taper past the signal band, which ends at 0.55 Rs */
    if (a <= 0.6)
      taper = 1.0;
    else if (a < 1.0)
      taper = pow(cos(0.5 * KD_PI * (a - 0.6) / 0.4), 2.0);
    else
      taper = 0.0;

    cd = cexpj(kd_s2 * f * f);
    dgd[0] = cexpj(-KD_PI * nu * m->dgd_t);
    dgd[1] = cexpj(KD_PI * nu * m->dgd_t);
    for (row = 0; row < 2; row++) {
      kd_cplx g = cmul(cd, dgd[row]);
      g.re *= taper;
      g.im *= taper;
      for (col = 0; col < 2; col++) m->channel_h[k][row][col] = cmul(g, m->sop_init[row][col]);
    }

    /* SOP2 after the DGD */
    if (m->jones_sop) {
      kd_cplx inner[2][2];
      memcpy(inner, m->channel_h[k], sizeof(inner));
      for (row = 0; row < 2; row++)
        for (col = 0; col < 2; col++) {
          kd_cplx t0 = cmul(m->jones[1][row][0], inner[0][col]);
          kd_cplx t1 = cmul(m->jones[1][row][1], inner[1][col]);
          m->channel_h[k][row][col].re = t0.re + t1.re;
          m->channel_h[k][row][col].im = t0.im + t1.im;
        }
    }
  }
}

/* CHANNEL OUTPUT GRID
 * Overlap-save on the grid, keeping the middle half of each block because the filter is
 * centred on zero delay. */
void kd_channel_fill(kd_model_t *m, long long upto) {
  if (!m->channel_filtered) {
    kd_tx_grid_fill(m, upto);
    while (m->rx_made < upto) {
      long long n = m->rx_made;
      kd_cplx in[2];
      kd_cplx x0 = m->tx_grid[0][n & (KD_GRID_RING - 1)];
      kd_cplx x1 = m->tx_grid[1][n & (KD_GRID_RING - 1)];
      int a;
      for (a = 0; a < 2; a++) {
        kd_cplx t0 = cmul(m->sop_init[a][0], x0);
        kd_cplx t1 = cmul(m->sop_init[a][1], x1);
        in[a].re = t0.re + t1.re;
        in[a].im = t0.im + t1.im;
      }
      apply_time_varying(m, n, in);
      m->rx_made++;
    }
    return;
  }

  while (m->rx_made < upto) {
    int size = m->fft_size;
    int lead = size / 4;
    long long start = m->rx_made - lead;
    int pol;
    int k;
    int i;

    kd_tx_grid_fill(m, start + size);
    for (pol = 0; pol < 2; pol++) {
      for (i = 0; i < size; i++) {
        long long n = start + i;
        if (n < 0) {
          m->fft_buf[pol][i].re = 0.0;
          m->fft_buf[pol][i].im = 0.0;
        } else {
          m->fft_buf[pol][i] = m->tx_grid[pol][n & (KD_GRID_RING - 1)];
        }
      }
      kd_fft(m->fft_buf[pol], size, m->fft_twiddle, 0);
    }
    for (k = 0; k < size; k++) {
      kd_cplx x0 = m->fft_buf[0][k];
      kd_cplx x1 = m->fft_buf[1][k];
      kd_cplx a0 = cmul(m->channel_h[k][0][0], x0);
      kd_cplx a1 = cmul(m->channel_h[k][0][1], x1);
      kd_cplx b0 = cmul(m->channel_h[k][1][0], x0);
      kd_cplx b1 = cmul(m->channel_h[k][1][1], x1);
      m->fft_buf[0][k].re = a0.re + a1.re;
      m->fft_buf[0][k].im = a0.im + a1.im;
      m->fft_buf[1][k].re = b0.re + b1.re;
      m->fft_buf[1][k].im = b0.im + b1.im;
    }
    kd_fft(m->fft_buf[0], size, m->fft_twiddle, 1);
    kd_fft(m->fft_buf[1], size, m->fft_twiddle, 1);
    for (i = 0; i < m->fft_keep; i++) {
      kd_cplx in[2];
      in[0] = m->fft_buf[0][lead + i];
      in[1] = m->fft_buf[1][lead + i];
      apply_time_varying(m, m->rx_made, in);
      m->rx_made++;
    }
  }
}
