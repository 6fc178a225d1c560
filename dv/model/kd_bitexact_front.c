#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "kd_bitexact.h"

/* INTEGER HELPERS */
static long long floor_shift(long long value, int shift) {
  if (shift <= 0) return value * (1LL << -shift);
  return value >> shift; /* arithmetic on every compiler we use */
}

static long long round_shift(long long value, int shift) {
  return floor_shift(value + (1LL << (shift - 1)), shift);
}

static long long clamp_ll(long long value, long long low, long long high) {
  return value < low ? low : (value > high ? high : value);
}

static int sat_bits(long long value, int bits, int *saturated) {
  long long high = (1LL << (bits - 1)) - 1;
  long long low = -(1LL << (bits - 1));
  if (value > high) {
    *saturated = 1;
    return (int)high;
  }
  if (value < low) {
    *saturated = 1;
    return (int)low;
  }
  return (int)value;
}

static int sign_extend(int value, int bits) {
  int mask = (1 << bits) - 1;
  value &= mask;
  return (value & (1 << (bits - 1))) ? value - (1 << bits) : value;
}

static int log2_int(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

/* SIDEBAND */
int kd_bx_sb_pack(const kd_bx_sb_t *sb) {
  return (sb->pos & 0x3FFF) | (sb->pos_valid & 1) << 14 | (sb->commit & 1) << 15 |
         (sb->tag & 1) << 16 | (sb->clean & 1) << 17 | (sb->valid & 1) << 18;
}

void kd_bx_sb_unpack(int bits, kd_bx_sb_t *sb) {
  sb->pos = bits & 0x3FFF;
  sb->pos_valid = (bits >> 14) & 1;
  sb->commit = (bits >> 15) & 1;
  sb->tag = (bits >> 16) & 1;
  sb->clean = (bits >> 17) & 1;
  sb->valid = (bits >> 18) & 1;
}

/* I/Q SKEW TABLE
 * Row v + 32 delays a lane by v/64 sample. Copied from the generated skew package, which the
 * ingest note names as the table of the interpolator. */
const int kd_bx_skew_coef[65][5] = {
    {-36, 150, 171, -52, 23}, {-35, 145, 175, -52, 23}, {-35, 140, 180, -52, 23},
    {-34, 135, 185, -53, 23}, {-34, 130, 190, -53, 23}, {-33, 125, 193, -52, 23},
    {-32, 120, 197, -52, 23}, {-31, 115, 202, -52, 22}, {-30, 110, 205, -51, 22},
    {-30, 105, 210, -51, 22}, {-29, 100, 214, -50, 21}, {-27, 95, 216, -49, 21},
    {-26, 90, 220, -48, 20},  {-25, 85, 223, -47, 20},  {-24, 80, 227, -46, 19},
    {-23, 75, 230, -44, 18},  {-22, 70, 233, -43, 18},  {-20, 65, 235, -41, 17},
    {-19, 60, 238, -39, 16},  {-18, 55, 241, -37, 15},  {-16, 51, 242, -35, 14},
    {-15, 46, 245, -33, 13},  {-14, 41, 247, -30, 12},  {-12, 37, 248, -28, 11},
    {-11, 32, 250, -25, 10},  {-10, 28, 252, -23, 9},   {-8, 24, 252, -20, 8},
    {-7, 19, 255, -17, 6},    {-5, 15, 255, -14, 5},    {-4, 11, 255, -10, 4},
    {-3, 7, 256, -7, 3},      {-1, 4, 256, -4, 1},      {0, 0, 256, 0, 0},
    {1, -4, 256, 4, -1},      {3, -7, 256, 7, -3},      {4, -10, 255, 11, -4},
    {5, -14, 255, 15, -5},    {6, -17, 255, 19, -7},    {8, -20, 252, 24, -8},
    {9, -23, 252, 28, -10},   {10, -25, 250, 32, -11},  {11, -28, 248, 37, -12},
    {12, -30, 247, 41, -14},  {13, -33, 245, 46, -15},  {14, -35, 242, 51, -16},
    {15, -37, 241, 55, -18},  {16, -39, 238, 60, -19},  {17, -41, 235, 65, -20},
    {18, -43, 233, 70, -22},  {18, -44, 230, 75, -23},  {19, -46, 227, 80, -24},
    {20, -47, 223, 85, -25},  {20, -48, 220, 90, -26},  {21, -49, 216, 95, -27},
    {21, -50, 214, 100, -29}, {22, -51, 210, 105, -30}, {22, -51, 205, 110, -30},
    {22, -52, 202, 115, -31}, {23, -52, 197, 120, -32}, {23, -52, 193, 125, -33},
    {23, -53, 190, 130, -34}, {23, -53, 185, 135, -34}, {23, -52, 180, 140, -35},
    {23, -52, 175, 145, -35}, {23, -52, 171, 150, -36}};

/* KD_INGEST */
#define INGEST_DEPTH 12
#define INGEST_BULK 10

/* Clock offsets from the input clock of a word. A stage reads an estimator in the clock before
 * its register loads, and an update is written at the end of the clock in which the word sits
 * in the register the note names, which gives the design's loop delays of 7 and 9 words. */
#define USE_DC 4
#define USE_GAIN 5
#define USE_RHO 7
#define USE_QGAIN 9
#define UPDATE_DC 10
#define UPDATE_GAIN 13
#define UPDATE_RHO 15
#define UPDATE_QGAIN 17

/* Coverage of the ingest corners, for the testbench report */
enum {
  INGEST_COVER_COMMIT,
  INGEST_COVER_FREEZE_HOLD,
  INGEST_COVER_DC_CLAMP,
  INGEST_COVER_GAIN_CLAMP,
  INGEST_COVER_RHO_CLAMP,
  INGEST_COVER_QGAIN_CLAMP,
  INGEST_COVER_LOS_TOGGLE,
  INGEST_COVER_DESKEW_EDGE,
  INGEST_COVER_SKEW_EDGE,
  INGEST_COVER_UPDATES,
  INGEST_COVER_COUNT
};
static long long ingest_cover[INGEST_COVER_COUNT];

static long long clamp_counted(long long value, long long low, long long high, int item) {
  if (value < low || value > high) ingest_cover[item]++;
  return clamp_ll(value, low, high);
}

static kd_bx_ingest_word_t *ingest_word(kd_bx_ingest_t *unit, long long age) {
  long long index = unit->cycle - age;
  if (index < 0) return NULL;
  return &unit->ring[index % KD_BX_INGEST_RING];
}

void kd_bx_ingest_reset(kd_bx_ingest_t *unit, int p) {
  int lane, pol;
  memset(unit, 0, sizeof(*unit));
  unit->p = p;
  unit->s = 5 * p / 4;
  unit->log2p = log2_int(p);

  for (lane = 0; lane < KD_BX_NLANE; lane++) {
    unit->active.deskew[lane] = 0;
    unit->active.iq_skew[lane] = 0;
    unit->acc_dc[lane] = 0;
    unit->acc_gain[lane] = 364LL << 14;
  }
  unit->active.dc_enable = 1;
  unit->active.agc_enable = 1;
  unit->active.iq_enable = 1;
  unit->active.agc_target = 4096;
  unit->active.agc_shift = 10;
  unit->active.los_threshold = 64;
  unit->active.los_count = 256;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    unit->acc_rho[pol] = 0;
    unit->acc_qgain[pol] = 2048LL << 8;
  }
}

long long kd_bx_ingest_state(const kd_bx_ingest_t *unit, int which, int index) {
  switch (which) {
    case 0: return unit->acc_dc[index];
    case 1: return unit->acc_gain[index];
    case 2: return unit->acc_rho[index];
    default: return unit->acc_qgain[index];
  }
}

static int ingest_updates(const kd_bx_ingest_word_t *word) {
  return word->present && word->sb.valid && word->sb.clean && !word->low_power &&
         !word->low_power_before;
}

/* Input register, deskew window, interpolator, word flags and LOS */
static void ingest_enter(kd_bx_ingest_t *unit, kd_bx_ingest_word_t *word,
                         const kd_bx_ingest_word_t *before, const int *adc,
                         const kd_bx_sb_t *sb, const kd_bx_ingest_cfg_t *pending) {
  int s = unit->s;
  int lane, n, j;
  long long power = 0;
  int limit;

  if (sb->commit) {
    unit->active = *pending;
    ingest_cover[INGEST_COVER_COMMIT]++;
  }
  word->cfg = unit->active;
  word->present = 1;
  word->known = before != NULL && before->present;
  word->sb = *sb;
  word->sb.clean = sb->clean && unit->prev_clean;
  unit->prev_clean = sb->clean;

  word->clips = 0;
  for (lane = 0; lane < KD_BX_NLANE; lane++) {
    for (n = 0; n < s; n++) {
      int sample = sb->valid ? adc[lane * s + n] : 0;
      word->adc[lane][n] = sample;
      power += (long long)sample * sample;
      if (sample == 127 || sample == -128) word->clips++;
    }
  }

  word->low_power = sb->valid && power < (long long)5 * unit->p * word->cfg.los_threshold;
  word->low_power_before = unit->prev_low_power;
  unit->prev_low_power = word->low_power;

  /* qualified LOS */
  limit = word->cfg.los_count == 0 ? 1 : word->cfg.los_count;
  if (sb->valid) {
    if (word->low_power != unit->los) {
      unit->los_count++;
      if (unit->los_count >= limit) {
        unit->los = !unit->los;
        ingest_cover[INGEST_COVER_LOS_TOGGLE]++;
        unit->los_count = 0;
      }
    } else {
      unit->los_count = 0;
    }
  }
  word->los = unit->los;

  /* deskew window and fractional skew */
  for (lane = 0; lane < KD_BX_NLANE; lane++) {
    int stream[2 * KD_BX_MAX_S];
    int d = (int)clamp_ll(word->cfg.deskew[lane], -8, 8);
    int v = (int)clamp_ll(word->cfg.iq_skew[lane], -32, 32);
    const int *h = kd_bx_skew_coef[v + 32];
    if (d == 8 || d == -8) ingest_cover[INGEST_COVER_DESKEW_EDGE]++;
    if (v == 32 || v == -32) ingest_cover[INGEST_COVER_SKEW_EDGE]++;
    int start = s - 2 - INGEST_BULK - d;

    for (n = 0; n < s; n++) {
      stream[n] = word->known ? before->adc[lane][n] : 0;
      stream[s + n] = word->adc[lane][n];
    }
    for (n = 0; n < s; n++) {
      long long acc = 32;
      for (j = 0; j < 5; j++) acc += (long long)h[j] * stream[start + n + 4 - j];
      word->y[lane][n] = (int)floor_shift(acc, 6);
    }
  }
}

static void ingest_dc(kd_bx_ingest_t *unit, kd_bx_ingest_word_t *word) {
  int shift = 10 + unit->log2p;
  int lane, n;
  for (lane = 0; lane < KD_BX_NLANE; lane++) {
    long long dc = floor_shift(unit->acc_dc[lane], shift);
    long long sum = 0;
    for (n = 0; n < unit->s; n++) {
      word->z[lane][n] = word->cfg.dc_enable ? (int)(word->y[lane][n] - dc) : word->y[lane][n];
      sum += word->z[lane][n];
    }
    word->dc_sum[lane] = sum;
  }
}

static void ingest_gain(kd_bx_ingest_t *unit, kd_bx_ingest_word_t *word) {
  int lane, n;
  word->sat = 0;
  for (lane = 0; lane < KD_BX_NLANE; lane++) {
    long long gain = word->cfg.agc_enable ? floor_shift(unit->acc_gain[lane], 14) : 1024;
    long long target = ((long long)word->cfg.agc_target << unit->log2p) +
                       ((long long)word->cfg.agc_target << (unit->log2p - 2));
    long long power = 0;
    for (n = 0; n < unit->s; n++) {
      long long value = round_shift((long long)word->z[lane][n] * gain, 10);
      word->w[lane][n] = sat_bits(value, 11, &word->sat);
      power += (long long)word->w[lane][n] * word->w[lane][n];
    }
    word->gain_error[lane] = target - power;
  }
}

static int ingest_rho(const kd_bx_ingest_t *unit, const kd_bx_ingest_word_t *word, int pol) {
  if (!word->cfg.iq_enable) return 0;
  return (int)clamp_ll(floor_shift(unit->acc_rho[pol], 8), -1024, 1023);
}

static int ingest_qgain(const kd_bx_ingest_t *unit, const kd_bx_ingest_word_t *word, int pol) {
  if (!word->cfg.iq_enable) return 2048;
  return (int)clamp_ll(floor_shift(unit->acc_qgain[pol], 8), 1024, 4095);
}

static void ingest_iq_first(kd_bx_ingest_t *unit, kd_bx_ingest_word_t *word) {
  int pol, n;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    int rho = ingest_rho(unit, word, pol);
    long long sum = 0;
    for (n = 0; n < unit->s; n++) {
      int i_lane = word->w[2 * pol][n];
      int q_lane = word->w[2 * pol + 1][n];
      word->q1[pol][n] = q_lane - (int)round_shift((long long)i_lane * rho, 11);
      sum += (long long)i_lane * word->q1[pol][n];
    }
    word->rho_sum[pol] = sum;
  }
}

static void ingest_iq_second(kd_bx_ingest_t *unit, kd_bx_ingest_word_t *word) {
  int pol, n;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    int g = ingest_qgain(unit, word, pol);
    long long sum = 0;
    for (n = 0; n < unit->s; n++) {
      int i_out = sat_bits(word->w[2 * pol][n], 10, &word->sat);
      int q_out = sat_bits(round_shift((long long)word->q1[pol][n] * g, 11), 10, &word->sat);
      word->out[pol][n].re = i_out;
      word->out[pol][n].im = q_out;
      sum += (long long)i_out * i_out - (long long)q_out * q_out;
    }
    word->qgain_sum[pol] = sum;
  }
}

static void ingest_update(kd_bx_ingest_t *unit, int freeze) {
  kd_bx_ingest_word_t *word;
  int lane, pol;
  int shift_dc = 10 + unit->log2p;
  if (freeze) {
    static const int ages[4] = {UPDATE_DC, UPDATE_GAIN, UPDATE_RHO, UPDATE_QGAIN};
    int item;
    for (item = 0; item < 4; item++) {
      word = ingest_word(unit, ages[item]);
      if (word && ingest_updates(word)) ingest_cover[INGEST_COVER_FREEZE_HOLD]++;
    }
    return;
  }

  word = ingest_word(unit, UPDATE_DC);
  if (word && ingest_updates(word) && word->cfg.dc_enable) {
    for (lane = 0; lane < KD_BX_NLANE; lane++)
      unit->acc_dc[lane] = clamp_counted(unit->acc_dc[lane] + word->dc_sum[lane],
                                         -(256LL << shift_dc), (256LL << shift_dc) - 1,
                                         INGEST_COVER_DC_CLAMP);
    ingest_cover[INGEST_COVER_UPDATES]++;
  }

  word = ingest_word(unit, UPDATE_GAIN);
  if (word && ingest_updates(word) && word->cfg.agc_enable) {
    int shift = word->cfg.agc_shift + unit->log2p;
    for (lane = 0; lane < KD_BX_NLANE; lane++) {
      long long step = floor_shift(word->gain_error[lane] * 4096, shift);
      unit->acc_gain[lane] = clamp_counted(unit->acc_gain[lane] + step, 16LL << 14,
                                           (4096LL << 14) - 1, INGEST_COVER_GAIN_CLAMP);
    }
  }

  word = ingest_word(unit, UPDATE_RHO);
  if (word && ingest_updates(word) && word->cfg.iq_enable) {
    for (pol = 0; pol < KD_BX_NPOL; pol++)
      unit->acc_rho[pol] =
          clamp_counted(unit->acc_rho[pol] + floor_shift(word->rho_sum[pol], 3 + unit->log2p),
                        -(1024LL << 8), (1024LL << 8) - 1, INGEST_COVER_RHO_CLAMP);
  }

  word = ingest_word(unit, UPDATE_QGAIN);
  if (word && ingest_updates(word) && word->cfg.iq_enable) {
    for (pol = 0; pol < KD_BX_NPOL; pol++)
      unit->acc_qgain[pol] =
          clamp_counted(unit->acc_qgain[pol] + floor_shift(word->qgain_sum[pol], 4 + unit->log2p),
                        1024LL << 8, (4096LL << 8) - 1, INGEST_COVER_QGAIN_CLAMP);
  }
}

void kd_bx_ingest_step(kd_bx_ingest_t *unit, const int *adc, const kd_bx_sb_t *sb,
                       const kd_bx_ingest_cfg_t *pending, int freeze, kd_bx_ingest_out_t *out) {
  kd_bx_ingest_word_t *word = ingest_word(unit, 0);
  kd_bx_ingest_word_t *before = ingest_word(unit, 1);
  kd_bx_ingest_word_t *leaving;

  /* stages in flight, each reading the estimators as they stand in this clock */
  memset(word, 0, sizeof(*word));
  ingest_enter(unit, word, before, adc, sb, pending);
  if ((word = ingest_word(unit, USE_DC)) && word->present) ingest_dc(unit, word);
  if ((word = ingest_word(unit, USE_GAIN)) && word->present) ingest_gain(unit, word);
  if ((word = ingest_word(unit, USE_RHO)) && word->present) ingest_iq_first(unit, word);
  if ((word = ingest_word(unit, USE_QGAIN)) && word->present) ingest_iq_second(unit, word);

  /* word leaving */
  memset(out, 0, sizeof(*out));
  leaving = ingest_word(unit, INGEST_DEPTH);
  if (leaving && leaving->present) {
    out->sb = leaving->sb;
    out->known = leaving->known;
    memcpy(out->data, leaving->out, sizeof(out->data));
    out->los = leaving->los;
    out->low_power = leaving->low_power;
    out->clips = leaving->sb.valid ? leaving->clips : 0;
    out->sat = leaving->sb.valid ? leaving->sat : 0;
  }

  /* closing edge */
  ingest_update(unit, freeze);
  unit->cycle++;
}

/* KD_CDCOMP */
#define CDCOMP_DEPTH 30
#define CDCOMP_BINS_DEPTH 15
#define CD_PHASE_BITS 40

long long kd_bx_cd_phase_constant(void) {
  const double lambda = 1550e-9;
  const double bin = 240e6;
  const double light = 299792458.0;
  return llround(ldexp(lambda * lambda * bin * bin * 1e-3 / (2.0 * light), CD_PHASE_BITS));
}

void kd_bx_cdcomp_reset(kd_bx_cdcomp_t *unit, int p) {
  const double pi = 3.14159265358979323846;
  int t;
  memset(unit, 0, sizeof(*unit));
  unit->p = p;
  unit->s = 5 * p / 4;
  unit->n = 2 * p;
  unit->log2n = log2_int(unit->n);
  unit->nstage = (unit->log2n + 1) / 2;
  unit->data_w = 11 + unit->nstage + 2;
  for (t = 0; t < 256; t++) {
    unit->twiddle_cos[t] = (int)lround(2048.0 * cos(2.0 * pi * t / 256.0));
    unit->twiddle_sin[t] = (int)lround(2048.0 * sin(2.0 * pi * t / 256.0));
  }
  for (t = 0; t <= 256; t++) unit->quarter_sine[t] = (int)lround(1024.0 * sin(2.0 * pi * t / 1024.0));
}

static int cdcomp_radix(const kd_bx_cdcomp_t *unit, int stage) {
  return (stage == unit->nstage - 1 && (unit->log2n & 1)) ? 2 : 4;
}

/* Digit-reversed place of index k after the last stage */
static int cdcomp_place(const kd_bx_cdcomp_t *unit, int k) {
  int stage, place = 0;
  for (stage = 0; stage < unit->nstage; stage++) {
    int radix = cdcomp_radix(unit, stage);
    place = place * radix + k % radix;
    k /= radix;
  }
  return place;
}

static void cdcomp_check(const kd_bx_cdcomp_t *unit, long long value, int *overflow) {
  long long limit = 1LL << (unit->data_w - 1);
  if (value >= limit || value < -limit) *overflow = 1;
}

/* Multiply by u^power with u = -j forward, +j inverse */
static void rotate_quarter(long long *re, long long *im, int power, int inverse) {
  long long a = *re, b = *im;
  power &= 3;
  if (inverse && (power & 1)) power ^= 2;
  switch (power) {
    case 1: *re = b; *im = -a; break;
    case 2: *re = -a; *im = -b; break;
    case 3: *re = -b; *im = a; break;
    default: break;
  }
}

static void cdcomp_fft(const kd_bx_cdcomp_t *unit, long long *re, long long *im, int inverse,
                       int *overflow) {
  int n = unit->n;
  int span = n;
  int stage, group, offset, k, m, place;

  for (stage = 0; stage < unit->nstage; stage++) {
    int radix = cdcomp_radix(unit, stage);
    int stride = span / radix;
    int last = stage == unit->nstage - 1;

    for (group = 0; group < n / span; group++) {
      for (offset = 0; offset < stride; offset++) {
        int base = group * span + offset;
        long long x_re[4], x_im[4], y_re[4], y_im[4];
        for (m = 0; m < radix; m++) {
          x_re[m] = re[base + m * stride];
          x_im[m] = im[base + m * stride];
        }
        if (radix == 4) {
          for (k = 0; k < 4; k++) {
            long long sum_re = 1, sum_im = 1;
            for (m = 0; m < 4; m++) {
              long long a = x_re[m], b = x_im[m];
              rotate_quarter(&a, &b, k * m, inverse);
              sum_re += a;
              sum_im += b;
            }
            y_re[k] = floor_shift(sum_re, 1);
            y_im[k] = floor_shift(sum_im, 1);
          }
        } else if (!inverse) {
          y_re[0] = x_re[0] + x_re[1];
          y_im[0] = x_im[0] + x_im[1];
          y_re[1] = x_re[0] - x_re[1];
          y_im[1] = x_im[0] - x_im[1];
        } else {
          y_re[0] = floor_shift(x_re[0] + x_re[1] + 1, 1);
          y_im[0] = floor_shift(x_im[0] + x_im[1] + 1, 1);
          y_re[1] = floor_shift(x_re[0] - x_re[1] + 1, 1);
          y_im[1] = floor_shift(x_im[0] - x_im[1] + 1, 1);
        }
        for (k = 0; k < radix; k++) {
          re[base + k * stride] = y_re[k];
          im[base + k * stride] = y_im[k];
          cdcomp_check(unit, y_re[k], overflow);
          cdcomp_check(unit, y_im[k], overflow);
        }
      }
    }

    if (!last) {
      for (place = 0; place < n; place++) {
        int within = place % span;
        int t = ((within % stride) * (within / stride) * (256 / span)) % 256;
        if (t % 64 == 0) {
          rotate_quarter(&re[place], &im[place], t / 64, inverse);
        } else {
          long long c = unit->twiddle_cos[t];
          long long sn = inverse ? -unit->twiddle_sin[t] : unit->twiddle_sin[t];
          long long a = re[place], b = im[place];
          re[place] = round_shift(a * c + b * sn, 11);
          im[place] = round_shift(b * c - a * sn, 11);
        }
        cdcomp_check(unit, re[place], overflow);
        cdcomp_check(unit, im[place], overflow);
      }
    }
    span /= radix;
  }
}

static kd_bx_cplx_t cdcomp_coefficient(const kd_bx_cdcomp_t *unit, int cd, int bin) {
  const uint64_t mask = (1ULL << CD_PHASE_BITS) - 1;
  int signed_bin = bin < unit->n / 2 ? bin : bin - unit->n;
  long long product = (long long)cd * kd_bx_cd_phase_constant() * signed_bin * signed_bin;
  uint64_t phase = (uint64_t)product & mask;
  int index = (int)(((phase >> 29) + 1) >> 1) & 1023;
  int quadrant = index >> 8;
  int offset = index & 255;
  const int *table = unit->quarter_sine;
  kd_bx_cplx_t h;
  switch (quadrant) {
    case 0: h.re = table[256 - offset]; h.im = -table[offset]; break;
    case 1: h.re = -table[offset]; h.im = -table[256 - offset]; break;
    case 2: h.re = -table[256 - offset]; h.im = table[offset]; break;
    default: h.re = table[offset]; h.im = table[256 - offset]; break;
  }
  return h;
}

static void cdcomp_block(kd_bx_cdcomp_t *unit, kd_bx_cdcomp_word_t *word,
                         const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S]) {
  int n = unit->n, s = unit->s, overlap = n - s;
  int pol, index;
  word->sat_out = 0;
  word->sat_bins = 0;
  word->overflow = 0;

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    long long re[KD_BX_MAX_N], im[KD_BX_MAX_N];
    long long bin_re[KD_BX_MAX_N], bin_im[KD_BX_MAX_N];

    /* overlap-save block */
    for (index = 0; index < n; index++) {
      kd_bx_cplx_t sample = index < overlap ? unit->prev[pol][s - overlap + index]
                                            : data[pol][index - overlap];
      re[index] = 4LL * sample.re;
      im[index] = 4LL * sample.im;
    }
    cdcomp_fft(unit, re, im, 0, &word->overflow);

    /* bin multiply, bins back in natural order */
    for (index = 0; index < n; index++) {
      int place = cdcomp_place(unit, index);
      kd_bx_cplx_t h = cdcomp_coefficient(unit, word->cd, index);
      long long a = re[place], b = im[place];
      long long common = (long long)h.re * (a + b);
      long long z_re = common - b * (h.re + h.im);
      long long z_im = common + a * (h.im - h.re);
      bin_re[index] = round_shift(z_re, 10);
      bin_im[index] = round_shift(z_im, 10);
      cdcomp_check(unit, bin_re[index], &word->overflow);
      cdcomp_check(unit, bin_im[index], &word->overflow);
      word->bins[pol][index].re = sat_bits(round_shift(z_re, 11), 12, &word->sat_bins);
      word->bins[pol][index].im = sat_bits(round_shift(z_im, 11), 12, &word->sat_bins);
    }

    cdcomp_fft(unit, bin_re, bin_im, 1, &word->overflow);

    /* keep window */
    for (index = 0; index < s; index++) {
      int place = cdcomp_place(unit, overlap / 2 + index);
      word->out[pol][index].re = sat_bits(round_shift(bin_re[place], 2), 10, &word->sat_out);
      word->out[pol][index].im = sat_bits(round_shift(bin_im[place], 2), 10, &word->sat_out);
    }
  }
}

void kd_bx_cdcomp_step(kd_bx_cdcomp_t *unit, const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S],
                       const kd_bx_sb_t *sb, int cd_pending, kd_bx_cdcomp_out_t *out) {
  kd_bx_cdcomp_word_t *word = &unit->ring[unit->cycle % KD_BX_CDCOMP_RING];
  kd_bx_cdcomp_word_t *leaving;

  memset(out, 0, sizeof(*out));
  out->cd_in_use = unit->cd_active;

  /* entering word */
  if (sb->commit) unit->cd_active = cd_pending;
  word->present = 1;
  word->known = unit->prev_present;
  word->cd = unit->cd_active;
  word->sb = *sb;
  word->sb.clean = sb->clean && unit->prev_clean;
  unit->prev_clean = sb->clean;
  cdcomp_block(unit, word, data);
  memcpy(unit->prev, data, sizeof(unit->prev));
  unit->prev_present = 1;

  /* bins and output leaving in this clock */
  if (unit->cycle >= CDCOMP_BINS_DEPTH) {
    leaving = &unit->ring[(unit->cycle - CDCOMP_BINS_DEPTH) % KD_BX_CDCOMP_RING];
    out->bins_sb = leaving->sb;
    out->bins_known = leaving->known;
    memcpy(out->bins, leaving->bins, sizeof(out->bins));
    if (leaving->sb.clean && leaving->sat_bins) out->sat = 1;
    out->overflow |= leaving->overflow;
  }
  if (unit->cycle >= CDCOMP_DEPTH) {
    leaving = &unit->ring[(unit->cycle - CDCOMP_DEPTH) % KD_BX_CDCOMP_RING];
    out->sb = leaving->sb;
    out->known = leaving->known;
    memcpy(out->data, leaving->out, sizeof(out->data));
    if (leaving->sb.clean && leaving->sat_out) out->sat = 1;
  }
  unit->cycle++;
}

/* KD_TIMING */
#define TIMING_DEPTH 16
#define DETECT_DEPTH 22
#define LOCK_UPDATES 32
#define LOCK_SHIFT 5 /* lock filter length while unlocked */
#define ERR_BITS 20

/* Clock alignments the unit note leaves open, each matched against the design */
#define MU_AGE 7  /* input clock of a word to the fine phase it uses */
#define SAT_AGE_RESAMP 15
#define SAT_AGE_INTERP 17
#define SAT_AGE_LOOP 2 /* clock of a loop clamp to its event, from the unit note */

static const int cordic_atan[12] = {131072, 77376, 40884, 20753, 10417, 5213,
                                    2607,   1304,  652,   326,   163,   81};

static double bessel_i0(double x) {
  double sum = 1.0, term = 1.0;
  int k;
  for (k = 1; k < 60; k++) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

/* 128-tap Kaiser sinc in 8 phases of 16 taps. Each phase is scaled to a sum of one, rounded,
 * and its largest taps move by one LSB until it sums to exactly 1024. */
static void timing_make_coef(kd_bx_timing_t *unit) {
  const double pi = 3.14159265358979323846;
  double beta = 0.5842 * pow(27.0, 0.4) + 0.07886 * 27.0;
  double taps[128];
  int n, phase, j;

  for (n = 0; n < 128; n++) {
    double t = (n - 63.5) / 8.0;
    double r = 2.0 * n / 127.0 - 1.0;
    taps[n] = sin(pi * t) / (pi * t) * bessel_i0(beta * sqrt(1.0 - r * r)) / bessel_i0(beta);
  }

  for (phase = 0; phase < 8; phase++) {
    double phase_sum = 0.0;
    int order[16];
    int sum = 0, error, step, rank, other;
    for (j = 0; j < 16; j++) phase_sum += taps[phase + 8 * j];
    for (j = 0; j < 16; j++) {
      unit->coef[phase][j] = (int)lround(1024.0 * taps[phase + 8 * j] / phase_sum);
      sum += unit->coef[phase][j];
      order[j] = j;
    }

    /* largest taps first, the earlier tap on a tie */
    for (rank = 1; rank < 16; rank++) {
      for (other = rank; other > 0; other--) {
        int a = order[other - 1], b = order[other];
        if (unit->coef[phase][b] <= unit->coef[phase][a]) break;
        order[other - 1] = b;
        order[other] = a;
      }
    }
    error = 1024 - sum;
    step = error > 0 ? 1 : -1;
    for (rank = 0; error != 0; rank++, error -= step) unit->coef[phase][order[rank]] += step;
  }
}

/* Lock filter length while locked, 16 detector windows, and the fraction bits of the filter */
static int timing_hold_shift(const kd_bx_timing_t *unit) { return 4 + unit->log2window; }

static long long timing_lock_filter_reset(const kd_bx_timing_t *unit) {
  return (1LL << (ERR_BITS + timing_hold_shift(unit))) - 1;
}

void kd_bx_timing_reset(kd_bx_timing_t *unit, int p) {
  static const int sizes[4][7] = {{16, 26, 10, 15, 16, 1, 734003},
                                  {32, 51, 20, 31, 8, 0, 730726},
                                  {64, 102, 40, 62, 4, 0, 730726},
                                  {128, 205, 81, 124, 2, 0, 734822}};
  int row;
  memset(unit, 0, sizeof(*unit));
  unit->p = p;
  unit->s = 5 * p / 4;
  unit->n = 2 * p;
  unit->t2 = 2 * p;
  for (row = 0; row < 4; row++) {
    if (sizes[row][0] != p) continue;
    unit->lag = sizes[row][1];
    unit->first = sizes[row][2];
    unit->last = sizes[row][3];
    unit->window = sizes[row][4];
    unit->taper = sizes[row][5];
    unit->bias = sizes[row][6];
  }
  unit->log2window = log2_int(unit->window);
  unit->pn = log2_int(128 / p);
  timing_make_coef(unit);

  unit->enable = 1;
  unit->kp_shift = 6;
  unit->ki_shift = p == 16 ? 9 : 8;
  unit->lock_filter = timing_lock_filter_reset(unit);
}

/* BIAS of the note's formula, checked against its table. The tapered pairing centres the
 * pairing phase on sample N/2 of the block instead of (N-1)/2. */
int kd_bx_timing_bias(int p, int taper) {
  double lag = floor(1.6 * p + taper / 2.0 + 0.5);
  double delta = lag - 1.6 * p;
  double n = 2.0 * p;
  double centre = taper ? n / 2.0 : (n - 1.0) / 2.0;
  double turns = 2.0 * (0.35 - 0.3 * p - delta * centre / n);
  return (int)floor((turns - floor(turns)) * 1048576.0 + 0.5);
}

static int timing_index(long long cycle) { return (int)(cycle % KD_BX_TIMING_RING); }

static void timing_event(kd_bx_timing_t *unit, long long cycle) {
  if (cycle >= unit->cycle) unit->sat_events[timing_index(cycle)] = 1;
}

static void timing_resample(kd_bx_timing_t *unit, kd_bx_timing_word_t *word,
                            const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S]) {
  int s = unit->s, pol, i, j;
  word->sat_resamp = 0;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    kd_bx_cplx_t stream[2 * KD_BX_MAX_S];
    for (i = 0; i < s; i++) {
      stream[i] = unit->prev[pol][i];
      stream[s + i] = data[pol][i];
    }
    for (i = 0; i < unit->t2; i++) {
      int phase = (5 * i) % 8;
      int base = s + (5 * i) / 8;
      long long acc_re = 0, acc_im = 0, value_re, value_im;
      for (j = 0; j < 16; j++) {
        acc_re += (long long)stream[base - j].re * unit->coef[phase][j];
        acc_im += (long long)stream[base - j].im * unit->coef[phase][j];
      }
      value_re = floor_shift(acc_re + 512, 10);
      value_im = floor_shift(acc_im + 512, 10);
      word->resampled[pol][i].re = (int)clamp_ll(value_re, -511, 511);
      word->resampled[pol][i].im = (int)clamp_ll(value_im, -511, 511);
      if (value_re != word->resampled[pol][i].re || value_im != word->resampled[pol][i].im)
        word->sat_resamp = 1;
    }
  }
}

static void timing_weights(int mu, int weight[4], int *back) {
  int t;
  long long t2, t3, a, c, d;
  *back = mu < 0;
  t = *back ? mu + 1024 : mu;
  t2 = floor_shift((long long)t * t + 512, 10);
  t3 = floor_shift(t2 * t + 512, 10);
  a = -t3 + 3 * t2 - 2 * t;
  c = 3 * (-t3 + t2 + 2 * t);
  d = t3 - t;
  weight[0] = (int)floor_shift(a * 10923 + 32768, 16);
  weight[2] = (int)floor_shift(c * 10923 + 32768, 16);
  weight[3] = (int)floor_shift(d * 10923 + 32768, 16);
  weight[1] = 1024 - weight[0] - weight[2] - weight[3];
}

static void timing_interpolate(kd_bx_timing_t *unit, kd_bx_timing_word_t *word,
                               const kd_bx_timing_word_t *before, int mu) {
  int weight[4], back, pol, i, tap;
  int t2 = unit->t2;
  timing_weights(mu, weight, &back);
  word->mu = mu;
  word->sat_interp = 0;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (i = 0; i < t2; i++) {
      long long acc_re = 512, acc_im = 512, value_re, value_im;
      for (tap = 0; tap < 4; tap++) {
        int index = i - 3 - back + tap;
        kd_bx_cplx_t x = index >= 0 ? word->resampled[pol][index]
                                    : before->resampled[pol][t2 + index];
        acc_re += (long long)weight[tap] * x.re;
        acc_im += (long long)weight[tap] * x.im;
      }
      value_re = floor_shift(acc_re, 10);
      value_im = floor_shift(acc_im, 10);
      word->out[pol][i].re = (int)clamp_ll(value_re, -511, 511);
      word->out[pol][i].im = (int)clamp_ll(value_im, -511, 511);
      if (value_re != word->out[pol][i].re || value_im != word->out[pol][i].im)
        word->sat_interp = 1;
    }
  }
}

static int highest_bit(unsigned long long value) {
  int bit = -1;
  while (value) {
    bit++;
    value >>= 1;
  }
  return bit;
}

/* v XOR sign(v) */
static unsigned long long ones_magnitude(long long value) {
  return (unsigned long long)(value < 0 ? ~value : value);
}

static long long wrap_signed(long long value, int bits) {
  unsigned long long mask = (1ULL << bits) - 1;
  unsigned long long raw = (unsigned long long)value & mask;
  return (raw & (1ULL << (bits - 1))) ? (long long)raw - (1LL << bits) : (long long)raw;
}

/* Window sums, normalization, determinant, CORDIC, error and metric */
static void timing_detect(kd_bx_timing_t *unit, kd_bx_timing_block_t *block) {
  long long window[4][2] = {{0}};
  long long norm[4][2];
  unsigned long long m1 = 0, m2, metric;
  int s1, s2, item, part, age, i, left, right;
  long long det_re, det_im, v_re, v_im, x, y, z, rounded;

  block->window_clean = 1;
  for (age = 0; age < unit->window; age++) {
    const kd_bx_timing_block_t *old;
    if (unit->cycle - age < 0) {
      block->window_clean = 0;
      continue;
    }
    old = &unit->blocks[timing_index(unit->cycle - age)];
    if (!old->present || !old->clean) block->window_clean = 0;
    if (!old->present) continue;
    for (item = 0; item < 4; item++)
      for (part = 0; part < 2; part++) window[item][part] += old->corr[item][part];
  }

  for (item = 0; item < 4; item++)
    for (part = 0; part < 2; part++) m1 |= ones_magnitude(window[item][part]);
  s1 = m1 < (1ULL << 15) ? 0 : highest_bit(m1) - 14;
  for (item = 0; item < 4; item++)
    for (part = 0; part < 2; part++) norm[item][part] = window[item][part] >> s1;

  /* XX * YY - XY * YX */
  det_re = norm[0][0] * norm[3][0] - norm[0][1] * norm[3][1] -
           (norm[1][0] * norm[2][0] - norm[1][1] * norm[2][1]);
  det_im = norm[0][0] * norm[3][1] + norm[0][1] * norm[3][0] -
           (norm[1][0] * norm[2][1] + norm[1][1] * norm[2][0]);
  m2 = ones_magnitude(det_re) | ones_magnitude(det_im);
  s2 = m2 < (1ULL << 19) ? 0 : highest_bit(m2) - 18;
  v_re = det_re >> s2;
  v_im = det_im >> s2;

  /* vectoring CORDIC, one's complement pre-rotation */
  if (v_re >= 0) {
    x = v_re;
    y = v_im;
    z = 0;
  } else if (v_im >= 0) {
    x = v_im;
    y = ~v_re;
    z = 1LL << 18;
  } else {
    x = ~v_im;
    y = v_re;
    z = 3LL << 18;
  }
  for (i = 0; i < 12; i++) {
    long long next_x, next_y;
    if (y >= 0) {
      next_x = x + (y >> i);
      next_y = y - (x >> i);
      z += cordic_atan[i];
    } else {
      next_x = x - (y >> i);
      next_y = y + (x >> i);
      z -= cordic_atan[i];
    }
    x = wrap_signed(next_x, 22);
    y = wrap_signed(next_y, 22);
    z &= (1 << 20) - 1;
  }
  block->error = m2 == 0 ? 0 : (int)(wrap_signed(z - unit->bias, 20) >> 4);

  /* metric, scaled back to one block */
  rounded = (x * 39797 + (1LL << 15)) >> 16;
  if (rounded < 0) rounded = 0;
  left = 2 * s1 + s2;
  right = 16 + 2 * unit->log2window;
  if (left >= right) {
    int shift = left - right;
    metric = shift >= 40 || ((unsigned long long)rounded >> (63 - shift)) != 0
                 ? ~0ULL
                 : (unsigned long long)rounded << shift;
  } else {
    metric = (unsigned long long)rounded >> (right - left);
  }
  block->metric = metric > 0xFFFFFFFFULL ? 0xFFFFFFFFULL : metric;
}

static void timing_block(kd_bx_timing_t *unit, kd_bx_timing_block_t *block,
                         const kd_bx_cplx_t bins[KD_BX_NPOL][KD_BX_MAX_N], const kd_bx_sb_t *sb) {
  static const int pairs[4][2] = {{0, 0}, {0, 1}, {1, 0}, {1, 1}};
  int item, k;
  block->present = 1;
  block->clean = sb->valid && sb->clean;
  for (item = 0; item < 4; item++) {
    long long sum_re = 0, sum_im = 0;
    if (block->clean) {
      for (k = unit->first; k <= unit->last; k++) {
        int paired = ((k - unit->lag) % unit->n + unit->n) % unit->n;
        kd_bx_cplx_t f = bins[pairs[item][0]][k];
        kd_bx_cplx_t g = bins[pairs[item][1]][paired];
        if (unit->taper) {
          kd_bx_cplx_t next = bins[pairs[item][1]][(paired + 1) % unit->n];
          g.re -= next.re;
          g.im -= next.im;
        }
        sum_re += (long long)f.re * g.re + (long long)f.im * g.im;
        sum_im += (long long)f.im * g.re - (long long)f.re * g.im;
      }
    }
    block->corr[item][0] = sum_re;
    block->corr[item][1] = sum_im;
  }
  timing_detect(unit, block);
}

/* LOOP CONTROL
 * One action per clock t, from the inputs of t: restart, freeze, stop, update or none. An update
 * writes the turn count and previous error at the end of t, the integrator, proportional term,
 * smoother and lock filter at the end of t + 1, and judges lock at the end of t + 2. A restart
 * or a stop wins over the update writes that fall at the end of its own clock, and returns the
 * loop to acquisition. */
static void timing_restart(kd_bx_timing_t *unit) {
  unit->turns = 0;
  unit->previous_error = 0;
  unit->acc = 0;
  unit->prop = 0;
  unit->smooth = 0;
  unit->lock_filter = timing_lock_filter_reset(unit);
  unit->lock_run = 0;
  unit->locked = 0;
  unit->tracking = 0;
}

static void timing_stop(kd_bx_timing_t *unit) {
  unit->turns = 0;
  unit->lock_filter = timing_lock_filter_reset(unit);
  unit->lock_run = 0;
  unit->locked = 0;
  unit->tracking = 0;
}

/* Lock judgement on the lock filter as it stands in the clock of the judgement */
static void timing_judge_lock(kd_bx_timing_t *unit) {
  long long level = unit->lock_filter >> timing_hold_shift(unit);
  if (level < 6554) {
    if (unit->lock_run < LOCK_UPDATES) unit->lock_run++;
    if (unit->lock_run == LOCK_UPDATES) unit->locked = 1;
  } else {
    unit->lock_run = 0;
  }
  if (level >= 13107) unit->locked = 0;
}

/* Second clock of an update: filter registers from the error taken one clock earlier. The lock
 * filter length follows the lock indicator as it stands before this edge. */
static void timing_filter(kd_bx_timing_t *unit, int err, int locked) {
  int hold = timing_hold_shift(unit);
  long long magnitude = err < 0 ? -err : err;
  long long next_acc;
  next_acc = unit->acc + floor_shift((long long)err * 65536, unit->ki_shift - unit->pn);
  if (next_acc > (1LL << 37) - 1 || next_acc < -((1LL << 37) - 1))
    timing_event(unit, unit->cycle + SAT_AGE_LOOP);
  unit->acc = clamp_ll(next_acc, -((1LL << 37) - 1), (1LL << 37) - 1);
  unit->prop = floor_shift((long long)err * (1LL << 22), unit->kp_shift - unit->pn);
  if (locked)
    unit->lock_filter += magnitude - (unit->lock_filter >> hold);
  else
    unit->lock_filter += (magnitude << (hold - LOCK_SHIFT)) - (unit->lock_filter >> LOCK_SHIFT);
  unit->lock_filter &= timing_lock_filter_reset(unit);
  unit->smooth = wrap_signed(unit->smooth - (unit->smooth >> 5) + err, 25);
}

/* Closing edge of the clock in which the detector word of the bins of DETECT_DEPTH clocks
 * earlier reaches the loop */
static void timing_loop_edge(kd_bx_timing_t *unit, int freeze, int running, int reacquire,
                             int new_set, int cog) {
  long long detector = unit->cycle - DETECT_DEPTH;
  const kd_bx_timing_block_t *block = NULL;
  int usable = 0, pass = 1, judge, filter, filter_err, error, turn, locked;

  if (detector >= 0) block = &unit->blocks[timing_index(detector)];
  if (block && block->present && block->window_clean) {
    long long mean = unit->mean_sum >> 4;
    unit->mean_sum += (long long)block->metric - (unit->mean_sum >> 4);
    pass = (long long)block->metric >= mean >> 1;
    usable = 1;
  }

  /* writes of earlier updates that fall at this edge */
  judge = unit->update_age[1];
  filter = unit->update_age[0];
  filter_err = unit->update_err;
  unit->update_age[1] = unit->update_age[0];
  unit->update_age[0] = 0;

  if (reacquire || (new_set && !unit->locked)) {
    timing_restart(unit);
    return;
  }
  if (!freeze && !running) {
    timing_stop(unit);
    return;
  }
  if (unit->locked) unit->tracking = 1;
  locked = unit->locked;
  if (judge) timing_judge_lock(unit);
  if (filter) timing_filter(unit, filter_err, locked);
  if (freeze || !usable || !pass) return;

  /* first clock of an update: unwrap in acquisition only, and a word whose wrap would pass the
   * turn limit is dropped */
  error = block->error;
  turn = 0;
  if (!unit->tracking) {
    if (unit->previous_error > 16384 && error < -16384) turn = 1;
    if (unit->previous_error < -16384 && error > 16384) turn = -1;
  }
  if (unit->turns + turn > 3 || unit->turns + turn < -3) return;
  unit->turns += turn;
  unit->previous_error = error;
  unit->update_err = unit->turns * 65536 + error + cog;
  unit->update_age[0] = 1;
}

void kd_bx_timing_step(kd_bx_timing_t *unit, const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S],
                       const kd_bx_sb_t *sb, const kd_bx_cplx_t bins[KD_BX_NPOL][KD_BX_MAX_N],
                       const kd_bx_sb_t *bins_sb, int bins_new, const int pending[3],
                       int freeze, int track, int reacquire, int cog, kd_bx_timing_out_t *out) {
  int now = timing_index(unit->cycle);
  int new_set;
  kd_bx_timing_word_t *word = &unit->words[now];
  kd_bx_timing_block_t *block = &unit->blocks[now];
  long long word_sum;
  int next_word, next_mu;

  /* outputs of this clock */
  memset(out, 0, sizeof(*out));
  out->clkctl = unit->control_word;
  out->locked = unit->locked;
  unit->mu_history[now] = unit->mu;
  if (unit->cycle >= TIMING_DEPTH) {
    long long entered = unit->cycle - TIMING_DEPTH;
    kd_bx_timing_word_t *leaving = &unit->words[timing_index(entered)];
    if (leaving->present) {
      int mu = unit->mu_history[timing_index(entered + MU_AGE)];
      if (leaving->known) {
        timing_interpolate(unit, leaving, &unit->words[timing_index(entered - 1)], mu);
        if (leaving->sb.valid && leaving->sat_interp)
          timing_event(unit, entered + SAT_AGE_INTERP);
      }
      out->sb = leaving->sb;
      out->known = leaving->known;
      memcpy(out->data, leaving->out, sizeof(out->data));
      out->mu = mu;
    }
  }
  if (unit->cycle >= DETECT_DEPTH) {
    const kd_bx_timing_block_t *detected =
        &unit->blocks[timing_index(unit->cycle - DETECT_DEPTH)];
    if (detected->present) {
      out->metric = detected->metric;
      out->metric_valid = detected->window_clean;
    }
  }

  /* the restart on a new set falls on the last detector word whose window holds an old block */
  unit->new_set_history[now] = bins_new;
  new_set = unit->cycle >= 20 + unit->window &&
            unit->new_set_history[timing_index(unit->cycle - 20 - unit->window)];

  /* data word entering */
  memset(word, 0, sizeof(*word));
  word->present = 1;
  word->known = unit->prev_present;
  word->sb = *sb;
  word->sb.clean = sb->clean && unit->prev_clean;
  unit->prev_clean = sb->clean;
  timing_resample(unit, word, data);
  if (sb->valid && word->sat_resamp) timing_event(unit, unit->cycle + SAT_AGE_RESAMP);
  memcpy(unit->prev, data, sizeof(unit->prev));
  unit->prev_present = 1;

  /* bins entering */
  memset(block, 0, sizeof(*block));
  timing_block(unit, block, bins, bins_sb);

  /* closing edge: control word and fine phase from the registers before the update */
  word_sum = floor_shift(unit->acc + unit->prop + (1LL << 21), 22);
  next_word = (int)clamp_ll(word_sum, -32768, 32767);
  if (next_word != word_sum) timing_event(unit, unit->cycle + SAT_AGE_LOOP);
  next_mu = (int)clamp_ll(-((unit->smooth >> 5) >> 6), -512, 512);
  timing_loop_edge(unit, freeze, unit->enable && track, reacquire, new_set, cog);
  unit->control_word = next_word;
  unit->mu = next_mu;
  if (sb->commit) {
    unit->enable = pending[0];
    unit->kp_shift = pending[1];
    unit->ki_shift = pending[2];
  }

  /* events of this clock, the unwrap event of the update just taken among them */
  out->sat = unit->sat_events[now];
  unit->sat_events[now] = 0;
  unit->cycle++;
}

/* TESTBENCH RANDOM SOURCE */
static uint64_t front_rng = 0x9E3779B97F4A7C15ull;

static uint64_t front_next(void) {
  uint64_t z = (front_rng += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void bx_front_seed(int seed) { front_rng = 0x243F6A8885A308D3ull ^ (uint64_t)(uint32_t)seed; }

double bx_front_gauss(void) {
  double u1 = 1.0 - (double)(front_next() >> 11) * (1.0 / 9007199254740992.0);
  double u2 = (double)(front_next() >> 11) * (1.0 / 9007199254740992.0);
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

int bx_front_uniform(int range) {
  if (range <= 1) return 0;
  return (int)(front_next() % (uint64_t)range);
}

/* INGEST DPI */
static kd_bx_ingest_t ingest_unit;
static kd_bx_ingest_out_t ingest_out;

void bx_ingest_reset(int p) { kd_bx_ingest_reset(&ingest_unit, p); }

void bx_ingest_step(const int *adc, int sb_bits, const int *cfg, int freeze, int *data,
                    int *ctrl) {
  kd_bx_sb_t sb;
  kd_bx_ingest_cfg_t pending;
  int lane, pol, n;
  int s = ingest_unit.s;

  kd_bx_sb_unpack(sb_bits, &sb);
  for (lane = 0; lane < KD_BX_NLANE; lane++) {
    pending.deskew[lane] = sign_extend(cfg[lane], 5);
    pending.iq_skew[lane] = sign_extend(cfg[4 + lane], 7);
  }
  pending.dc_enable = cfg[8] & 1;
  pending.agc_enable = cfg[9] & 1;
  pending.iq_enable = cfg[10] & 1;
  pending.agc_target = cfg[11] & 0xFFFF;
  pending.agc_shift = cfg[12] & 0xF;
  pending.los_threshold = cfg[13] & 0xFFFF;
  pending.los_count = cfg[14] & 0xFFFF;

  kd_bx_ingest_step(&ingest_unit, adc, &sb, &pending, freeze, &ingest_out);

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (n = 0; n < s; n++) {
      data[2 * (pol * s + n)] = ingest_out.data[pol][n].re;
      data[2 * (pol * s + n) + 1] = ingest_out.data[pol][n].im;
    }
  }
  ctrl[0] = kd_bx_sb_pack(&ingest_out.sb);
  ctrl[1] = ingest_out.known;
  ctrl[2] = ingest_out.los;
  ctrl[3] = ingest_out.low_power;
  ctrl[4] = ingest_out.clips;
  ctrl[5] = ingest_out.sat;
}

long long bx_ingest_cover(int item) {
  return item >= 0 && item < INGEST_COVER_COUNT ? ingest_cover[item] : 0;
}

long long bx_ingest_state(int which, int index) {
  return kd_bx_ingest_state(&ingest_unit, which, index);
}

/* CDCOMP DPI */
static kd_bx_cdcomp_t cdcomp_unit;
static kd_bx_cdcomp_out_t cdcomp_out;

void bx_cdcomp_reset(int p) { kd_bx_cdcomp_reset(&cdcomp_unit, p); }

void bx_cdcomp_step(const int *data, int sb_bits, int cd_pending, int *out, int *bins,
                    int *ctrl) {
  static kd_bx_cplx_t samples[KD_BX_NPOL][KD_BX_MAX_S];
  kd_bx_sb_t sb;
  int pol, index;
  int s = cdcomp_unit.s, n = cdcomp_unit.n;

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (index = 0; index < s; index++) {
      samples[pol][index].re = data[2 * (pol * s + index)];
      samples[pol][index].im = data[2 * (pol * s + index) + 1];
    }
  }
  kd_bx_sb_unpack(sb_bits, &sb);
  kd_bx_cdcomp_step(&cdcomp_unit, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])samples, &sb,
                    sign_extend(cd_pending, 16), &cdcomp_out);

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (index = 0; index < s; index++) {
      out[2 * (pol * s + index)] = cdcomp_out.data[pol][index].re;
      out[2 * (pol * s + index) + 1] = cdcomp_out.data[pol][index].im;
    }
    for (index = 0; index < n; index++) {
      bins[2 * (pol * n + index)] = cdcomp_out.bins[pol][index].re;
      bins[2 * (pol * n + index) + 1] = cdcomp_out.bins[pol][index].im;
    }
  }
  ctrl[0] = kd_bx_sb_pack(&cdcomp_out.sb);
  ctrl[1] = cdcomp_out.known;
  ctrl[2] = kd_bx_sb_pack(&cdcomp_out.bins_sb);
  ctrl[3] = cdcomp_out.bins_known;
  ctrl[4] = cdcomp_out.cd_in_use;
  ctrl[5] = cdcomp_out.sat;
  ctrl[6] = cdcomp_out.overflow;
}

/* TIMING DPI */
static kd_bx_timing_t timing_unit;
static kd_bx_timing_out_t timing_out;

void bx_timing_reset(int p) { kd_bx_timing_reset(&timing_unit, p); }

void bx_timing_step(const int *data, int sb_bits, const int *bins, int bins_sb_bits,
                    const int *cfg, const int *seq, int cog, int *out, int *ctrl) {
  static kd_bx_cplx_t samples[KD_BX_NPOL][KD_BX_MAX_S];
  static kd_bx_cplx_t bin_values[KD_BX_NPOL][KD_BX_MAX_N];
  kd_bx_sb_t sb, bins_sb;
  int pending[3];
  int pol, index;
  int s = timing_unit.s, n = timing_unit.n, t2 = timing_unit.t2;

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (index = 0; index < s; index++) {
      samples[pol][index].re = data[2 * (pol * s + index)];
      samples[pol][index].im = data[2 * (pol * s + index) + 1];
    }
    for (index = 0; index < n; index++) {
      bin_values[pol][index].re = bins[2 * (pol * n + index)];
      bin_values[pol][index].im = bins[2 * (pol * n + index) + 1];
    }
  }
  kd_bx_sb_unpack(sb_bits, &sb);
  kd_bx_sb_unpack(bins_sb_bits, &bins_sb);
  pending[0] = cfg[0] & 1;
  pending[1] = cfg[1] & 15;
  pending[2] = cfg[2] & 15;
  kd_bx_timing_step(&timing_unit, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])samples, &sb,
                    (const kd_bx_cplx_t(*)[KD_BX_MAX_N])bin_values, &bins_sb, seq[3] & 1,
                    pending, seq[0] & 1, seq[1] & 1, seq[2] & 1, sign_extend(cog, 16),
                    &timing_out);

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (index = 0; index < t2; index++) {
      out[2 * (pol * t2 + index)] = timing_out.data[pol][index].re;
      out[2 * (pol * t2 + index) + 1] = timing_out.data[pol][index].im;
    }
  }
  ctrl[0] = kd_bx_sb_pack(&timing_out.sb);
  ctrl[1] = timing_out.known;
  ctrl[2] = (int)(timing_out.metric & 0xFFFF);
  ctrl[3] = (int)((timing_out.metric >> 16) & 0xFFFF);
  ctrl[4] = timing_out.metric_valid;
  ctrl[5] = timing_out.clkctl;
  ctrl[6] = timing_out.locked;
  ctrl[7] = timing_out.sat;
  ctrl[8] = timing_out.mu;
}

int bx_timing_bias_check(void) {
  return kd_bx_timing_bias(timing_unit.p, timing_unit.taper) == timing_unit.bias;
}

long long bx_timing_state(int which) {
  switch (which) {
    case 0: return timing_unit.turns;
    case 1: return timing_unit.acc;
    case 2: return timing_unit.lock_filter;
    default: return timing_unit.lock_run;
  }
}
