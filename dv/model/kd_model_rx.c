#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model.h"
#include "kd_model_int.h"
#include "kd_model_rx.h"

#define RX_PI 3.14159265358979323846
#define RX_TWO_PI (2.0 * RX_PI)
#define RX_NCO_TURN 16777216.0

/* SIZES AND RINGS */
#define RX_MAX_P 128
#define RX_MAX_N (2 * RX_MAX_P)
#define RX_BLOCK 16
#define RX_WINDOW_BEFORE 8
#define RX_RESAMP_PHASES 8
#define RX_RESAMP_TAPS 16
#define RX_SAMPLE_RING 1024
#define RX_HALF_RING 2048
#define RX_SYMBOL_RING 65536
#define RX_WORD_RING 256
#define RX_PENDING 64

/* LOOP DELAYS IN CLOCKS
 * ADC word to its detector error on the control-word port (ingest 12, bins 15, detector and
 * loop 25), the fine phase seen by the interpolator (three words older than the data word),
 * the frequency estimate to the increment, and the tap-update delay. */
#define RX_TED_TO_PORT 52
#define RX_MU_LAG 3
#define RX_FOE_LAG 24
#define RX_FOE_COARSE_LAG 14
#define RX_UPDATE_DELAY 44

/* CMA START
 * Clocks of the start measure at the head of CMA, the words of it that the start load reads,
 * the clock of the start load and the first clock that adapts, as the sequencer gives them. */
#define RX_START_CLOCKS 64
#define RX_START_WORDS (RX_START_CLOCKS - 1)
#define RX_START_LOAD 69
#define RX_START_RUN 81
#define RX_START_PAIRS 16

/* NOISE ESTIMATE */
#define RX_RADIAL_MARGIN 1.125

/* TRAINING SEARCH
 * Energy a detection window or a fine window needs, 2,048 in the 6-bit units of kd_frame. */
#define RX_TRAIN_ENERGY_FLOOR 8388608.0

/* SEQUENCER */
enum { SEQ_IDLE, SEQ_TIMING, SEQ_CMA, SEQ_FOE, SEQ_FRAME, SEQ_DD };
enum { MODE_CMA, MODE_RDE, MODE_PILOT, MODE_DD };
enum { FRAME_SEARCH, FRAME_FINE, FRAME_CONFIRM, FRAME_LOCKED };

/* REGISTER DEFAULTS */
#define RX_TIMING_KP 6
#define RX_TIMING_KI 8
#define RX_TIMING_KP_REDUCED 6
#define RX_TIMING_KI_REDUCED 9
#define RX_MU_CMA 4
#define RX_MU_RDE 4
#define RX_MU_PILOT 2
#define RX_MU_DD 3
#define RX_MU_CMA_TRACK 8
#define RX_CMA_GEAR 4096
#define RX_CMA_RATE_OFFSET 7
#define RX_CMA_RATE_LEAK 8
#define RX_LEAK_SHIFT 15
#define RX_RATE_SHIFT 13
#define RX_RATE_LEAK 11
#define RX_COG_SHIFT 8
#define RX_COG_LIMIT 8388608.0
#define RX_FOE_KP 14
#define RX_FOE_KI 14

typedef struct {
  double re;
  double im;
} cplx;

static cplx cmul(cplx a, cplx b) {
  cplx r = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  return r;
}

static cplx cmulc(cplx a, cplx b) {
  cplx r = {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
  return r;
}

static cplx cadd(cplx a, cplx b) {
  cplx r = {a.re + b.re, a.im + b.im};
  return r;
}

static cplx csub(cplx a, cplx b) {
  cplx r = {a.re - b.re, a.im - b.im};
  return r;
}

static cplx cscale(cplx a, double s) {
  cplx r = {a.re * s, a.im * s};
  return r;
}

static cplx cexpj(double angle) {
  cplx r = {cos(angle), sin(angle)};
  return r;
}

static double cabs2(cplx a) { return a.re * a.re + a.im * a.im; }

static int mod4(int v) { return ((v % 4) + 4) % 4; }

static long long mod_sf(long long v) {
  long long r = v % KD_SF_SYMBOLS;
  return r < 0 ? r + KD_SF_SYMBOLS : r;
}

/* Quadrant of a point: 0 (+,+), 1 (-,+), 2 (-,-), 3 (+,-) */
static int quadrant_of(double re, double im) {
  if (re >= 0.0) return im >= 0.0 ? 0 : 3;
  return im >= 0.0 ? 1 : 2;
}

static int quadrant_of_bits(int bits) {
  static const int table[4] = {0, 1, 3, 2};
  return table[bits & 3];
}

typedef struct {
  /* timing loop */
  int turns;
  double prev_error;
  double acc;
  double prop;
  double smooth;
  double filter;
  int lock_count;
  int locked;
  double metric_sum;
} timing_loop_t;

typedef struct {
  int state;
  long long report_start[2];  /* coarse start, -1 when none */
  long long report_word[2];
  long long peak_open[2];     /* word that opened the peak window, -1 when closed */
  double peak_value[2];
  long long peak_pos[2];
  long long ignore_until[2];
  long long expect_pol[2];    /* expected training start of the fine search, per output */
  cplx halves[2];             /* half correlation at the expected start, per output */
  int misses;
  long long origin;
  int pos_valid;
  long long stamp_word;       /* first word stamped with a position */
  int swap;
  int conj;
  int quadrant_sent;
  double csum[2][2];          /* running half correlation, re and im */
  double esum[2];
} frame_t;

typedef struct {
  kd_rx_config cfg;
  kd_model_t *model;
  int p;
  int s;
  int n;
  int overlap;
  int blocks;                 /* 16-symbol blocks per word */

  /* ingest and cdcomp */
  double input_scale;
  cplx history[2][RX_MAX_N];
  cplx coef[RX_MAX_N];
  kd_cplx twiddle[RX_MAX_N];
  cplx bins[2][RX_MAX_N];
  cplx cd_out[2][RX_SAMPLE_RING];

  /* timing */
  int lag;
  int first_bin;
  int last_bin;
  int window;
  int taper;  /* partner is bin k - lag less bin k - lag + 1 */
  double bias_turns;
  int pn;
  int timing_kp;              /* TIMING.KP_SHIFT and KI_SHIFT at their reset values */
  int timing_ki;
  cplx corr_hist[16][4];      /* last WINDOW blocks of the four correlations */
  timing_loop_t loop;
  double port_word[RX_WORD_RING];  /* control word once the error of word w is in */
  double mu_word[RX_WORD_RING];
  double resamp[RX_RESAMP_PHASES][RX_RESAMP_TAPS];
  cplx resampled[2][RX_SAMPLE_RING];
  cplx half[2][RX_HALF_RING];

  /* mimo and adapt */
  double taps[2][2][KD_NTAP][2];   /* [out][in][tap][re, im], tap LSB, 1.0 = 1024 */
  double filtered[2][RX_SAMPLE_RING][2];
  int align[2];
  int align_word[RX_WORD_RING][2];
  int mode_word[RX_WORD_RING];
  int run_word[RX_WORD_RING];
  int gear_word[RX_WORD_RING];
  long long cma_words;        /* CMA words that adapted since the last reload of the taps */
  double rate[2][2][KD_NTAP][2];   /* tap rate of the pilot and DD updates, tap LSB per update */
  double rate_seen[2][2][KD_NTAP][2];  /* the rate as it stood one clock earlier, which an update adds */
  double pending[RX_PENDING][2][2][KD_NTAP][2];
  int pending_valid[RX_PENDING];
  double cog;
  int row_centre[2];          /* COG centre of each output row, in taps from tap 7 */
  double start_power[2];      /* start measure, power on the spike's T/2 parity and on the other */
  double start_stokes[3];     /* start measure, squares of the Stokes components S1, S2, S3 */
  int start_shift;            /* spike moved one tap earlier by the last start load */
  int adapt_enable;
  double change_taps[2][2][KD_NTAP][2];  /* rounded taps at the start of the tap-change span */

  /* foe */
  double phi0;                /* NCO steps */
  double freq;
  double foe_prop;
  double inc_word[RX_WORD_RING];
  double phi_word[RX_WORD_RING];
  double estimate[RX_WORD_RING];
  long long estimate_from;    /* estimates of earlier words are dropped */
  long long load_word;        /* word that takes the coarse estimate, -1 when none */
  double load_value;

  /* cpr */
  int quad_state[2];
  int raw_last[2];
  int pilot_state[2];
  int candidate[2];
  int armed;
  int raw[2][RX_WORD_RING][RX_BLOCK];   /* raw estimate of block b of word w */
  int unwrapped[2][RX_WORD_RING][RX_BLOCK];
  long long slips;

  /* symbol rings by stream count */
  cplx *mimo_out[2];
  cplx *foe_out[2];
  cplx *cpr_out[2];

  frame_t frame;

  /* convergence test of kd_ctrl_converge on the MIMO output */
  long long converge_words;
  double converge_mean[2];
  double converge_spread[2];
  double converge_power[2];
  double converge_next[2];
  long long converge_time;

  /* sequencer */
  int seq;
  long long seq_time;
  int reacqs;
  long long done_clock;
  int tap_shift;
  long long lock_wait_start;

  /* BER count */
  long long count_start;
  long long count_offset;     /* transmitted index minus stream count */
  long long count_words;
  long long count_bits;
  long long count_errors;
  long long pol_errors[2];    /* by transmitted polarization */
  long long window_errors[2];
  double error_power;         /* against the transmitted grid point, for the MER */
  double llr_scale;           /* LLR.SCALE of the accuracy tests, 4 steps per nat */
  long long erasure_bits;
  long long erasure_errors;
  double mu_sum;              /* fine phase and control word over the count */
  double mu_square;
  double port_sum;
  double port_square;
  double signal_power;

  /* noise estimate, pilots of the current superframe per phase-search output */
  cplx pilot_cpr[2][KD_NPILOT];
  cplx pilot_foe[2][KD_NPILOT];
  int pilot_ref[2][KD_NPILOT];
  int pilot_count[2];
  long long snr_frames;
  double snr_sum[KD_RX_SNR_KINDS][2];
  int turn_last[2];
  int turn_before[2];         /* turn of the pilot before the last */
  int turn_run[2];            /* pilots in the group in progress */
  int turn_seen[2];           /* pilots since the start, up to 2 */
  int turn_group_changes[2];
  int turn_group_lone[2];
  long long turn_pilots[2];
  long long turn_wrong[2];
  long long turn_groups[2];
  long long turn_changes[2][KD_RX_AGREE_GROUP + 1];
  long long turn_lone[2][KD_RX_AGREE_GROUP + 1];

  /* training and pilot tables from the model */
  int train_bits[2][KD_TRAIN_HALF];
  int pilot_bits[2][KD_NPILOT];
  int train_step[2][KD_TRAIN_LEN];
} rx_t;

void kd_rx_defaults(kd_rx_config *config) {
  memset(config, 0, sizeof(*config));
  config->p = 128;
  config->mode_16qam = 1;
  config->seed = 1;
  config->esn0_db = 14.0;
  config->symbols = 1LL << 20;
  config->settle_words = -1;
  config->mu_shift[MODE_CMA] = RX_MU_CMA;
  config->mu_shift[MODE_RDE] = RX_MU_RDE;
  config->mu_shift[MODE_PILOT] = RX_MU_PILOT;
  config->mu_shift[MODE_DD] = RX_MU_DD;
  config->mu_cma_track = RX_MU_CMA_TRACK;
  config->cma_gear = RX_CMA_GEAR;
  config->leak_shift = RX_LEAK_SHIFT;
  config->rate_shift = RX_RATE_SHIFT;
  config->rate_leak = RX_RATE_LEAK;
  config->cog_shift = RX_COG_SHIFT;
  config->clock_phase = -1.0;
}

/* RESAMPLER TABLE
 * Kaiser-windowed sinc of 128 taps with the cutoff at half the input rate, split into eight
 * phases that each sum to one. */
static double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  int k;
  for (k = 1; k < 60; k++) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

static void make_resampler(rx_t *rx) {
  const int length = RX_RESAMP_PHASES * RX_RESAMP_TAPS;
  const double attenuation = 48.0;
  double beta = 0.5842 * pow(attenuation - 21.0, 0.4) + 0.07886 * (attenuation - 21.0);
  double centre = 0.5 * (length - 1);
  int phase;
  int tap;

  for (phase = 0; phase < RX_RESAMP_PHASES; phase++) {
    double sum = 0.0;
    for (tap = 0; tap < RX_RESAMP_TAPS; tap++) {
      int index = phase + RX_RESAMP_PHASES * tap;
      double arg = (index - centre) / RX_RESAMP_PHASES;
      double sinc = fabs(arg) < 1e-12 ? 1.0 : sin(RX_PI * arg) / (RX_PI * arg);
      double ratio = (index - centre) / centre;
      double window = bessel_i0(beta * sqrt(1.0 - ratio * ratio)) / bessel_i0(beta);
      rx->resamp[phase][tap] = sinc * window;
      sum += rx->resamp[phase][tap];
    }
    for (tap = 0; tap < RX_RESAMP_TAPS; tap++) rx->resamp[phase][tap] /= sum;
  }
}

/* SETUP */
static void timing_table(rx_t *rx) {
  static const int table[4][6] = {{16, 26, 10, 15, 16, 1},
                                  {32, 51, 20, 31, 8, 0},
                                  {64, 102, 40, 62, 4, 0},
                                  {128, 205, 81, 124, 2, 0}};
  double delta;
  double centre;
  double bias;
  int row;
  for (row = 0; row < 4; row++) {
    if (table[row][0] != rx->p) continue;
    rx->lag = table[row][1];
    rx->first_bin = table[row][2];
    rx->last_bin = table[row][3];
    rx->window = table[row][4];
    rx->taper = table[row][5];
  }
  delta = rx->lag - 1.6 * rx->p;
  centre = rx->taper ? rx->n / 2.0 : (rx->n - 1) / 2.0;
  bias = 2.0 * (0.35 - 0.3 * rx->p - delta * centre / rx->n);
  rx->bias_turns = bias - floor(bias);
  rx->pn = 0;
  while ((128 >> rx->pn) > rx->p) rx->pn++;
  rx->timing_kp = rx->p == 16 ? RX_TIMING_KP_REDUCED : RX_TIMING_KP;
  rx->timing_ki = rx->p == 16 ? RX_TIMING_KI_REDUCED : RX_TIMING_KI;
  if (rx->cfg.timing_kp > 0) rx->timing_kp = rx->cfg.timing_kp;
  if (rx->cfg.timing_ki > 0) rx->timing_ki = rx->cfg.timing_ki;
}

static void cd_coefficients(rx_t *rx) {
  const double lambda = 1550e-9;
  const double light = 299792458.0;
  double k_cd = RX_PI * lambda * lambda / light;
  double d = (rx->cfg.cd_ps_nm + rx->cfg.cd_error_ps_nm) * 1e-3;
  int k;
  for (k = 0; k < rx->n; k++) {
    double f = (k < rx->n / 2 ? k : k - rx->n) * 240e6;
    rx->coef[k] = cexpj(-k_cd * d * f * f);
  }
}

static void clear_rate(rx_t *rx) {
  memset(rx->rate, 0, sizeof(rx->rate));
  memset(rx->rate_seen, 0, sizeof(rx->rate_seen));
}

static void centre_spike(rx_t *rx) {
  rx->cma_words = 0;
  clear_rate(rx);
  memset(rx->taps, 0, sizeof(rx->taps));
  rx->taps[0][0][KD_TAP_CENTRE][0] = 1024.0;
  rx->taps[1][1][KD_TAP_CENTRE][0] = 1024.0;
  rx->start_power[0] = rx->start_power[1] = 0.0;
  memset(rx->start_stokes, 0, sizeof(rx->start_stokes));
}

/* CMA START
 * The timing loop settles with the T/2 samples on the symbol grid, but either parity may carry
 * the symbol centres. The centres hold more power than the points between symbols, so the
 * spike moves one tap earlier when its own parity holds less. The Stokes vector of the samples
 * spreads least along the axis of the transmitted polarizations, so the start set is turned
 * onto the coordinate axis (S1, S2 or S3) of least spread, which keeps CMA from starting with
 * each output an even mix of both. */
static cplx half_at(const rx_t *rx, int pol, long long index);

static void start_measure(rx_t *rx, long long w) {
  int pair;
  int pol;
  for (pair = 0; pair < RX_START_PAIRS; pair++)
    for (pol = 0; pol < 2; pol++) {
      long long index = 2LL * rx->p * w + 2 * pair;
      rx->start_power[0] += cabs2(half_at(rx, pol, index));
      rx->start_power[1] += cabs2(half_at(rx, pol, index + 1));
    }
  for (pair = 0; pair < 2 * RX_START_PAIRS; pair++) {
    long long index = 2LL * rx->p * w + pair;
    cplx x = half_at(rx, 0, index);
    cplx y = half_at(rx, 1, index);
    cplx cross = cmulc(x, y);
    double s1 = cabs2(x) - cabs2(y);
    rx->start_stokes[0] += s1 * s1;
    rx->start_stokes[1] += 4.0 * cross.re * cross.re;
    rx->start_stokes[2] += 4.0 * cross.im * cross.im;
  }
}

/* Rows of the start set at tap t for each axis, scaled by 1024: the X row takes (x + y) or
 * (x - jy) and the Y row (y - x) or (y - jx), each weighed by 1/sqrt(2). */
static void start_load(rx_t *rx) {
  double ratio = rx->start_power[0] > 0.0 ? rx->start_power[1] / rx->start_power[0] : 0.0;
  double weight = 1024.0 * sqrt(0.5);
  int axis = 0;
  int t;
  rx->start_shift = rx->start_power[1] > rx->start_power[0];
  if (rx->start_stokes[2] < rx->start_stokes[0] && rx->start_stokes[2] < rx->start_stokes[1]) axis = 2;
  else if (rx->start_stokes[1] < rx->start_stokes[0]) axis = 1;
  centre_spike(rx);
  t = KD_TAP_CENTRE - rx->start_shift;
  rx->taps[0][0][KD_TAP_CENTRE][0] = rx->taps[1][1][KD_TAP_CENTRE][0] = 0.0;
  rx->taps[0][0][t][0] = rx->taps[1][1][t][0] = axis ? weight : 1024.0;
  if (axis == 1) {
    rx->taps[0][1][t][0] = weight;
    rx->taps[1][0][t][0] = -weight;
  } else if (axis == 2) {
    rx->taps[0][1][t][1] = -weight;
    rx->taps[1][0][t][1] = -weight;
  }
  if (rx->cfg.trace)
    printf("adapt: start spike on tap %d, odd to even power %.3f, axis S%d\n", t, ratio, axis + 1);
}

static void static_taps(rx_t *rx) {
  int out_pol;
  int in_pol;
  int tap;
  rx->model->tap_design = 1;
  rx->model->tap_shift = rx->tap_shift;
  clear_rate(rx);
  for (out_pol = 0; out_pol < 2; out_pol++)
    for (in_pol = 0; in_pol < 2; in_pol++)
      for (tap = 0; tap < KD_NTAP; tap++) {
        kd_cplx value = kd_static_tap_value(rx->model, out_pol, in_pol, tap);
        if (rx->cfg.round_taps) {
          value.re = floor(value.re + 0.5);
          value.im = floor(value.im + 0.5);
          value.re = value.re > 2047.0 ? 2047.0 : (value.re < -2048.0 ? -2048.0 : value.re);
          value.im = value.im > 2047.0 ? 2047.0 : (value.im < -2048.0 ? -2048.0 : value.im);
        }
        rx->taps[out_pol][in_pol][tap][0] = value.re;
        rx->taps[out_pol][in_pol][tap][1] = value.im;
      }
}

static void known_tables(rx_t *rx) {
  int pol;
  int k;
  for (pol = 0; pol < 2; pol++) {
    for (k = 0; k < KD_TRAIN_HALF; k++) rx->train_bits[pol][k] = rx->model->train_bits[pol][k] & 3;
    for (k = 0; k < KD_NPILOT; k++) rx->pilot_bits[pol][k] = rx->model->pilot_bits[pol][k] & 3;
    for (k = 1; k < KD_TRAIN_LEN; k++)
      rx->train_step[pol][k] = mod4(quadrant_of_bits(rx->train_bits[pol][k % KD_TRAIN_HALF]) -
                                    quadrant_of_bits(rx->train_bits[pol][(k - 1) % KD_TRAIN_HALF]));
  }
}

/* Bits c0, c1 of a known symbol at superframe position pos, or -1 for data */
static int known_bits_at(const rx_t *rx, int pol, long long pos) {
  if (pos < KD_TRAIN_LEN) return rx->train_bits[pol][pos % KD_TRAIN_HALF];
  if (pos % KD_PILOT_SPACING == 0) return rx->pilot_bits[pol][(pos - KD_TRAIN_LEN) / KD_PILOT_SPACING];
  return -1;
}

/* TIMING LOOP */
static void timing_restart(timing_loop_t *loop) {
  double metric_sum = loop->metric_sum;
  memset(loop, 0, sizeof(*loop));
  loop->filter = 33554431.0 / 32.0;
  loop->metric_sum = metric_sum;
}

static void timing_update(rx_t *rx, double error) {
  timing_loop_t *loop = &rx->loop;
  double err;
  double magnitude;
  double length;

  if (!loop->locked) {
    if (loop->prev_error > 16384.0 && error < -16384.0) loop->turns++;
    if (loop->prev_error < -16384.0 && error > 16384.0) loop->turns--;
    if (loop->turns > 3) loop->turns = 3;
    if (loop->turns < -3) loop->turns = -3;
  }
  loop->prev_error = error;

  err = loop->turns * 65536.0 + error + rx->cog / 512.0;
  loop->acc += err * ldexp(1.0, rx->pn - rx->timing_ki - 6);
  loop->prop = err * ldexp(1.0, rx->pn - rx->timing_kp);
  loop->smooth += err - loop->smooth / 32.0;
  magnitude = fabs(err);
  /* lock filter of 32 updates, and of 16 detector windows (4096 / P updates) once locked */
  length = loop->locked ? 4096.0 / rx->p : 32.0;
  loop->filter += (magnitude - loop->filter) / length;

  if (loop->filter < 6554.0) {
    if (loop->lock_count < 32) loop->lock_count++;
    if (loop->lock_count == 32) loop->locked = 1;
  } else {
    loop->lock_count = 0;
    if (loop->filter >= 13107.0) loop->locked = 0;
  }
}

static double timing_word(const timing_loop_t *loop) {
  double word = loop->acc + loop->prop;
  return word > 32767.0 ? 32767.0 : (word < -32768.0 ? -32768.0 : word);
}

static double timing_mu(const timing_loop_t *loop) {
  double mu = -(loop->smooth / 32.0) / 64.0;
  return mu > 512.0 ? 512.0 : (mu < -512.0 ? -512.0 : mu);
}

/* Detector on the compensated bins of one word. Returns the error in 2^-16 of a T/2 sample, or
 * a value above 1e9 when the confidence test withholds it. */
static double timing_detector(rx_t *rx) {
  cplx sum[4] = {{0, 0}, {0, 0}, {0, 0}, {0, 0}};
  cplx det;
  double turns;
  double metric;
  double mean;
  int k;
  int f;
  int g;
  int slot;

  for (slot = rx->window - 1; slot > 0; slot--) memcpy(rx->corr_hist[slot], rx->corr_hist[slot - 1], sizeof(rx->corr_hist[0]));
  for (f = 0; f < 2; f++)
    for (g = 0; g < 2; g++) {
      cplx c = {0.0, 0.0};
      for (k = rx->first_bin; k <= rx->last_bin; k++) {
        int pair = ((k - rx->lag) % rx->n + rx->n) % rx->n;
        cplx partner = rx->bins[g][pair];
        if (rx->taper) partner = csub(partner, rx->bins[g][(pair + 1) % rx->n]);
        c = cadd(c, cmulc(rx->bins[f][k], partner));
      }
      rx->corr_hist[0][2 * f + g] = c;
    }
  for (slot = 0; slot < rx->window; slot++)
    for (k = 0; k < 4; k++) sum[k] = cadd(sum[k], rx->corr_hist[slot][k]);

  det = csub(cmul(sum[0], sum[3]), cmul(sum[1], sum[2]));
  metric = sqrt(cabs2(det));
  mean = rx->loop.metric_sum / 16.0;
  rx->loop.metric_sum += metric - rx->loop.metric_sum / 16.0;
  if (metric == 0.0 || metric < mean / 2.0) return 2e9;

  turns = atan2(det.im, det.re) / RX_TWO_PI - rx->bias_turns;
  turns -= floor(turns + 0.5);
  if (turns >= 0.5) turns -= 1.0;
  return turns * 65536.0;
}

/* FRONT END: ingest, cdcomp, timing detector, resampler and interpolator for word w */
static void front_end(rx_t *rx, long long w) {
  const kd_model_t *m = rx->model;
  kd_cplx block[RX_MAX_N];
  double error;
  double mu;
  int pol;
  int i;

  for (pol = 0; pol < 2; pol++) {
    for (i = 0; i < rx->overlap; i++) {
      block[i].re = rx->history[pol][i].re;
      block[i].im = rx->history[pol][i].im;
    }
    for (i = 0; i < rx->s; i++) {
      cplx x;
      if (rx->cfg.use_field) {
        x.re = m->field[pol][i].re * m->lane_gain * rx->input_scale;
        x.im = m->field[pol][i].im * m->lane_gain * rx->input_scale;
      } else {
        x.re = m->adc[2 * pol][i] * rx->input_scale;
        x.im = m->adc[2 * pol + 1][i] * rx->input_scale;
      }
      block[rx->overlap + i].re = x.re;
      block[rx->overlap + i].im = x.im;
    }
    for (i = 0; i < rx->overlap; i++) {
      rx->history[pol][i].re = block[rx->s + i].re;
      rx->history[pol][i].im = block[rx->s + i].im;
    }

    kd_fft(block, rx->n, rx->twiddle, 0);
    for (i = 0; i < rx->n; i++) {
      cplx bin = {block[i].re, block[i].im};
      bin = cmul(bin, rx->coef[i]);
      rx->bins[pol][i] = bin;
      block[i].re = bin.re;
      block[i].im = bin.im;
    }
    kd_fft(block, rx->n, rx->twiddle, 1);
    for (i = 0; i < rx->s; i++) {
      long long index = (long long)rx->s * w + i;
      rx->cd_out[pol][index & (RX_SAMPLE_RING - 1)].re = block[rx->overlap / 2 + i].re;
      rx->cd_out[pol][index & (RX_SAMPLE_RING - 1)].im = block[rx->overlap / 2 + i].im;
    }
  }

  /* detector and loop */
  error = timing_detector(rx);
  if (error < 1e9) timing_update(rx, error + rx->cfg.ted_trim);
  rx->port_word[w & (RX_WORD_RING - 1)] = timing_word(&rx->loop);
  rx->mu_word[w & (RX_WORD_RING - 1)] = timing_mu(&rx->loop);

  /* resampler, output m at input position 5m/8 less the group delay */
  for (pol = 0; pol < 2; pol++) {
    for (i = 0; i < 2 * rx->p; i++) {
      long long out = 2LL * rx->p * w + i;
      int phase = (int)((5 * out) % 8);
      long long base = (5 * out) / 8;
      cplx acc = {0.0, 0.0};
      int tap;
      for (tap = 0; tap < RX_RESAMP_TAPS; tap++) {
        long long index = base - tap;
        if (index < 0) continue;
        acc = cadd(acc, cscale(rx->cd_out[pol][index & (RX_SAMPLE_RING - 1)], rx->resamp[phase][tap]));
      }
      rx->resampled[pol][out & (RX_SAMPLE_RING - 1)] = acc;
    }
  }

  /* cubic Lagrange interpolator, output i at resampled position i - 2 + mu/1024 */
  mu = w >= RX_MU_LAG ? rx->mu_word[(w - RX_MU_LAG) & (RX_WORD_RING - 1)] : 0.0;
  {
    double position = mu / 1024.0;
    int back = position < 0.0;
    double t = back ? position + 1.0 : position;
    double weight[4];
    weight[0] = -t * (t - 1.0) * (t - 2.0) / 6.0;
    weight[1] = (t + 1.0) * (t - 1.0) * (t - 2.0) / 2.0;
    weight[2] = -(t + 1.0) * t * (t - 2.0) / 2.0;
    weight[3] = (t + 1.0) * t * (t - 1.0) / 6.0;
    for (pol = 0; pol < 2; pol++) {
      for (i = 0; i < 2 * rx->p; i++) {
        long long out = 2LL * rx->p * w + i;
        cplx acc = {0.0, 0.0};
        int node;
        for (node = 0; node < 4; node++) {
          long long index = out - 3 - back + node;
          if (index < 0) continue;
          acc = cadd(acc, cscale(rx->resampled[pol][index & (RX_SAMPLE_RING - 1)], weight[node]));
        }
        rx->half[pol][out & (RX_HALF_RING - 1)] = acc;
      }
    }
  }
}

/* MIMO AND ALIGNER */
static cplx half_at(const rx_t *rx, int pol, long long index) {
  cplx zero = {0.0, 0.0};
  if (index < 0) return zero;
  return rx->half[pol][index & (RX_HALF_RING - 1)];
}

static void mimo(rx_t *rx, long long w) {
  int out_pol;
  int j;
  for (out_pol = 0; out_pol < 2; out_pol++) {
    for (j = 0; j < rx->p; j++) {
      long long m = (long long)rx->p * w + j;
      double re = 0.0;
      double im = 0.0;
      int in_pol;
      int tap;
      for (in_pol = 0; in_pol < 2; in_pol++)
        for (tap = 0; tap < KD_NTAP; tap++) {
          cplx x = half_at(rx, in_pol, 2 * m + 1 - tap);
          const double *c = rx->taps[out_pol][in_pol][tap];
          re += c[0] * x.re - c[1] * x.im;
          im += c[0] * x.im + c[1] * x.re;
        }
      rx->filtered[out_pol][m & (RX_SAMPLE_RING - 1)][0] = re / 128.0;
      rx->filtered[out_pol][m & (RX_SAMPLE_RING - 1)][1] = im / 128.0;
    }
  }
  for (out_pol = 0; out_pol < 2; out_pol++) {
    rx->align_word[w & (RX_WORD_RING - 1)][out_pol] = rx->align[out_pol];
    for (j = 0; j < rx->p; j++) {
      long long stream = (long long)rx->p * w + j;
      long long m = stream - 2 - rx->align[out_pol];
      cplx y = {0.0, 0.0};
      if (m >= 0) {
        y.re = rx->filtered[out_pol][m & (RX_SAMPLE_RING - 1)][0];
        y.im = rx->filtered[out_pol][m & (RX_SAMPLE_RING - 1)][1];
      }
      rx->mimo_out[out_pol][stream & (RX_SYMBOL_RING - 1)] = y;
    }
  }
}

/* FOE: NCO derotation and the fourth-power differential estimator */
static void foe_load(rx_t *rx, double increment, long long first_word) {
  rx->freq = increment;
  rx->foe_prop = 0.0;
  rx->estimate_from = first_word + 1;
}

static void foe(rx_t *rx, long long w, int track) {
  cplx sum = {0.0, 0.0};
  long long old = w - RX_FOE_LAG;
  double inc;
  int pol;
  int j;

  if (w == rx->load_word) {
    foe_load(rx, rx->load_value, w);
    rx->load_word = -1;
  }
  if (track && old >= rx->estimate_from && old >= 0) {
    double e = rx->estimate[old & (RX_WORD_RING - 1)];
    rx->freq += e / ldexp(1.0, RX_FOE_KI);
    rx->foe_prop = e / ldexp(1.0, RX_FOE_KP);
  }
  inc = rx->freq + rx->foe_prop;
  rx->inc_word[w & (RX_WORD_RING - 1)] = inc;
  rx->phi_word[w & (RX_WORD_RING - 1)] = rx->phi0;

  for (pol = 0; pol < 2; pol++)
    for (j = 0; j < rx->p; j++) {
      long long stream = (long long)rx->p * w + j;
      double phase = RX_TWO_PI * (rx->phi0 + j * inc) / RX_NCO_TURN;
      cplx z = cmul(rx->mimo_out[pol][stream & (RX_SYMBOL_RING - 1)], cexpj(-phase));
      rx->foe_out[pol][stream & (RX_SYMBOL_RING - 1)] = z;
    }
  rx->phi0 = fmod(rx->phi0 + rx->p * inc, RX_NCO_TURN);

  for (pol = 0; pol < 2; pol++)
    for (j = 0; j < RX_BLOCK; j++) {
      long long stream = (long long)rx->p * w + j;
      cplx d = cmulc(rx->foe_out[pol][stream & (RX_SYMBOL_RING - 1)],
                     rx->foe_out[pol][(stream - 1) & (RX_SYMBOL_RING - 1)]);
      cplx d2 = cmul(d, d);
      sum = cadd(sum, cmul(d2, d2));
    }
  rx->estimate[w & (RX_WORD_RING - 1)] = atan2(sum.im, sum.re) / RX_TWO_PI * RX_NCO_TURN / 4.0;
}

/* CPR: blind phase search, unwrap and pilot slip correction */
static double bps_distance(double x, int mode_16qam) {
  double level;
  double e;
  if (mode_16qam) {
    level = x >= 512.0 ? 768.0 : (x >= 0.0 ? 256.0 : (x >= -512.0 ? -256.0 : -768.0));
    e = fabs(x - level) / 4.0;
  } else {
    level = x >= 0.0 ? 512.0 : -512.0;
    e = fabs(x - level) / 8.0;
  }
  if (e > 127.0) e = 127.0;
  return e * e;
}

static double window_metric(const rx_t *rx, int pol, long long first, double angle) {
  cplx turn = cexpj(-angle);
  double sum = 0.0;
  int k;
  for (k = 0; k < 2 * RX_BLOCK + 1; k++) {
    cplx z = cmul(rx->foe_out[pol][(first + k) & (RX_SYMBOL_RING - 1)], turn);
    sum += bps_distance(z.re, rx->cfg.mode_16qam) + bps_distance(z.im, rx->cfg.mode_16qam);
  }
  return sum;
}

static int phase_search(const rx_t *rx, int pol, long long block) {
  long long first = RX_BLOCK * block - RX_WINDOW_BEFORE;
  double best = 1e300;
  int coarse = 0;
  int fine = 0;
  int c;
  int f;
  for (c = 0; c < 8; c++) {
    double metric = window_metric(rx, pol, first, RX_TWO_PI * (32 * c + 16) / 1024.0);
    if (metric < best) {
      best = metric;
      coarse = c;
    }
  }
  best = 1e300;
  for (f = 0; f < 8; f++) {
    double metric = window_metric(rx, pol, first, RX_TWO_PI * (32 * coarse + 4 * f + 2) / 1024.0);
    if (metric < best) {
      best = metric;
      fine = f;
    }
  }
  return 32 * coarse + 4 * fine + 2;
}

static long long word_pos(const rx_t *rx, long long w) {
  return mod_sf((long long)rx->p * w - rx->frame.origin);
}

static int pos_valid_for(const rx_t *rx, long long w) {
  return rx->frame.pos_valid && w >= rx->frame.stamp_word;
}

/* Batch n holds the last block of word n - 1 (position 0) and blocks 0 .. P/16 - 2 of word n. */
static void cpr_batch(rx_t *rx, long long n) {
  int positions = rx->blocks;
  int pol;
  for (pol = 0; pol < 2; pol++) {
    int raw[RX_BLOCK + 1];
    int quad[RX_BLOCK + 1];
    int applied[RX_BLOCK + 1];
    long long word_of[RX_BLOCK + 1];
    int block_of[RX_BLOCK + 1];
    int q = rx->quad_state[pol];
    int previous = rx->raw_last[pol];
    int correction = 0;
    int i;

    for (i = 0; i < positions; i++) {
      int delta;
      word_of[i] = i == 0 ? n - 1 : n;
      block_of[i] = i == 0 ? positions - 1 : i - 1;
      raw[i] = phase_search(rx, pol, word_of[i] * positions + block_of[i]);
      delta = raw[i] - previous;
      if (delta > 128) q--;
      if (delta < -128) q++;
      quad[i] = mod4(q);
      previous = raw[i];
    }
    rx->raw_last[pol] = previous;
    rx->quad_state[pol] = mod4(q);

    /* pilots in position order, each against its block's full quadrant */
    for (i = 0; i < positions; i++) {
      long long w = word_of[i];
      applied[i] = correction;
      if (rx->armed && pos_valid_for(rx, w)) {
        long long pos = word_pos(rx, w);
        int lane;
        for (lane = (int)((64 - pos % 64) % 64); lane < rx->p; lane += 64) {
          long long sp = mod_sf(pos + lane);
          long long stream = (long long)rx->p * w + lane;
          int bits;
          cplx z;
          int measured;
          int reference;
          int k;
          if (lane / RX_BLOCK != block_of[i] || sp < KD_TRAIN_LEN) continue;
          bits = rx->pilot_bits[pol ^ rx->frame.swap][sp / 64 - 4];
          if (rx->frame.conj) bits ^= 2;
          z = cmul(rx->foe_out[pol][stream & (RX_SYMBOL_RING - 1)], cexpj(-RX_TWO_PI * raw[i] / 1024.0));
          measured = quadrant_of(z.re, z.im);
          reference = quadrant_of_bits(bits);
          k = mod4(measured - reference - (quad[i] + rx->pilot_state[pol] + correction));
          if (k != 0 && k == rx->candidate[pol]) {
            correction += k;
            rx->candidate[pol] = 0;
            rx->slips++;
          } else {
            rx->candidate[pol] = k;
          }
        }
      }
    }

    for (i = 0; i < positions; i++) {
      int u = (raw[i] + 256 * mod4(quad[i] + rx->pilot_state[pol] + applied[i])) % 1024;
      long long w = word_of[i];
      rx->raw[pol][w & (RX_WORD_RING - 1)][block_of[i]] = raw[i];
      rx->unwrapped[pol][w & (RX_WORD_RING - 1)][block_of[i]] = u;
    }
    rx->pilot_state[pol] = mod4(rx->pilot_state[pol] + correction);
  }
}

static void cpr_output(rx_t *rx, long long w) {
  int pol;
  int j;
  for (pol = 0; pol < 2; pol++)
    for (j = 0; j < rx->p; j++) {
      long long stream = (long long)rx->p * w + j;
      int u = rx->unwrapped[pol][w & (RX_WORD_RING - 1)][j / RX_BLOCK];
      /* static taps that invert the channel leave no phase to find, so the equalizer output is
       * the output of an ideal phase recovery */
      if (rx->cfg.known_phase && rx->cfg.static_taps) {
        rx->cpr_out[pol][stream & (RX_SYMBOL_RING - 1)] = rx->mimo_out[pol][stream & (RX_SYMBOL_RING - 1)];
        continue;
      }
      rx->cpr_out[pol][stream & (RX_SYMBOL_RING - 1)] =
          cmul(rx->foe_out[pol][stream & (RX_SYMBOL_RING - 1)], cexpj(-RX_TWO_PI * u / 1024.0));
    }
}

/* ADAPT: gradient of one 16-symbol block of word w, landing on the taps of word w + 44 */
static double slice_level(double v, int mode_16qam) {
  if (!mode_16qam) return v >= 0.0 ? 2.0 : -2.0;
  return v >= 512.0 ? 3.0 : (v >= 0.0 ? 1.0 : (v >= -512.0 ? -1.0 : -3.0));
}

static void adapt_gradient(rx_t *rx, long long w) {
  int slot = (int)((w + RX_UPDATE_DELAY) % RX_PENDING);
  int mode = rx->mode_word[w & (RX_WORD_RING - 1)];
  int b = (int)(w % rx->blocks);
  int qam = rx->cfg.mode_16qam;
  double (*grad)[2][KD_NTAP][2] = rx->pending[slot];
  int r;

  memset(grad, 0, sizeof(rx->pending[0]));
  rx->pending_valid[slot] = rx->run_word[w & (RX_WORD_RING - 1)];
  if (!rx->pending_valid[slot]) return;
  if (mode == MODE_PILOT && !pos_valid_for(rx, w)) {
    rx->pending_valid[slot] = 0;
    return;
  }

  for (r = 0; r < 2; r++) {
    cplx eps[RX_BLOCK];
    cplx turned[RX_BLOCK];
    cplx rotation[RX_BLOCK];
    int known[RX_BLOCK];
    int l;
    int align = rx->align_word[w & (RX_WORD_RING - 1)][r];
    double big_u = 0.0;
    double big_v = 0.0;
    int turn = 0;

    for (l = 0; l < RX_BLOCK; l++) {
      int j = RX_BLOCK * b + l;
      long long stream = (long long)rx->p * w + j;
      cplx y = rx->mimo_out[r][stream & (RX_SYMBOL_RING - 1)];
      double phase = RX_TWO_PI * (rx->phi_word[w & (RX_WORD_RING - 1)] + j * rx->inc_word[w & (RX_WORD_RING - 1)]) / RX_NCO_TURN +
                     RX_TWO_PI * rx->raw[r][w & (RX_WORD_RING - 1)][b] / 1024.0;
      double m2 = cabs2(y);
      rotation[l] = cexpj(phase);
      turned[l] = cmulc(y, rotation[l]);
      known[l] = -1;
      eps[l].re = eps[l].im = 0.0;

      if (mode == MODE_CMA || mode == MODE_RDE) {
        double radius = qam ? 865075.0 : 524288.0;
        if (mode == MODE_RDE && qam) radius = m2 < 393216.0 ? 131072.0 : (m2 < 917504.0 ? 655360.0 : 1179648.0);
        eps[l] = cscale(y, (radius - m2) / 524288.0);
      } else {
        /* pilot words decide their data symbols as in DD and replace the error of known ones below */
        cplx decision = {256.0 * slice_level(turned[l].re, qam), 256.0 * slice_level(turned[l].im, qam)};
        eps[l] = csub(cmul(decision, rotation[l]), y);
      }
      if (mode == MODE_PILOT) {
        long long sp = mod_sf(word_pos(rx, w) + j);
        int bits = known_bits_at(rx, r ^ rx->frame.swap, sp);
        if (bits >= 0) {
          double sr = (bits & 1) ? -1.0 : 1.0;
          double si = ((bits >> 1) & 1) ? -1.0 : 1.0;
          cplx c;
          if (rx->frame.conj) si = -si;
          known[l] = (sr < 0) | ((si < 0) << 1);
          c.re = sr;
          c.im = si;
          c = cmulc(turned[l], c);
          big_u += 0.5 * (c.re + c.im);
          big_v += 0.5 * (c.re - c.im);
        }
      }
    }

    if (mode == MODE_PILOT) {
      double amplitude = qam ? 3.0 : 2.0;
      turn = big_u >= 0.0 ? (big_v >= 0.0 ? 0 : 1) : (big_v < 0.0 ? 2 : 3);
      for (l = 0; l < RX_BLOCK; l++) {
        cplx symbol;
        cplx quarter = {turn == 0 ? 1.0 : (turn == 2 ? -1.0 : 0.0), turn == 1 ? 1.0 : (turn == 3 ? -1.0 : 0.0)};
        if (known[l] < 0) continue;
        symbol.re = 256.0 * amplitude * ((known[l] & 1) ? -1.0 : 1.0);
        symbol.im = 256.0 * amplitude * ((known[l] & 2) ? -1.0 : 1.0);
        symbol = cmul(symbol, quarter);
        {
          long long stream = (long long)rx->p * w + RX_BLOCK * b + l;
          eps[l] = csub(cmul(symbol, rotation[l]), rx->mimo_out[r][stream & (RX_SYMBOL_RING - 1)]);
        }
      }
    }

    for (l = 0; l < RX_BLOCK; l++) {
      long long m = (long long)rx->p * w + RX_BLOCK * b + l - 2 - align;
      int c;
      int t;
      if (eps[l].re == 0.0 && eps[l].im == 0.0) continue;
      for (c = 0; c < 2; c++)
        for (t = 0; t < KD_NTAP; t++) {
          cplx u = half_at(rx, c, 2 * m + 1 - t);
          cplx g = cmulc(eps[l], u);
          grad[r][c][t][0] += g.re;
          grad[r][c][t][1] += g.im;
        }
    }
  }
}

static void adapt_apply(rx_t *rx, long long w) {
  int slot = (int)(w % RX_PENDING);
  long long source = w - RX_UPDATE_DELAY;
  double step;
  double rate_step = 0.0;
  double leak = ldexp(1.0, -rx->cfg.leak_shift);
  double rate_leak = ldexp(1.0, -rx->cfg.rate_leak);
  double moment = 0.0;
  double seen[2][2][KD_NTAP][2];
  int mode;
  int r;
  int c;
  int t;

  /* the update of word w adds the rate as it stood before the update of word w - 1 */
  memcpy(seen, rx->rate_seen, sizeof(seen));
  memcpy(rx->rate_seen, rx->rate, sizeof(rx->rate_seen));

  /* the first word decided outside CMA starts its update from a zero rate */
  if (source > 0 && rx->mode_word[(source - 1) & (RX_WORD_RING - 1)] == MODE_CMA &&
      rx->mode_word[source & (RX_WORD_RING - 1)] != MODE_CMA) {
    clear_rate(rx);
    memset(seen, 0, sizeof(seen));
  }

  if (source < 0 || !rx->pending_valid[slot]) return;
  rx->pending_valid[slot] = 0;
  mode = rx->mode_word[source & (RX_WORD_RING - 1)];
  step = ldexp(1.0, -(rx->gear_word[source & (RX_WORD_RING - 1)] ? rx->cfg.mu_cma_track : rx->cfg.mu_shift[mode]) - 14);
  if ((mode == MODE_PILOT || mode == MODE_DD) && rx->cfg.rate_shift > 0) rate_step = ldexp(1.0, -rx->cfg.rate_shift - 14);
  if (mode == MODE_CMA && !rx->gear_word[source & (RX_WORD_RING - 1)] && rx->cfg.mu_shift[MODE_CMA] + RX_CMA_RATE_OFFSET <= 15) {
    rate_step = ldexp(1.0, -rx->cfg.mu_shift[MODE_CMA] - RX_CMA_RATE_OFFSET - 14);
    rate_leak = ldexp(1.0, -RX_CMA_RATE_LEAK);
  }
  for (r = 0; r < 2; r++)
    for (c = 0; c < 2; c++)
      for (t = 0; t < KD_NTAP; t++) {
        double *tap = rx->taps[r][c][t];
        double *rate = rx->rate[r][c][t];
        int k;
        for (k = 0; k < 2; k++) {
          double gradient = rx->pending[slot][r][c][t][k];
          tap[k] += gradient * step - tap[k] * leak;
          if (rate_step == 0.0) continue;
          tap[k] += seen[r][c][t][k];
          rate[k] += gradient * rate_step - rate[k] * rate_leak;
        }
      }

  /* centre of gravity of the updated set, each row against its own integer centre */
  for (r = 0; r < 2; r++) {
    double energy = 0.0;
    double offset = 0.0;
    for (t = 0; t < KD_NTAP; t++)
      for (c = 0; c < 2; c++) {
        double e = rx->taps[r][c][t][0] * rx->taps[r][c][t][0] + rx->taps[r][c][t][1] * rx->taps[r][c][t][1];
        energy += e;
        offset += (t - KD_TAP_CENTRE - rx->row_centre[r]) * e;
      }
    moment += offset;
    if (2.0 * offset > energy && rx->row_centre[r] < KD_TAP_CENTRE) rx->row_centre[r]++;
    else if (2.0 * offset < -energy && rx->row_centre[r] > -KD_TAP_CENTRE) rx->row_centre[r]--;
  }
  if (rx->cfg.cog_shift <= 31) rx->cog += moment / ldexp(1.0, rx->cfg.cog_shift);
  if (rx->cog > RX_COG_LIMIT) rx->cog = RX_COG_LIMIT;
  if (rx->cog < -RX_COG_LIMIT) rx->cog = -RX_COG_LIMIT;
}

/* FRAME */
static void frame_to_search(rx_t *rx) {
  frame_t *fr = &rx->frame;
  int r;
  fr->state = FRAME_SEARCH;
  fr->pos_valid = 0;
  fr->misses = 0;
  fr->quadrant_sent = 0;
  rx->align[0] = rx->align[1] = 0;
  for (r = 0; r < 2; r++) {
    fr->report_start[r] = -1;
    fr->peak_open[r] = -1;
  }
}

static void frame_detect(rx_t *rx, long long w, int listen) {
  frame_t *fr = &rx->frame;
  int r;
  for (r = 0; r < 2; r++) {
    int j;
    for (j = 0; j < rx->p; j++) {
      long long s = (long long)rx->p * w + j;
      cplx y = rx->mimo_out[r][s & (RX_SYMBOL_RING - 1)];
      cplx y128 = rx->mimo_out[r][(s - 128) & (RX_SYMBOL_RING - 1)];
      cplx y256 = rx->mimo_out[r][(s - 256) & (RX_SYMBOL_RING - 1)];
      cplx d_new = cmulc(y, y128);
      cplx d_old = cmulc(y128, y256);
      double c2;
      fr->csum[r][0] += d_new.re - d_old.re;
      fr->csum[r][1] += d_new.im - d_old.im;
      fr->esum[r] += cabs2(y) - cabs2(y256);
      if (!listen || s < 256 || w < fr->ignore_until[r]) continue;
      c2 = fr->csum[r][0] * fr->csum[r][0] + fr->csum[r][1] * fr->csum[r][1];
      if (16.0 * c2 < fr->esum[r] * fr->esum[r] || fr->esum[r] < RX_TRAIN_ENERGY_FLOOR) continue;
      if (fr->peak_open[r] < 0) {
        fr->peak_open[r] = w;
        fr->peak_value[r] = -1.0;
      }
      if (c2 > fr->peak_value[r]) {
        fr->peak_value[r] = c2;
        fr->peak_pos[r] = s;
      }
    }
    if (fr->peak_open[r] >= 0 && w >= fr->peak_open[r] + 128 / rx->p) {
      fr->peak_open[r] = -1;
      fr->ignore_until[r] = w + 1 + 256 / rx->p;
      if (fr->state == FRAME_SEARCH) {
        fr->report_start[r] = fr->peak_pos[r] - 255;
        fr->report_word[r] = w;
      }
    }
  }
  if (fr->state != FRAME_SEARCH) return;
  for (r = 0; r < 2; r++)
    if (fr->report_start[r] >= 0 && w > fr->report_word[r] + 128 / rx->p + 2) fr->report_start[r] = -1;
  if (fr->report_start[0] >= 0 && fr->report_start[1] >= 0) {
    long long diff = mod_sf(fr->report_start[0] - fr->report_start[1]);
    if (diff <= 8 || diff >= KD_SF_SYMBOLS - 8) {
      fr->expect_pol[0] = fr->report_start[0] + KD_SF_SYMBOLS;
      fr->expect_pol[1] = fr->report_start[1] + KD_SF_SYMBOLS;
      fr->state = FRAME_FINE;
      if (rx->cfg.trace) printf("frame: training detected at clock %lld, starts %lld %lld\n", w, fr->report_start[0], fr->report_start[1]);
    }
    fr->report_start[0] = fr->report_start[1] = -1;
  }
}

/* Differential correlation of one output against the four references over +/-8 symbols */
static void fine_search(const rx_t *rx, int r, long long c, int *best_delta, int *best_ref, cplx *best_metric, int *over) {
  double best = -1.0;
  double energy = 0.0;
  int delta;
  int k;
  for (k = 1; k < KD_TRAIN_LEN; k++) energy += cabs2(rx->mimo_out[r][(c + k) & (RX_SYMBOL_RING - 1)]);
  *best_delta = 0;
  *best_ref = 0;
  best_metric->re = best_metric->im = 0.0;
  for (delta = -8; delta <= 8; delta++) {
    cplx sums[4] = {{0, 0}, {0, 0}, {0, 0}, {0, 0}};
    int ref;
    for (k = 1; k < KD_TRAIN_LEN; k++) {
      long long s = c + delta + k;
      cplx u = cmulc(rx->mimo_out[r][s & (RX_SYMBOL_RING - 1)], rx->mimo_out[r][(s - 1) & (RX_SYMBOL_RING - 1)]);
      for (ref = 0; ref < 4; ref++) {
        int step = rx->train_step[ref & 1][k];
        int turn = ref >= 2 ? mod4(step) : mod4(-step);
        cplx quarter = {turn == 0 ? 1.0 : (turn == 2 ? -1.0 : 0.0), turn == 1 ? 1.0 : (turn == 3 ? -1.0 : 0.0)};
        sums[ref] = cadd(sums[ref], cmul(u, quarter));
      }
    }
    for (ref = 0; ref < 4; ref++) {
      double a = fabs(sums[ref].re);
      double b = fabs(sums[ref].im);
      double score = (a > b ? a : b) + 0.5 * (a > b ? b : a);
      if (score > best) {
        best = score;
        *best_delta = delta;
        *best_ref = ref;
        *best_metric = sums[ref];
      }
    }
  }
  *over = sqrt(cabs2(*best_metric)) >= energy / 2.0 && energy >= RX_TRAIN_ENERGY_FLOOR;
}

/* Correlation of the second training half with the first, taken at the expected start. A
 * static equalizer repeats the training with period 128 whatever its crosstalk, so the angle is
 * 128 times the phase step with no bias from the mixing. */
static cplx half_correlation(const rx_t *rx, int r, long long c) {
  cplx sum = {0.0, 0.0};
  long long s;
  for (s = c + KD_TRAIN_HALF; s < c + KD_TRAIN_LEN; s++)
    sum = cadd(sum, cmulc(rx->mimo_out[r][s & (RX_SYMBOL_RING - 1)], rx->mimo_out[r][(s - KD_TRAIN_HALF) & (RX_SYMBOL_RING - 1)]));
  return sum;
}

/* Coarse phase step: the differential correlation gives the step over +/-pi, and the half
 * correlation gives 128 steps modulo 2 pi, which sets the fine part. */
static double coarse_step(cplx metric, cplx halves) {
  double step = atan2(metric.im, metric.re);
  double residual = atan2(halves.im, halves.re) - KD_TRAIN_HALF * step;
  residual -= RX_TWO_PI * floor(residual / RX_TWO_PI + 0.5);
  return step + residual / KD_TRAIN_HALF;
}

static void frame_confirm(rx_t *rx, long long w) {
  frame_t *fr = &rx->frame;
  int delta[2];
  int ref[2];
  int over[2];
  cplx metric[2];
  int good;
  int r;

  if (fr->state == FRAME_SEARCH) return;
  for (r = 0; r < 2; r++)
    if ((long long)rx->p * (w + 1) - 1 < fr->expect_pol[r] + 8 + KD_TRAIN_LEN) return;
  for (r = 0; r < 2; r++) {
    fine_search(rx, r, fr->expect_pol[r], &delta[r], &ref[r], &metric[r], &over[r]);
    fr->halves[r] = half_correlation(rx, r, fr->expect_pol[r]);
  }
  if (rx->cfg.trace)
    printf("frame: fine search at %lld %lld: delta %d %d, reference %d %d, over %d %d, |M| %.3g %.3g\n", fr->expect_pol[0],
           fr->expect_pol[1], delta[0], delta[1], ref[0], ref[1], over[0], over[1], sqrt(cabs2(metric[0])), sqrt(cabs2(metric[1])));

  if (fr->state == FRAME_FINE) {
    long long start_x = fr->expect_pol[0] + delta[0];
    long long start_y = fr->expect_pol[1] + delta[1];
    long long skew = start_x - start_y;
    good = over[0] && over[1] && (ref[0] & 1) != (ref[1] & 1) && (ref[0] >> 1) == (ref[1] >> 1) && llabs(skew) <= 4;
    if (!good) {
      if (rx->cfg.trace) printf("frame: first confirmation missed at clock %lld\n", w);
      frame_to_search(rx);
      return;
    }
    rx->align[1] = (int)((skew + 1) >> 1);
    rx->align[0] = rx->align[1] - (int)skew;
    fr->origin = start_x + rx->align[0];
    fr->swap = ref[0] & 1;
    fr->conj = ref[0] >> 1;
    fr->pos_valid = 1;
    fr->stamp_word = w + 1;
    {
      cplx total = cadd(metric[0], metric[1]);
      cplx halves = cadd(fr->halves[0], fr->halves[1]);
      double increment = (coarse_step(total, halves) + rx->cfg.coarse_error) / RX_TWO_PI * RX_NCO_TURN;
      rx->load_word = w + RX_FOE_COARSE_LAG;
      rx->load_value = increment;
      if (rx->cfg.trace)
        printf("frame: first confirmation at clock %lld, start %lld, skew %lld, swap %d conj %d, coarse %.0f steps,"
               " %.3e rad/symbol off\n", w, fr->origin, skew, fr->swap, fr->conj, increment,
               RX_TWO_PI * (increment / RX_NCO_TURN - rx->model->fo_hz / rx->model->symbol_rate));
    }
    fr->state = FRAME_CONFIRM;
  } else {
    good = over[0] && over[1] && delta[0] == 0 && delta[1] == 0 && ref[0] == ((fr->conj << 1) | fr->swap) &&
           ref[1] == ((fr->conj << 1) | (fr->swap ^ 1));
    if (fr->state == FRAME_CONFIRM) {
      if (!good) {
        if (rx->cfg.trace) printf("frame: second confirmation missed at clock %lld\n", w);
        frame_to_search(rx);
        return;
      }
      fr->state = FRAME_LOCKED;
      fr->misses = 0;
      if (rx->cfg.trace) printf("frame: locked at clock %lld\n", w);
    } else if (good) {
      fr->misses = 0;
    } else if (++fr->misses == 4) {
      if (rx->cfg.trace) printf("frame: lock lost at clock %lld\n", w);
      frame_to_search(rx);
      return;
    }
  }
  if (fr->state == FRAME_CONFIRM)
    fr->expect_pol[0] = fr->origin + KD_SF_SYMBOLS;
  else
    fr->expect_pol[0] += KD_SF_SYMBOLS;
  fr->expect_pol[1] = fr->expect_pol[0];
}

/* Initial quadrant of each phase-search output from the training after lock */
static void frame_quadrant(rx_t *rx, long long w) {
  frame_t *fr = &rx->frame;
  long long start;
  int r;
  if (fr->state != FRAME_LOCKED || fr->quadrant_sent) return;
  start = fr->origin + KD_SF_SYMBOLS * ((((long long)rx->p * w - fr->origin) / KD_SF_SYMBOLS));
  if (start < fr->origin || start < (long long)rx->p * fr->stamp_word || (long long)rx->p * (w + 1) < start + KD_TRAIN_LEN) return;
  if ((long long)rx->p * w >= start + KD_TRAIN_LEN) return;
  for (r = 0; r < 2; r++) {
    cplx q = {0.0, 0.0};
    int k;
    int quadrant;
    for (k = 0; k < KD_TRAIN_LEN; k++) {
      int bits = rx->train_bits[r ^ fr->swap][k % KD_TRAIN_HALF];
      cplx t = {(bits & 1) ? -1.0 : 1.0, (bits & 2) ? -1.0 : 1.0};
      if (fr->conj) t.im = -t.im;
      q = cadd(q, cmulc(rx->cpr_out[r][(start + k) & (RX_SYMBOL_RING - 1)], t));
    }
    if (fabs(q.re) >= fabs(q.im))
      quadrant = q.re >= 0.0 ? 0 : 2;
    else
      quadrant = q.im >= 0.0 ? 1 : 3;
    rx->quad_state[r] = mod4(rx->quad_state[r] + quadrant);
    if (rx->cfg.trace) printf("frame: initial quadrant %d on output %d at clock %lld\n", quadrant, r, w);
  }
  rx->armed = 1;
  rx->candidate[0] = rx->candidate[1] = 0;
  fr->quadrant_sent = 1;
}

/* CONVERGENCE TEST
 * kd_ctrl_converge on eight lanes of each output: the spread of |z|^2 around the mean of the
 * window before, against the power, in windows of 64 words. The receiver only records the CMA
 * state time of the first window that passes on both outputs. */
static void converge_test(rx_t *rx, long long w) {
  long long k = rx->converge_words % 64;
  int window = rx->converge_words >= 64;
  int pass = 1;
  int r;
  int lane;
  if (rx->converge_words == 0)
    for (r = 0; r < 2; r++) rx->converge_next[r] = rx->converge_spread[r] = rx->converge_power[r] = 0.0;
  for (r = 0; r < 2; r++)
    for (lane = 0; lane < 8; lane++) {
      cplx y = rx->mimo_out[r][((long long)rx->p * w + lane * rx->p / 8) & (RX_SYMBOL_RING - 1)];
      double re = fmin(255.0, floor(fabs(y.re) / 16.0));
      double im = fmin(255.0, floor(fabs(y.im) / 16.0));
      double power = re * re + im * im;
      rx->converge_next[r] += power;
      if (window && k < 63) {
        rx->converge_spread[r] += fabs(power - rx->converge_mean[r]);
        rx->converge_power[r] += power;
      }
    }
  rx->converge_words++;
  if (k < 63) return;
  if (rx->cfg.trace > 1 && window)
    printf("converge %lld: spread %.3f %.3f\n", rx->seq_time, 2.0 * rx->converge_spread[0] / fmax(1.0, rx->converge_power[0]),
           2.0 * rx->converge_spread[1] / fmax(1.0, rx->converge_power[1]));
  for (r = 0; r < 2; r++) {
    double limit = rx->cfg.mode_16qam ? 17.0 : 9.0;
    if (!window || 32.0 * rx->converge_spread[r] >= limit * rx->converge_power[r]) pass = 0;
    rx->converge_mean[r] = floor(rx->converge_next[r] / 512.0);
    rx->converge_next[r] = rx->converge_spread[r] = rx->converge_power[r] = 0.0;
  }
  if (pass && rx->converge_time < 0) {
    rx->converge_time = rx->seq_time;
    if (rx->cfg.trace) printf("converge: test passed at clock %lld, CMA state time %lld\n", w, rx->seq_time);
  }
}

/* SEQUENCER */
static void reacquire(rx_t *rx, long long w) {
  rx->reacqs++;
  if (rx->cfg.trace) printf("sequencer: reacquisition at clock %lld from state %d\n", w, rx->seq);
  timing_restart(&rx->loop);
  if (rx->cfg.static_taps) {
    rx->tap_shift ^= 1;
    static_taps(rx);
  } else {
    centre_spike(rx);
  }
  memset(rx->pending_valid, 0, sizeof(rx->pending_valid));
  rx->cog = 0.0;
  frame_to_search(rx);
  foe_load(rx, 0.0, w);
  rx->load_word = -1;
  rx->armed = 0;
  rx->candidate[0] = rx->candidate[1] = 0;
  rx->seq = rx->cfg.static_taps ? SEQ_IDLE : SEQ_TIMING;
  rx->seq_time = 0;
  rx->done_clock = -1;
  rx->lock_wait_start = w;
}

static void sequencer(rx_t *rx, long long w) {
  long long sf_words = KD_SF_SYMBOLS / rx->p;
  long long bound = 0;
  int next = rx->seq;
  if (rx->seq == SEQ_IDLE) {
    if (rx->frame.state == FRAME_LOCKED && rx->frame.quadrant_sent && rx->done_clock < 0) rx->done_clock = w;
    if (rx->done_clock < 0 && w - rx->lock_wait_start > 8 * sf_words + 2000) reacquire(rx, w);
    return;
  }
  switch (rx->seq) {
    case SEQ_TIMING:
      bound = 512;
      if (rx->loop.locked) next = SEQ_CMA;
      break;
    case SEQ_CMA:
      bound = 1920 + sf_words;
      if (rx->cfg.cma_hold + sf_words > bound) bound = rx->cfg.cma_hold + sf_words;
      if (rx->frame.state != FRAME_SEARCH && rx->seq_time >= rx->cfg.cma_hold) next = SEQ_FOE;
      break;
    case SEQ_FOE:
      bound = 64 + sf_words;
      if (rx->frame.state == FRAME_CONFIRM || rx->frame.state == FRAME_LOCKED) next = SEQ_FRAME;
      break;
    case SEQ_FRAME:
      bound = 64 + sf_words;
      if (rx->frame.state == FRAME_LOCKED) next = SEQ_DD;
      break;
    default:
      if (rx->seq_time == 256) rx->done_clock = w;
      if (rx->frame.state == FRAME_SEARCH) {
        reacquire(rx, w);
        return;
      }
      break;
  }
  if (next != rx->seq) {
    if (rx->cfg.trace) printf("sequencer: state %d to %d at clock %lld\n", rx->seq, next, w);
    rx->seq = next;
    rx->seq_time = 0;
    return;
  }
  rx->seq_time++;
  if (bound && rx->seq_time >= bound) reacquire(rx, w);
}

static int adapt_mode(const rx_t *rx) {
  if (rx->seq != SEQ_DD) return MODE_CMA;
  if (rx->seq_time < 64) return rx->cfg.mode_16qam ? MODE_RDE : MODE_PILOT;
  if (rx->seq_time < 128) return MODE_PILOT;
  return MODE_DD;
}

/* TRACE
 * Every 64 clocks the loop state, and every 512 clocks the SINR of each MIMO output against the
 * transmitted symbols at the best lag. */
static void trace_link(const rx_t *rx, long long w) {
  if (w % 512 == 500) {
    int lag;
    int r;
    for (r = 0; r < 2; r++) {
      double best = 0.0;
      int best_lag = 0;
      for (lag = -120; lag < 20; lag++) {
        cplx acc = {0, 0};
        double ey = 0.0;
        double et = 0.0;
        long long k;
        for (k = 0; k < 1024; k++) {
          long long stream = (long long)rx->p * w - 2048 + k;
          cplx y = rx->mimo_out[r][stream & (RX_SYMBOL_RING - 1)];
          kd_cplx t = rx->model->sym_value[r][(stream + lag) & (KD_SYM_RING - 1)];
          cplx tc = {t.re, t.im};
          acc = cadd(acc, cmulc(y, tc));
          ey += cabs2(y);
          et += cabs2(tc);
        }
        if (cabs2(acc) / (ey * et) > best) {
          best = cabs2(acc) / (ey * et);
          best_lag = lag;
        }
      }
      printf("sinr %lld: output %d, lag %d, SINR %.2f dB\n", w, r, best_lag, 10 * log10(best / (1 - best)));
    }
  }
  if (w % 512 == 0) {
    double moment = 0.0;
    double energy = 0.0;
    int t;
    int r;
    int c;
    printf("taps %lld:", w);
    for (t = 0; t < KD_NTAP; t++) {
      double e = 0.0;
      for (r = 0; r < 2; r++)
        for (c = 0; c < 2; c++) e += rx->taps[r][c][t][0] * rx->taps[r][c][t][0] + rx->taps[r][c][t][1] * rx->taps[r][c][t][1];
      moment += (t - KD_TAP_CENTRE) * e;
      energy += e;
      printf(" %.0f", sqrt(e));
    }
    printf(", centre %+.4f\n", energy > 0.0 ? moment / energy : 0.0);
  }
  if (w % 64 == 0) {
    double dispersion = 0.0;
    double power = 0.0;
    int j;
    for (j = 0; j < rx->p; j++) {
      double m2 = cabs2(rx->mimo_out[0][((long long)rx->p * w + j) & (RX_SYMBOL_RING - 1)]);
      dispersion += (m2 - 865075.0) * (m2 - 865075.0);
      power += m2;
    }
    printf("trace %lld: seq %d mode %d, power %.0f, dispersion %.3f, centre taps %.0f %.0f, timing word %.1f locked %d, cog %.1f\n", w, rx->seq,
           adapt_mode(rx), power / rx->p, dispersion / rx->p / 865075.0 / 865075.0, rx->taps[0][0][7][0], rx->taps[1][1][7][0],
           timing_word(&rx->loop), rx->loop.locked, rx->cog / 512.0);
  }
}

/* TAP CHANGE
 * The testbench's settle measure on the taps as they read over the register port: the RMS
 * difference of two sets a span apart against the RMS of the older set. The second figure is what
 * is left once each output row's common complex gain is fitted away, so a row that only turns or
 * scales as a whole adds to the first figure and not to the second. */
static void tap_change(rx_t *rx, long long w) {
  double total = 0.0;
  double diff = 0.0;
  double residual = 0.0;
  int r;
  int c;
  int t;
  int k;
  for (r = 0; r < 2; r++) {
    cplx cross = {0.0, 0.0};
    double power = 0.0;
    cplx gain;
    for (c = 0; c < 2; c++)
      for (t = 0; t < KD_NTAP; t++) {
        cplx old_tap = {rx->change_taps[r][c][t][0], rx->change_taps[r][c][t][1]};
        cplx new_tap = {floor(rx->taps[r][c][t][0]), floor(rx->taps[r][c][t][1])};
        cross = cadd(cross, cmulc(new_tap, old_tap));
        power += cabs2(old_tap);
      }
    gain = power > 0.0 ? cscale(cross, 1.0 / power) : cross;
    for (c = 0; c < 2; c++)
      for (t = 0; t < KD_NTAP; t++) {
        cplx old_tap = {rx->change_taps[r][c][t][0], rx->change_taps[r][c][t][1]};
        cplx new_tap = {floor(rx->taps[r][c][t][0]), floor(rx->taps[r][c][t][1])};
        diff += cabs2(csub(new_tap, old_tap));
        residual += cabs2(csub(new_tap, cmul(gain, old_tap)));
        total += cabs2(old_tap);
      }
  }
  if (w > 0 && total > 0.0)
    printf("tap change %lld: mode %d, %.4f over %d clocks, %.4f without the row gains, cog %.1f, centres %d %d\n", w,
           rx->mode_word[w & (RX_WORD_RING - 1)], sqrt(diff / total), rx->cfg.tap_change_clocks, sqrt(residual / total),
           rx->cog / 512.0, rx->row_centre[0], rx->row_centre[1]);
  for (k = 0; k < 2 * 2 * KD_NTAP * 2; k++) (&rx->change_taps[0][0][0][0])[k] = floor((&rx->taps[0][0][0][0])[k]);
}

/* NOISE ESTIMATE
 * Estimates of one superframe's 252 pilots as data Es/N0 in dB: the design's (the corner noise
 * held to at most RX_RADIAL_MARGIN times four times the radial noise), the corner sums alone,
 * the spread of the pilot magnitude with and without the first-order correction of its bias,
 * the moment estimate from |c|^2 and |c|^4, and the pilots before the phase search against
 * their references under a phase smoothed over 17 pilots, which leaves out the search's own
 * error. */
static double ratio_db(double signal, double noise, int mode_16qam) {
  double rho;
  if (noise <= 0.0 || signal <= 0.0) return 99.0;
  rho = signal / noise;
  if (mode_16qam) rho *= 5.0 / 9.0;
  return 10.0 * log10(rho);
}

/* PILOT TURNS
 * The turn of a pilot is the quadrant of the phase-search output less that of its reference. A
 * change is a turn that differs from the turn of the pilot before it, and a lone pilot one whose
 * turn differs from the turns of the pilots on both sides of it, counted when the later one
 * arrives. Both are counted in unbroken groups of 64 pilots across superframes. */
static void pilot_turns(rx_t *rx, int q) {
  int count[4] = {0, 0, 0, 0};
  int turn[KD_NPILOT];
  int common = 0;
  int i;
  for (i = 0; i < KD_NPILOT; i++) {
    cplx c = rx->pilot_cpr[q][i];
    turn[i] = mod4(quadrant_of(c.re, c.im) - quadrant_of_bits(rx->pilot_ref[q][i]));
    count[turn[i]]++;
  }
  for (i = 1; i < 4; i++)
    if (count[i] > count[common]) common = i;
  rx->turn_pilots[q] += KD_NPILOT;
  rx->turn_wrong[q] += KD_NPILOT - count[common];
  for (i = 0; i < KD_NPILOT; i++) {
    if (rx->turn_seen[q] >= 1 && turn[i] != rx->turn_last[q]) rx->turn_group_changes[q]++;
    if (rx->turn_seen[q] >= 2 && rx->turn_last[q] != rx->turn_before[q] && rx->turn_last[q] != turn[i])
      rx->turn_group_lone[q]++;
    rx->turn_before[q] = rx->turn_last[q];
    rx->turn_last[q] = turn[i];
    if (rx->turn_seen[q] < 2) rx->turn_seen[q]++;
    if (++rx->turn_run[q] == KD_RX_AGREE_GROUP) {
      rx->turn_changes[q][rx->turn_group_changes[q]]++;
      rx->turn_lone[q][rx->turn_group_lone[q]]++;
      rx->turn_groups[q]++;
      rx->turn_run[q] = 0;
      rx->turn_group_changes[q] = 0;
      rx->turn_group_lone[q] = 0;
    }
  }
}

static void noise_frame(rx_t *rx, int q) {
  const int k = KD_NPILOT;
  int qam = rx->cfg.mode_16qam;
  double corner = 0.0;
  double energy = 0.0;
  double radial = 0.0;
  double fourth = 0.0;
  double known_mean = 0.0;
  double known_energy = 0.0;
  double db[KD_RX_SNR_KINDS];
  double m2;
  double square;
  double corner_noise;
  double radial_noise;
  double noise;
  int i;
  int kind;

  for (i = 0; i < k; i++) {
    cplx c = rx->pilot_cpr[q][i];
    double e = cabs2(c);
    corner += fabs(c.re) + fabs(c.im);
    energy += e;
    radial += sqrt(e);
    fourth += e * e;
  }
  for (i = 0; i < k; i++) {
    cplx sum = {0.0, 0.0};
    cplx d;
    cplx u;
    int j;
    for (j = i - 8; j <= i + 8; j++) {
      if (j < 0 || j >= k) continue;
      u.re = (rx->pilot_ref[q][j] & 1) ? -1.0 : 1.0;
      u.im = (rx->pilot_ref[q][j] & 2) ? -1.0 : 1.0;
      sum = cadd(sum, cmulc(rx->pilot_foe[q][j], u));
    }
    u.re = (rx->pilot_ref[q][i] & 1) ? -1.0 : 1.0;
    u.im = (rx->pilot_ref[q][i] & 2) ? -1.0 : 1.0;
    d = cmulc(cmulc(rx->pilot_foe[q][i], u), sum);
    d = cscale(d, 1.0 / sqrt(cabs2(sum)));
    known_mean += d.re;
    known_energy += cabs2(d);
  }
  known_mean /= k;
  m2 = energy / k;
  square = 2.0 * m2 * m2 - fourth / k;
  square = square > 0.0 ? sqrt(square) : 0.0;

  corner_noise = 2.0 * k * energy - corner * corner;
  radial_noise = 4.0 * (k * energy - radial * radial);
  noise = corner_noise < RX_RADIAL_MARGIN * radial_noise ? corner_noise : RX_RADIAL_MARGIN * radial_noise;
  db[KD_RX_SNR_COMBINED] = ratio_db(2.0 * k * energy - noise, noise, qam);
  db[KD_RX_SNR_CORNER] = ratio_db(corner * corner, corner_noise, qam);
  db[KD_RX_SNR_SPREAD] = ratio_db(radial * radial, 2.0 * (k * energy - radial * radial), qam);
  db[KD_RX_SNR_RADIAL] = ratio_db(2.0 * radial * radial - k * energy, 2.0 * (k * energy - radial * radial), qam);
  db[KD_RX_SNR_MOMENT] = ratio_db(square, m2 - square, qam);
  db[KD_RX_SNR_KNOWN] = ratio_db(known_mean * known_mean, known_energy / k - known_mean * known_mean, qam);
  for (kind = 0; kind < KD_RX_SNR_KINDS; kind++) rx->snr_sum[kind][q] += db[kind];
  if (q == 1) rx->snr_frames++;
  pilot_turns(rx, q);
  if (rx->cfg.snr_report)
    printf("snr output %d: combined %.2f corner %.2f radial %.2f spread %.2f moment %.2f known %.2f dB\n", q,
           db[KD_RX_SNR_COMBINED], db[KD_RX_SNR_CORNER], db[KD_RX_SNR_RADIAL], db[KD_RX_SNR_SPREAD], db[KD_RX_SNR_MOMENT],
           db[KD_RX_SNR_KNOWN]);
}

static void noise_pilot(rx_t *rx, long long stream, long long pos) {
  int index = (int)((pos - KD_TRAIN_LEN) / KD_PILOT_SPACING);
  int q;
  for (q = 0; q < 2; q++) {
    int bits = rx->pilot_bits[q ^ rx->frame.swap][index];
    if (rx->frame.conj) bits ^= 2;
    if (index == 0) rx->pilot_count[q] = 0;
    if (rx->pilot_count[q] != index) continue;
    rx->pilot_cpr[q][index] = rx->cpr_out[q][stream & (RX_SYMBOL_RING - 1)];
    rx->pilot_foe[q][index] = rx->foe_out[q][stream & (RX_SYMBOL_RING - 1)];
    rx->pilot_ref[q][index] = bits;
    rx->pilot_count[q]++;
    if (rx->pilot_count[q] == KD_NPILOT) noise_frame(rx, q);
  }
}

/* BER COUNT
 * Data symbols of the phase-search output against the transmitted bits, through the swap and
 * conjugation that kd_demap applies. Returns 1 when a transmitted symbol is no longer kept. */
static int count_word(rx_t *rx, long long w) {
  const kd_model_t *m = rx->model;
  int bits_per_symbol = rx->cfg.mode_16qam ? 4 : 2;
  int j;
  for (j = 0; j < rx->p; j++) {
    long long stream = (long long)rx->p * w + j;
    long long index = stream + rx->count_offset;
    long long pos = mod_sf(word_pos(rx, w) + j);
    int tx_pol;
    if (pos >= KD_TRAIN_LEN && pos % KD_PILOT_SPACING == 0) noise_pilot(rx, stream, pos);
    if (known_bits_at(rx, 0, pos) >= 0) continue;
    if (index < 0 || index >= m->sym_made || index < m->sym_made - KD_SYM_RING) {
      fprintf(stderr, "kd_model_rx: transmitted symbol %lld no longer kept\n", index);
      return 1;
    }
    for (tx_pol = 0; tx_pol < 2; tx_pol++) {
      cplx z = rx->cpr_out[tx_pol ^ rx->frame.swap][stream & (RX_SYMBOL_RING - 1)];
      int sent = m->sym_bits[tx_pol][index & (KD_SYM_RING - 1)];
      int decided;
      int diff;
      if (rx->frame.conj) z.im = -z.im;
      decided = (z.re < 0.0) | ((z.im < 0.0) << 1);
      if (rx->cfg.mode_16qam) decided |= ((fabs(z.re) > 512.0) << 2) | ((fabs(z.im) > 512.0) << 3);
      diff = (decided ^ sent) & ((1 << bits_per_symbol) - 1);
      if (rx->cfg.mode_16qam) {
        /* bits that kd_demap would leave as zero LLRs at the scale of the accuracy tests */
        int slot;
        for (slot = 0; slot < 4; slot++) {
          double y = (slot & 1) ? z.im : z.re;
          double a = fabs(y);
          double metric = slot < 2 ? (a <= 512.0 ? a : 2.0 * a - 512.0) : fabs(512.0 - a);
          if (metric * rx->llr_scale < 8192.0) {
            rx->erasure_bits++;
            rx->erasure_errors += (diff >> slot) & 1;
          }
        }
      }
      diff = (diff & 1) + ((diff >> 1) & 1) + ((diff >> 2) & 1) + ((diff >> 3) & 1);
      {
        double level_re = rx->cfg.mode_16qam ? ((sent & 1) ? -1.0 : 1.0) * ((sent & 4) ? 768.0 : 256.0)
                                             : ((sent & 1) ? -512.0 : 512.0);
        double level_im = rx->cfg.mode_16qam ? ((sent & 2) ? -1.0 : 1.0) * ((sent & 8) ? 768.0 : 256.0)
                                             : ((sent & 2) ? -512.0 : 512.0);
        rx->error_power += (z.re - level_re) * (z.re - level_re) + (z.im - level_im) * (z.im - level_im);
        rx->signal_power += level_re * level_re + level_im * level_im;
      }
      rx->count_errors += diff;
      rx->pol_errors[tx_pol] += diff;
      rx->count_bits += bits_per_symbol;
    }
  }
  rx->count_words++;
  return 0;
}

/* SETUP */
static void setup(rx_t *rx, kd_model_t *m, const kd_rx_config *config) {
  int pol;
  rx->cfg = *config;
  rx->p = config->p;
  rx->s = 5 * rx->p / 4;
  rx->n = 2 * rx->p;
  rx->overlap = rx->n - rx->s;
  rx->blocks = rx->p / RX_BLOCK;
  if (rx->cfg.settle_words < 0) rx->cfg.settle_words = 2 * KD_SF_SYMBOLS / rx->p;

  kd_model_defaults(m);
  m->p = rx->p;
  m->mode_16qam = config->mode_16qam;
  m->seed = config->seed;
  m->esn0_db = config->esn0_db;
  m->fo_hz = config->fo_hz;
  m->cd_ps_nm = config->cd_ps_nm;
  m->dgd_ps = config->dgd_ps;
  m->sop_theta_deg = config->sop_theta_deg;
  m->sop_phi_deg = config->sop_phi_deg;
  m->sop_rate_rad_s = config->sop_rate_rad_s;
  m->linewidth_hz = config->linewidth_hz;
  m->phase_rad = config->phase_rad;
  if (config->clock_phase >= 0.0) m->clock_phase = config->clock_phase;
  if (config->jones_sop) {
    int matrix;
    int row;
    int col;
    m->jones_sop = 1;
    for (matrix = 0; matrix < 2; matrix++)
      for (row = 0; row < 2; row++)
        for (col = 0; col < 2; col++) {
          m->jones[matrix][row][col].re = config->jones[matrix][row][col][0];
          m->jones[matrix][row][col].im = config->jones[matrix][row][col][1];
        }
  }
  kd_model_init(m);
  rx->model = m;

  rx->input_scale = 64.0 / m->adc_rms;
  rx->llr_scale = floor(4.0 * 8388608.0 / (10.0 * 256.0 * 256.0 / (2.0 * pow(10.0, config->esn0_db / 10.0))));
  kd_fft_twiddles(rx->twiddle, rx->n);
  cd_coefficients(rx);
  timing_table(rx);
  make_resampler(rx);
  known_tables(rx);
  timing_restart(&rx->loop);
  for (pol = 0; pol < 2; pol++) {
    rx->mimo_out[pol] = (cplx *)calloc(RX_SYMBOL_RING, sizeof(cplx));
    rx->foe_out[pol] = (cplx *)calloc(RX_SYMBOL_RING, sizeof(cplx));
    rx->cpr_out[pol] = (cplx *)calloc(RX_SYMBOL_RING, sizeof(cplx));
  }
  frame_to_search(rx);
  rx->load_word = -1;
  rx->done_clock = -1;
  rx->count_start = -1;
  rx->converge_time = -1;
  rx->adapt_enable = !config->static_taps;
  if (config->static_taps) {
    rx->seq = SEQ_IDLE;
    static_taps(rx);
  } else {
    rx->seq = SEQ_TIMING;
    centre_spike(rx);
  }
}

/* RUN */
int kd_rx_run(const kd_rx_config *config, kd_rx_result *result) {
  rx_t *rx = (rx_t *)calloc(1, sizeof(rx_t));
  kd_model_t *m = (kd_model_t *)calloc(1, sizeof(kd_model_t));
  long long count_end = config->symbols / config->p;
  long long limit = 40 * KD_SF_SYMBOLS / config->p + count_end;
  long long w;
  double time_start = 0.0;
  int finished = 0;
  int pol;

  memset(result, 0, sizeof(*result));
  result->acquired_clock = -1;
  setup(rx, m, config);

  for (w = 0; w < limit && !finished; w++) {
    double word = w > RX_TED_TO_PORT ? rx->port_word[(w - RX_TED_TO_PORT - 1) & (RX_WORD_RING - 1)] : 0.0;
    int track = !config->foe_hold && (rx->seq == SEQ_IDLE || rx->seq == SEQ_FRAME || rx->seq == SEQ_DD);

    kd_model_make_word_real(m, word);
    adapt_apply(rx, w);
    front_end(rx, w);
    mimo(rx, w);

    if (rx->seq == SEQ_CMA) converge_test(rx, w);
    else rx->converge_words = 0;
    if (rx->seq == SEQ_CMA && rx->seq_time < RX_START_WORDS) start_measure(rx, w);
    if (rx->seq == SEQ_CMA && rx->seq_time == RX_START_LOAD) start_load(rx);
    rx->mode_word[w & (RX_WORD_RING - 1)] = adapt_mode(rx);
    rx->run_word[w & (RX_WORD_RING - 1)] = rx->adapt_enable && rx->seq != SEQ_TIMING &&
                                           !(rx->seq == SEQ_CMA && rx->seq_time < RX_START_RUN);
    rx->gear_word[w & (RX_WORD_RING - 1)] = 0;
    if (rx->mode_word[w & (RX_WORD_RING - 1)] == MODE_CMA && rx->run_word[w & (RX_WORD_RING - 1)]) {
      rx->gear_word[w & (RX_WORD_RING - 1)] = rx->cfg.cma_gear > 0 && rx->cma_words >= rx->cfg.cma_gear;
      rx->cma_words++;
      memcpy(result->cma_taps, rx->taps, sizeof(result->cma_taps));
      memcpy(result->cma_align, rx->align, sizeof(result->cma_align));
    }
    foe(rx, w, track);
    frame_detect(rx, w, rx->seq != SEQ_TIMING && !(rx->seq == SEQ_CMA && rx->seq_time < rx->cfg.cma_hold));
    frame_confirm(rx, w);

    if (w >= 2) {
      cpr_batch(rx, w);
      cpr_output(rx, w - 1);
      frame_quadrant(rx, w - 1);
      adapt_gradient(rx, w - 1);
    }
    sequencer(rx, w);
    if (config->trace > 1) trace_link(rx, w);
    if (config->tap_change_clocks > 0 && w % config->tap_change_clocks == 0) tap_change(rx, w);

    /* count from the phase-search output of word w - 1 */
    if (rx->count_start < 0 && rx->done_clock >= 0 && w >= rx->done_clock + rx->cfg.settle_words) {
      long long delta = mod_sf(word_pos(rx, w - 1) - kd_sf_pos(m, (long long)rx->p * (w - 1)));
      rx->count_offset = delta > KD_SF_SYMBOLS / 2 ? delta - KD_SF_SYMBOLS : delta;
      rx->count_start = w - 1;
      time_start = m->t_last;
      result->acquired_clock = rx->done_clock;
      if (config->trace) printf("count: from clock %lld, transmitted index = stream %+lld\n", w, rx->count_offset);
    }
    if (rx->count_start < 0) continue;
    if (rx->frame.state != FRAME_LOCKED || count_word(rx, w - 1)) break;
    {
      double mu = rx->mu_word[w & (RX_WORD_RING - 1)];
      double port = rx->port_word[w & (RX_WORD_RING - 1)];
      rx->mu_sum += mu;
      rx->mu_square += mu * mu;
      rx->port_sum += port;
      rx->port_square += port * port;
    }
    if (config->trace && rx->count_words % (KD_SF_SYMBOLS / rx->p) == 0)
      printf("count: %lld words, %lld errors in %lld bits, BER %.4e, FOE %.0f steps, cog %.0f\n", rx->count_words,
             rx->count_errors, rx->count_bits, rx->count_bits ? (double)rx->count_errors / rx->count_bits : 0.0, rx->freq,
             rx->cog / 512.0);
    if (config->profile_words > 0 && rx->count_words % config->profile_words == 0) {
      printf("profile %lld: transmitted from %lld, errors X %lld Y %lld, increment %.5f rad per symbol\n",
             rx->count_words / config->profile_words - 1, (long long)rx->p * (w - config->profile_words) + rx->count_offset,
             rx->pol_errors[0] - rx->window_errors[0], rx->pol_errors[1] - rx->window_errors[1],
             RX_TWO_PI * (rx->freq + rx->foe_prop) / RX_NCO_TURN - RX_TWO_PI * m->fo_hz / m->symbol_rate);
      rx->window_errors[0] = rx->pol_errors[0];
      rx->window_errors[1] = rx->pol_errors[1];
    }
    if (rx->count_words == count_end) {
      finished = 1;
      result->drift_symbols = m->t_last - time_start - (double)(rx->count_words - 1) * rx->p;
    }
  }

  result->bits = rx->count_bits;
  result->errors = rx->count_errors;
  result->ber = rx->count_bits ? (double)rx->count_errors / (double)rx->count_bits : 1.0;
  result->clocks = w;
  if (rx->count_words > 0) {
    double n = (double)rx->count_words;
    result->mu_mean = rx->mu_sum / n;
    result->mu_rms = sqrt(fmax(0.0, rx->mu_square / n - result->mu_mean * result->mu_mean));
    result->word_mean = rx->port_sum / n;
    result->word_rms = sqrt(fmax(0.0, rx->port_square / n - result->word_mean * result->word_mean));
  }
  result->converge_time = rx->converge_time;
  result->erasure_bits = rx->erasure_bits;
  result->erasure_errors = rx->erasure_errors;
  result->mer_db = rx->error_power > 0.0 ? 10.0 * log10(rx->signal_power / rx->error_power) : 0.0;
  result->reacquisitions = rx->reacqs;
  result->slips = rx->slips;
  result->swap = rx->frame.swap;
  result->conj = rx->frame.conj;
  result->tap_shift = rx->tap_shift;
  result->foe_rad = RX_TWO_PI * (rx->freq + rx->foe_prop) / RX_NCO_TURN;
  memcpy(result->taps, rx->taps, sizeof(result->taps));
  memcpy(result->align, rx->align, sizeof(result->align));
  result->snr_frames = rx->snr_frames;
  memcpy(result->turn_pilots, rx->turn_pilots, sizeof(result->turn_pilots));
  memcpy(result->turn_wrong, rx->turn_wrong, sizeof(result->turn_wrong));
  memcpy(result->turn_groups, rx->turn_groups, sizeof(result->turn_groups));
  memcpy(result->turn_changes, rx->turn_changes, sizeof(result->turn_changes));
  memcpy(result->turn_lone, rx->turn_lone, sizeof(result->turn_lone));
  for (pol = 0; pol < 2; pol++) {
    int kind;
    for (kind = 0; kind < KD_RX_SNR_KINDS; kind++)
      result->snr_db[kind][pol] = rx->snr_frames ? rx->snr_sum[kind][pol] / rx->snr_frames : 0.0;
  }

  for (pol = 0; pol < 2; pol++) {
    free(rx->mimo_out[pol]);
    free(rx->foe_out[pol]);
    free(rx->cpr_out[pol]);
  }
  kd_model_release(m);
  free(m);
  free(rx);
  return finished ? 0 : 1;
}
