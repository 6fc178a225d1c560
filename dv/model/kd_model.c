#define _POSIX_C_SOURCE 199309L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "kd_model.h"
#include "kd_model_int.h"

#define KD_PI 3.14159265358979323846

/* CONFIGURATION */
void kd_model_defaults(kd_model_t *m) {
  memset(m, 0, sizeof(*m));
  m->p = 16;
  m->esn0_db = 99.0;
  m->clock_ppm = 20.0;
  m->clock_phase = 0.3;
  m->adc_rms = 30.0;
  m->mimo_shift = 7;
}

int kd_model_configure(kd_model_t *m, const char *key, double value) {
  static const char *const dc_keys[4] = {"dc_xi", "dc_xq", "dc_yi", "dc_yq"};
  static const char *const skew_keys[4] = {"skew_xi", "skew_xq", "skew_yi", "skew_yq"};
  int lane;

  if (!strcmp(key, "p")) m->p = (int)value;
  else if (!strcmp(key, "mode_16qam")) m->mode_16qam = value != 0.0;
  else if (!strcmp(key, "seed")) m->seed = (uint32_t)(long long)value;
  else if (!strcmp(key, "esn0_db")) m->esn0_db = value;
  else if (!strcmp(key, "cd_ps_nm")) m->cd_ps_nm = value;
  else if (!strcmp(key, "dgd_ps")) m->dgd_ps = value;
  else if (!strcmp(key, "sop_theta_deg")) m->sop_theta_deg = value;
  else if (!strcmp(key, "sop_phi_deg")) m->sop_phi_deg = value;
  else if (!strcmp(key, "sop_rate_rad_s")) m->sop_rate_rad_s = value;
  else if (!strcmp(key, "pdl_db")) m->pdl_db = value;
  else if (!strcmp(key, "linewidth_hz")) m->linewidth_hz = value;
  else if (!strcmp(key, "fo_hz")) m->fo_hz = value;
  else if (!strcmp(key, "fo_rate_hz_s")) m->fo_rate_hz_s = value;
  else if (!strcmp(key, "burst_symbols")) m->burst_symbols = value;
  else if (!strcmp(key, "burst_rad")) m->burst_request = value;
  else if (!strcmp(key, "burst_delay")) m->burst_delay = value;
  else if (!strcmp(key, "phase_rad")) m->phase_rad = value;
  else if (!strcmp(key, "clock_ppm")) m->clock_ppm = value;
  else if (!strcmp(key, "clock_phase")) m->clock_phase = value;
  else if (!strcmp(key, "adc_rms")) m->adc_rms = value;
  else if (!strcmp(key, "iq_gain_db")) m->iq_gain_db = value;
  else if (!strcmp(key, "iq_phase_deg")) m->iq_phase_deg = value;
  else if (!strcmp(key, "sf_phase")) m->sf_phase = (long long)value;
  else if (!strcmp(key, "mimo_shift")) m->mimo_shift = (int)value;
  else if (!strcmp(key, "tap_shift")) m->tap_shift = (int)value;
  else if (!strcmp(key, "tap_design")) m->tap_design = (int)value;
  else if (!strcmp(key, "blank")) m->blank = value != 0.0;
  else if (!strcmp(key, "sop_jump_deg")) m->sop_jump_deg = value;
  else if (!strcmp(key, "sop_axis")) m->sop_axis = (int)value;
  else if (!strcmp(key, "jones_sop")) m->jones_sop = value != 0.0;
  else if (!strncmp(key, "sop", 3) && (key[3] == '1' || key[3] == '2') && key[4] == '_' &&
           (key[5] == '0' || key[5] == '1') && (key[6] == '0' || key[6] == '1') &&
           (!strcmp(key + 7, "_re") || !strcmp(key + 7, "_im"))) {
    kd_cplx *entry = &m->jones[key[3] - '1'][key[5] - '0'][key[6] - '0'];
    if (key[8] == 'r') entry->re = value;
    else entry->im = value;
  } else {
    for (lane = 0; lane < 4; lane++) {
      if (!strcmp(key, dc_keys[lane])) {
        m->dc[lane] = value;
        return 0;
      }
      if (!strcmp(key, skew_keys[lane])) {
        m->skew[lane] = value;
        return 0;
      }
    }
    return -1;
  }
  return 0;
}

/* Noise and ADC gain follow esn0_db and adc_rms, so they are refreshed when either changes. */
static void update_levels(kd_model_t *m) {
  double esn0 = pow(10.0, m->esn0_db / 10.0);
  m->noise_sigma = m->esn0_db >= 99.0 ? 0.0 : sqrt(0.5 / (esn0 * m->sample_period));
  m->lane_gain = m->adc_rms / sqrt(0.5 + m->noise_sigma * m->noise_sigma);
}

void kd_model_init(kd_model_t *m) {
  int pol;

  m->s = 5 * m->p / 4;
  m->symbol_rate = m->p * 384e6;
  m->sample_period = 0.8;
  m->fo_rad = 2.0 * KD_PI * m->fo_hz / m->symbol_rate;
  m->fo_rate = 2.0 * KD_PI * m->fo_rate_hz_s / (m->symbol_rate * m->symbol_rate);
  m->fo_base_t = 0.0;
  m->fo_base_phase = 0.0;
  m->burst_t = 0.0;
  m->burst_len = 1.0;
  m->burst_rad = 0.0;
  m->burst_done = 0.0;
  m->pn_var = 2.0 * KD_PI * m->linewidth_hz / m->symbol_rate;
  m->dgd_t = m->dgd_ps * 1e-12 * m->symbol_rate;
  m->sop_rate_t = m->sop_rate_rad_s / m->symbol_rate;
  update_levels(m);

  for (pol = 0; pol < 2; pol++) {
    m->sym_bits[pol] = (unsigned char *)calloc(KD_SYM_RING, 1);
    m->sym_value[pol] = (kd_cplx *)calloc(KD_SYM_RING, sizeof(kd_cplx));
    m->tx_grid[pol] = (kd_cplx *)calloc(KD_GRID_RING, sizeof(kd_cplx));
    m->rx_grid[pol] = (kd_cplx *)calloc(KD_GRID_RING, sizeof(kd_cplx));
  }

  kd_tx_init(m);
  kd_channel_init(m);
  m->sop_angle_base = 0.0;
  m->sop_grid_base = 0;
  kd_channel_sop_jump(m, m->sop_jump_deg);

  m->t_next = m->clock_phase * m->sample_period;
  m->t_last = -1.0;
  m->clkctl_hist[0] = m->clkctl_hist[1] = m->clkctl_hist[2] = 0;
  m->words = 0;
  m->pn_phase = 0.0;
  m->pn_time = 0.0;
  kd_rng_seed(&m->rng_noise, m->seed, 1);
  kd_rng_seed(&m->rng_phase, m->seed, 2);
  m->started = 1;
}

/* Frees the buffers and keeps the configuration, so the model can start again. */
void kd_model_release(kd_model_t *m) {
  int pol;
  for (pol = 0; pol < 2; pol++) {
    free(m->sym_bits[pol]);
    free(m->sym_value[pol]);
    free(m->tx_grid[pol]);
    free(m->rx_grid[pol]);
    free(m->fft_buf[pol]);
    m->sym_bits[pol] = NULL;
    m->sym_value[pol] = NULL;
    m->tx_grid[pol] = NULL;
    m->rx_grid[pol] = NULL;
    m->fft_buf[pol] = NULL;
  }
  free(m->fft_twiddle);
  free(m->channel_h);
  m->fft_twiddle = NULL;
  m->channel_h = NULL;
  m->started = 0;
}

/* INTERPOLATION
 * Six-point Lagrange on the 8x grid, nodes -2..3 around floor(8t). */
static void interp_field(kd_model_t *m, double t, kd_cplx out[2]) {
  static const double denom[KD_INTERP_POINTS] = {-120.0, 24.0, -12.0, 12.0, -24.0, 120.0};
  double u = t * KD_OVERSAMPLE;
  double base = floor(u);
  double mu = u - base;
  long long n0 = (long long)base;
  double weight[KD_INTERP_POINTS];
  double prefix[KD_INTERP_POINTS + 1];
  double suffix[KD_INTERP_POINTS + 1];
  int k;
  int pol;

  kd_channel_fill(m, n0 + 4);

  prefix[0] = 1.0;
  for (k = 0; k < KD_INTERP_POINTS; k++) prefix[k + 1] = prefix[k] * (mu - (k - 2));
  suffix[KD_INTERP_POINTS] = 1.0;
  for (k = KD_INTERP_POINTS - 1; k >= 0; k--) suffix[k] = suffix[k + 1] * (mu - (k - 2));
  for (k = 0; k < KD_INTERP_POINTS; k++) weight[k] = prefix[k] * suffix[k + 1] / denom[k];

  for (pol = 0; pol < 2; pol++) {
    double re = 0.0;
    double im = 0.0;
    for (k = 0; k < KD_INTERP_POINTS; k++) {
      long long n = n0 - 2 + k;
      const kd_cplx *x;
      if (n < 0) continue;
      x = &m->rx_grid[pol][n & (KD_GRID_RING - 1)];
      re += weight[k] * x->re;
      im += weight[k] * x->im;
    }
    out[pol].re = re;
    out[pol].im = im;
  }
}

/* Field at the receiver at time t: channel output, carrier offset, phase noise and phase. */
void kd_rx_field(kd_model_t *m, double t, kd_cplx out[2]) {
  double phase = kd_carrier_phase(m, t) + m->pn_phase + m->phase_rad;
  double c = cos(phase);
  double s = sin(phase);
  int pol;
  interp_field(m, t, out);
  for (pol = 0; pol < 2; pol++) {
    double re = out[pol].re * c - out[pol].im * s;
    double im = out[pol].re * s + out[pol].im * c;
    out[pol].re = re;
    out[pol].im = im;
  }
}

static int quantize(double v) {
  double r = floor(v + 0.5);
  if (r > 127.0) return 127;
  if (r < -128.0) return -128;
  return (int)r;
}

/* SYNTHESIZER AND ADC */
void kd_model_make_word(kd_model_t *m, int clkctl) { kd_model_make_word_real(m, (double)clkctl); }

/* The double-precision receiver drives a control word with fraction bits. */
void kd_model_make_word_real(kd_model_t *m, double clkctl) {
  double period;
  double q_gain = pow(10.0, m->iq_gain_db / 20.0);
  double q_cos = cos(m->iq_phase_deg * KD_PI / 180.0);
  double q_sin = sin(m->iq_phase_deg * KD_PI / 180.0);
  int index;

  m->clkctl_hist[2] = m->clkctl_hist[1];
  m->clkctl_hist[1] = m->clkctl_hist[0];
  m->clkctl_hist[0] = clkctl;
  period = m->sample_period * (1.0 + m->clock_ppm * 1e-6 - m->clkctl_hist[1] * (1.0 / 16777216.0));

  for (index = 0; index < m->s; index++) {
    double t = m->t_next;
    kd_cplx field[2];
    double lane_value[4];
    int pol;
    int lane;

    if (m->pn_var > 0.0 && t > m->pn_time) {
      m->pn_phase += sqrt(m->pn_var * (t - m->pn_time)) * kd_rng_gauss(&m->rng_phase);
      m->pn_time = t;
    }

    kd_rx_field(m, t, field);
    for (pol = 0; pol < 2; pol++) {
      double noise_re = m->noise_sigma * kd_rng_gauss(&m->rng_noise);
      double noise_im = m->noise_sigma * kd_rng_gauss(&m->rng_noise);
      double skew_i = m->skew[2 * pol];
      double skew_q = m->skew[2 * pol + 1];
      double i_value = field[pol].re;
      double q_value = field[pol].im;

      /* skewed lanes see the field at their own time, with the same noise draw */
      if (skew_i != 0.0 || skew_q != 0.0) {
        kd_cplx shifted[2];
        kd_rx_field(m, t - skew_i * m->sample_period, shifted);
        i_value = shifted[pol].re;
        kd_rx_field(m, t - skew_q * m->sample_period, shifted);
        q_value = shifted[pol].im;
      }
      i_value += noise_re;
      q_value += noise_im;
      lane_value[2 * pol] = i_value;
      lane_value[2 * pol + 1] = q_gain * (q_value * q_cos + i_value * q_sin);

      m->field[pol][index].re = field[pol].re + noise_re;
      m->field[pol][index].im = field[pol].im + noise_im;
    }
    m->field_time[index] = t;

    for (lane = 0; lane < 4; lane++)
      m->adc[lane][index] = m->blank ? 0 : quantize(m->lane_gain * lane_value[lane] + m->dc[lane]);

    m->t_last = t;
    m->t_next = t + period;
  }
  m->words++;
}

/* DPI INSTANCE */
static kd_model_t model;
static int model_configured;

static void ensure_defaults(void) {
  if (!model_configured) {
    kd_model_defaults(&model);
    model_configured = 1;
  }
}

void kd_model_set(const char *key, double value) {
  ensure_defaults();
  if (kd_model_configure(&model, key, value) != 0) {
    fprintf(stderr, "kd_model: unknown key %s\n", key);
    return;
  }
  if (model.started) {
    if (!strcmp(key, "esn0_db") || !strcmp(key, "adc_rms")) update_levels(&model);
    if (!strcmp(key, "fo_hz") || !strcmp(key, "fo_rate_hz_s")) kd_carrier_retune(&model);
    if (!strcmp(key, "burst_rad")) kd_carrier_burst(&model);
    if (!strcmp(key, "linewidth_hz")) model.pn_var = 2.0 * KD_PI * value / model.symbol_rate;
    if (!strcmp(key, "sop_rate_rad_s")) kd_channel_sop_rate(&model, value);
    if (!strcmp(key, "sop_jump_deg")) kd_channel_sop_jump(&model, value);
  }
}

void kd_model_start(void) {
  ensure_defaults();
  if (model.started) kd_model_release(&model);
  if (model.p < 16 || model.p > 128 || (model.p & (model.p - 1))) {
    fprintf(stderr, "kd_model: p must be 16, 32, 64 or 128\n");
    model.p = 16;
  }
  kd_model_init(&model);
}

double kd_model_get(const char *key) {
  if (!strcmp(key, "t")) return model.t_last;
  if (!strcmp(key, "period_ppm"))
    return model.clock_ppm - model.clkctl_hist[1] * (1e6 / 16777216.0);
  if (!strcmp(key, "clkctl_lock")) return model.clock_ppm * 1e-6 * 16777216.0;
  if (!strcmp(key, "symbol_rate")) return model.symbol_rate;
  if (!strcmp(key, "esn0_linear")) return pow(10.0, model.esn0_db / 10.0);
  if (!strcmp(key, "noise_sigma")) return model.noise_sigma;
  if (!strcmp(key, "lane_gain")) return model.lane_gain;
  if (!strcmp(key, "fo_rad")) return kd_carrier_rad_now(&model);
  if (!strcmp(key, "carrier_phase")) return kd_carrier_phase(&model, model.t_last);
  fprintf(stderr, "kd_model: unknown value %s\n", key);
  return 0.0;
}

void kd_model_step(int clkctl) {
  if (!model.started) kd_model_start();
  kd_model_make_word(&model, clkctl);
}

int kd_model_adc(int lane, int index) {
  if (lane < 0 || lane > 3 || index < 0 || index >= model.s) return 0;
  return model.adc[lane][index];
}

int kd_model_tx_bits(int pol, long long symbol_index) {
  if (!model.started || pol < 0 || pol > 1) return -1;
  if (symbol_index < 0 || symbol_index >= model.sym_made) return -1;
  if (symbol_index < model.sym_made - KD_SYM_RING) return -1;
  return model.sym_bits[pol][symbol_index & (KD_SYM_RING - 1)];
}

/* Symbols whose centre lies at or before the last sample taken. */
long long kd_model_tx_count(void) {
  if (!model.started || model.t_last < 0.0) return 0;
  return (long long)floor(model.t_last) + 1;
}

int kd_model_tx_pos(long long symbol_index) {
  if (symbol_index < 0) return -1;
  return kd_sf_pos(&model, symbol_index);
}

double kd_model_wall_seconds(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}

kd_model_t *kd_model_dpi_instance(void) {
  ensure_defaults();
  return &model;
}
