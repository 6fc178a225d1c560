#include "kd_bitexact_mirror.h"
#include "kd_adapt_mirror_table.h"

#define MIRROR_BINS 16
#define MIRROR_KERNEL_ONE 1024
#define MIRROR_DFT_W 16
#define MIRROR_BIN_SHIFT 12
#define MIRROR_PAIR_W 22
#define MIRROR_PAIR_SHIFT 8
#define MIRROR_CURVE_SHIFT 8
#define MIRROR_SUM_W 40
#define MIRROR_CORDIC_STEPS 14
#define MIRROR_ANGLE_QUARTER 16384
#define MIRROR_INDEX_SHIFT 7
#define MIRROR_TAP_MAX 2047

/* cos(2 pi k / 16) in Q1.10 */
static const int mirror_twiddle_cos[MIRROR_BINS] = {1024, 946, 724, 392, 0, -392, -724, -946,
                                                    -1024, -946, -724, -392, 0, 392, 724, 946};
static const int mirror_cordic_atan[MIRROR_CORDIC_STEPS] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                                            81, 41, 20, 10, 5, 3, 1};

static long long mirror_floor_shift(long long value, int shift) { return value >> shift; }

/* The value as a register of the given width holds it */
static long long mirror_wrap(long long value, int width) {
  unsigned long long mask = (1ULL << width) - 1;
  unsigned long long bits = (unsigned long long)value & mask;
  return (bits >> (width - 1)) ? (long long)(bits | ~mask) : (long long)bits;
}

/* Bin m of one row entry, H = sum x[t] exp(-j 2 pi m t / 16) */
static void mirror_bin(const int x[KD_BX_MIRROR_TAPS][2], int m, long long *re, long long *im) {
  long long sum_re = 0, sum_im = 0;
  int t;
  for (t = 0; t < KD_BX_MIRROR_TAPS; t++) {
    int k = (m * t) % MIRROR_BINS;
    long long c = mirror_twiddle_cos[k];
    long long s = -mirror_twiddle_cos[(k + MIRROR_BINS - 4) % MIRROR_BINS]; /* -sin */
    sum_re += x[t][0] * c - x[t][1] * s;
    sum_im += x[t][0] * s + x[t][1] * c;
  }
  *re = mirror_wrap(mirror_floor_shift(sum_re, MIRROR_BIN_SHIFT), MIRROR_DFT_W);
  *im = mirror_wrap(mirror_floor_shift(sum_im, MIRROR_BIN_SHIFT), MIRROR_DFT_W);
}

static int mirror_cordic_angle(long long x, long long y) {
  long long next_x;
  int z = 0, step;
  if (x < 0) {
    if (y >= 0) {
      next_x = y;
      y = -x;
      z = MIRROR_ANGLE_QUARTER;
    } else {
      next_x = -y;
      y = x;
      z = -MIRROR_ANGLE_QUARTER;
    }
    x = next_x;
  }
  for (step = 0; step < MIRROR_CORDIC_STEPS; step++) {
    next_x = y >= 0 ? x + (y >> step) : x - (y >> step);
    if (y >= 0) {
      y -= x >> step;
      z += mirror_cordic_atan[step];
    } else {
      y += x >> step;
      z -= mirror_cordic_atan[step];
    }
    x = next_x;
  }
  return z;
}

int kd_bx_mirror_estimate(const int x[2][KD_BX_MIRROR_TAPS][2], int *angle) {
  long long h_re[MIRROR_BINS + 2][2], h_im[MIRROR_BINS + 2][2];
  long long c_re[MIRROR_BINS + 1], c_im[MIRROR_BINS + 1];
  long long s_re = 0, s_im = 0;
  int m, entry, index;

  /* bins 0 to 15, then 0 and 1 again */
  for (m = 0; m < MIRROR_BINS + 2; m++)
    for (entry = 0; entry < 2; entry++)
      mirror_bin(x[entry], m % MIRROR_BINS, &h_re[m][entry], &h_im[m][entry]);

  /* neighbour products C(m) = sum H(m) conj(H(m+1)) */
  for (m = 0; m < MIRROR_BINS + 1; m++) {
    long long re = 0, im = 0;
    for (entry = 0; entry < 2; entry++) {
      re += h_re[m][entry] * h_re[m + 1][entry] + h_im[m][entry] * h_im[m + 1][entry];
      im += h_im[m][entry] * h_re[m + 1][entry] - h_re[m][entry] * h_im[m + 1][entry];
    }
    c_re[m] = mirror_wrap(mirror_floor_shift(re, MIRROR_PAIR_SHIFT), MIRROR_PAIR_W);
    c_im[m] = mirror_wrap(mirror_floor_shift(im, MIRROR_PAIR_SHIFT), MIRROR_PAIR_W);
  }

  /* curvature sum S = sum C(m) conj(C(m+1)) */
  for (m = 0; m < MIRROR_BINS; m++) {
    s_re += mirror_floor_shift(c_re[m] * c_re[m + 1] + c_im[m] * c_im[m + 1], MIRROR_CURVE_SHIFT);
    s_im += mirror_floor_shift(c_im[m] * c_re[m + 1] - c_re[m] * c_im[m + 1], MIRROR_CURVE_SHIFT);
  }
  s_re = mirror_wrap(s_re, MIRROR_SUM_W);
  s_im = mirror_wrap(s_im, MIRROR_SUM_W);

  *angle = mirror_cordic_angle(s_re, s_im);
  index = (*angle + (1 << (MIRROR_INDEX_SHIFT - 1))) >> MIRROR_INDEX_SHIFT;
  if (index > KD_MIRROR_INDEX_MAX) index = KD_MIRROR_INDEX_MAX;
  if (index < -KD_MIRROR_INDEX_MAX) index = -KD_MIRROR_INDEX_MAX;
  return index;
}

/* source[t] = sum g[n] x[t - n], with g[-n] = g[n] and the kernel of -index the conjugate */
void kd_bx_mirror_filter(const int x[2][KD_BX_MIRROR_TAPS][2], int index,
                         int source[2][KD_BX_MIRROR_TAPS][2]) {
  const int size = index < 0 ? -index : index;
  int entry, t, n;
  for (entry = 0; entry < 2; entry++)
    for (t = 0; t < KD_BX_MIRROR_TAPS; t++) {
      long long re = MIRROR_KERNEL_ONE / 2, im = MIRROR_KERNEL_ONE / 2;
      for (n = -KD_MIRROR_KERNEL_HALF; n <= KD_MIRROR_KERNEL_HALF; n++) {
        const short *g = kd_mirror_kernel[size][n < 0 ? -n : n];
        long long g_im = index < 0 ? -g[1] : g[1];
        if (t - n < 0 || t - n >= KD_BX_MIRROR_TAPS) continue;
        re += (long long)g[0] * x[entry][t - n][0] - g_im * x[entry][t - n][1];
        im += (long long)g[0] * x[entry][t - n][1] + g_im * x[entry][t - n][0];
      }
      re = mirror_floor_shift(re, 10);
      im = mirror_floor_shift(im, 10);
      source[entry][t][0] = re > MIRROR_TAP_MAX ? MIRROR_TAP_MAX : re < -MIRROR_TAP_MAX ? -MIRROR_TAP_MAX : (int)re;
      source[entry][t][1] = im > MIRROR_TAP_MAX ? MIRROR_TAP_MAX : im < -MIRROR_TAP_MAX ? -MIRROR_TAP_MAX : (int)im;
    }
}

/* DPI ACCESS */
static int bx_mirror_row[2][KD_BX_MIRROR_TAPS][2];
static int bx_mirror_source[2][KD_BX_MIRROR_TAPS][2];

void kd_bx_mirror_set_tap(int entry, int tap, int re, int im) {
  bx_mirror_row[entry][tap][0] = re;
  bx_mirror_row[entry][tap][1] = im;
}

int kd_bx_mirror_run_estimate(void) {
  int angle;
  return kd_bx_mirror_estimate(bx_mirror_row, &angle);
}

void kd_bx_mirror_run_filter(int index) { kd_bx_mirror_filter(bx_mirror_row, index, bx_mirror_source); }

int kd_bx_mirror_source_tap(int entry, int tap, int part) { return bx_mirror_source[entry][tap][part]; }
