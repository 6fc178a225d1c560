#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif
#define HALF_SQRT2 0.70710678118654752440
#define RRC_SPAN 24
#define RRC_STEPS 512
#define RRC_ROLLOFF 0.1
#define MAX_N 256
#define HISTORY 32768
#define SYMBOLS (1 << 20)

#ifdef __cplusplus
#define EXPORT extern "C"
#else
#define EXPORT
#endif

/* COMPLEX ARITHMETIC
 * Verilator builds this file with the C++ compiler, so C99 complex types are not used. */
typedef struct {
  double re, im;
} cpx;

static cpx cx(double re, double im) {
  cpx v;
  v.re = re;
  v.im = im;
  return v;
}
static cpx cadd(cpx a, cpx b) { return cx(a.re + b.re, a.im + b.im); }
static cpx csub(cpx a, cpx b) { return cx(a.re - b.re, a.im - b.im); }
static cpx cmul(cpx a, cpx b) { return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re); }
static cpx cscale(cpx a, double k) { return cx(a.re * k, a.im * k); }
static cpx cconj(cpx a) { return cx(a.re, -a.im); }
static double cabs2(cpx a) { return a.re * a.re + a.im * a.im; }

static double rrc_table[2 * RRC_SPAN * RRC_STEPS + 2];

static struct {
  int p, s, n;
  double ppm;          /* sampling frequency error f0 */
  double dgd;          /* symbols */
  double sop;          /* radians, Jones rotation ahead of the DGD */
  double scale;        /* LSB per unit of the received field */
  double bin_gain;     /* bins = DFT / sqrt(N) * bin_gain */
  double noise;        /* AWGN standard deviation per real component, LSB */
  uint64_t rng;
  uint64_t sym_rng;    /* symbols past the first SYMBOLS */
  cpx sym[2][SYMBOLS];
  long long sym_base;  /* symbol index of sym[.][0] */
  long long sym_made;  /* symbols drawn, the last SYMBOLS of them kept */
  long long word;      /* next ADC word */
  double time_next;    /* sampling time of the next ADC sample, symbols */
  int clkctl_queue[2];
  double adc_time[HISTORY];
  cpx adc_field[2][HISTORY];
  int adc_re[2][HISTORY], adc_im[2][HISTORY];
  int data_re[2][MAX_N], data_im[2][MAX_N];
  int bin_re[2][MAX_N], bin_im[2][MAX_N];
  cpx out[2][2 * MAX_N];
} tb;

/* RANDOM NUMBERS */
static double uniform_from(uint64_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 7;
  *state ^= *state << 17;
  return ((*state >> 11) + 0.5) / 9007199254740992.0;
}

static double uniform(void) { return uniform_from(&tb.rng); }

static cpx qpsk(uint64_t *state) {
  double re = uniform_from(state) < 0.5 ? -HALF_SQRT2 : HALF_SQRT2;
  double im = uniform_from(state) < 0.5 ? -HALF_SQRT2 : HALF_SQRT2;
  return cx(re, im);
}

static double gaussian(void) {
  return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform());
}

/* ROOT-RAISED COSINE, UNIT ENERGY AT T = 1 */
static double rrc_exact(double t) {
  const double b = RRC_ROLLOFF;
  if (fabs(t) < 1e-9) return 1.0 - b + 4.0 * b / M_PI;
  if (fabs(fabs(t) - 1.0 / (4.0 * b)) < 1e-9)
    return b / sqrt(2.0) * ((1.0 + 2.0 / M_PI) * sin(M_PI / (4.0 * b)) +
                            (1.0 - 2.0 / M_PI) * cos(M_PI / (4.0 * b)));
  return (sin(M_PI * t * (1.0 - b)) + 4.0 * b * t * cos(M_PI * t * (1.0 + b))) /
         (M_PI * t * (1.0 - 16.0 * b * b * t * t));
}

static double rrc(double t) {
  double x = (t + RRC_SPAN) * RRC_STEPS;
  if (x <= 0.0 || x >= 2.0 * RRC_SPAN * RRC_STEPS) return 0.0;
  int i = (int)x;
  double f = x - i;
  return rrc_table[i] * (1.0 - f) + rrc_table[i + 1] * f;
}

/* TRANSMITTED FIELD
 * Symbols past the first SYMBOLS come from their own generator into a ring, so long runs at
 * large P never run out of signal. */
static cpx symbol(int pol, long long index) {
  long long offset = index - tb.sym_base;
  if (offset < 0) return cx(0.0, 0.0);
  while (tb.sym_made <= offset) {
    int slot = (int)(tb.sym_made % SYMBOLS);
    tb.sym[0][slot] = qpsk(&tb.sym_rng);
    tb.sym[1][slot] = qpsk(&tb.sym_rng);
    tb.sym_made++;
  }
  return tb.sym[pol][offset % SYMBOLS];
}

static cpx tx_field(int pol, double t) {
  long long centre = (long long)floor(t);
  cpx sum = cx(0.0, 0.0);
  for (long long k = centre - RRC_SPAN; k <= centre + RRC_SPAN + 1; k++) {
    sum = cadd(sum, cscale(symbol(pol, k), rrc(t - (double)k)));
  }
  return sum;
}

/* Rotation by the SOP angle, then half the DGD each way on the two principal states. */
static void rx_field(double t, cpx *x, cpx *y) {
  double c = cos(tb.sop), s = sin(tb.sop);
  cpx early_x = tx_field(0, t - tb.dgd / 2.0);
  cpx early_y = tx_field(1, t - tb.dgd / 2.0);
  cpx late_x = tx_field(0, t + tb.dgd / 2.0);
  cpx late_y = tx_field(1, t + tb.dgd / 2.0);
  *x = csub(cscale(early_x, c), cscale(early_y, s));
  *y = cadd(cscale(late_x, s), cscale(late_y, c));
}

static int quantize(double v, int limit) {
  long r = lround(v);
  if (r > limit) r = limit;
  if (r < -limit) r = -limit;
  return (int)r;
}

/* SETUP */
EXPORT void tbt_setup(int p, int seed, double ppm, double phase, double dgd, double sop_deg,
               double noise) {
  memset(&tb, 0, sizeof(tb));
  for (int i = 0; i <= 2 * RRC_SPAN * RRC_STEPS + 1; i++) {
    rrc_table[i] = rrc_exact((double)i / RRC_STEPS - RRC_SPAN);
  }
  tb.p = p;
  tb.s = 5 * p / 4;
  tb.n = 2 * p;
  tb.ppm = ppm;
  tb.dgd = dgd;
  tb.sop = sop_deg * M_PI / 180.0;
  tb.scale = 64.0;
  tb.bin_gain = 2.0;
  tb.noise = noise;
  tb.rng = 0x9E3779B97F4A7C15ull ^ (uint64_t)seed * 0x2545F4914F6CDD1Dull;
  tb.sym_base = -2 * RRC_SPAN;
  tb.sym_rng = tb.rng ^ 0xD1B54A32D192ED03ull;
  for (int pol = 0; pol < 2; pol++) {
    for (int k = 0; k < SYMBOLS; k++) tb.sym[pol][k] = qpsk(&tb.rng);
  }
  tb.sym_made = SYMBOLS;
  /* ADC sample 0 is taken phase samples after symbol 0 */
  tb.time_next = phase * 0.8;
}

/* ONE CLOCK
 * Makes ADC word w; clkctl is the word the design drove this clock and acts two clocks later.
 * The data word is the kept part of the overlap-save block, (N-S)/2 samples behind the ADC
 * word, and the bins are the DFT of the whole block, as kd_cdcomp would hand them over at
 * zero dispersion. */
EXPORT void tbt_step(int clkctl) {
  int w_applied = tb.clkctl_queue[0];
  tb.clkctl_queue[0] = tb.clkctl_queue[1];
  tb.clkctl_queue[1] = clkctl;
  double period = 0.8 * (1.0 + tb.ppm - w_applied / 16777216.0);
  long long first = tb.word * tb.s;
  for (int i = 0; i < tb.s; i++) {
    long long g = first + i;
    int slot = (int)(g % HISTORY);
    cpx x, y;
    rx_field(tb.time_next, &x, &y);
    tb.adc_time[slot] = tb.time_next;
    tb.adc_field[0][slot] = cscale(x, tb.scale);
    tb.adc_field[1][slot] = cscale(y, tb.scale);
    for (int pol = 0; pol < 2; pol++) {
      cpx v = tb.adc_field[pol][slot];
      tb.adc_re[pol][slot] = quantize(v.re + tb.noise * gaussian(), 511);
      tb.adc_im[pol][slot] = quantize(v.im + tb.noise * gaussian(), 511);
    }
    tb.time_next += period;
  }

  int keep = (tb.n - tb.s) / 2;
  for (int pol = 0; pol < 2; pol++) {
    for (int i = 0; i < tb.s; i++) {
      long long g = first + i - keep;
      int slot = (int)((g + HISTORY) % HISTORY);
      tb.data_re[pol][i] = g < 0 ? 0 : tb.adc_re[pol][slot];
      tb.data_im[pol][i] = g < 0 ? 0 : tb.adc_im[pol][slot];
    }
    for (int k = 0; k < tb.n; k++) {
      cpx sum = cx(0.0, 0.0);
      for (int m = 0; m < tb.n; m++) {
        long long g = first + tb.s - tb.n + m;
        int slot = (int)((g + HISTORY) % HISTORY);
        cpx v = g < 0 ? cx(0.0, 0.0) : cx(tb.adc_re[pol][slot], tb.adc_im[pol][slot]);
        double arg = -2.0 * M_PI * k * m / tb.n;
        sum = cadd(sum, cmul(v, cx(cos(arg), sin(arg))));
      }
      sum = cscale(sum, tb.bin_gain / sqrt((double)tb.n));
      tb.bin_re[pol][k] = quantize(sum.re, 2047);
      tb.bin_im[pol][k] = quantize(sum.im, 2047);
    }
  }
  tb.word++;
}

EXPORT int tbt_data(int pol, int index, int imag) {
  return imag ? tb.data_im[pol][index] : tb.data_re[pol][index];
}

EXPORT int tbt_bin(int pol, int index, int imag) {
  return imag ? tb.bin_im[pol][index] : tb.bin_re[pol][index];
}

/* Sampling phase of the last word against the TED lock point, in T/2 samples. */
EXPORT double tbt_phase(void) {
  long long g = tb.word * tb.s - 1;
  double t = tb.adc_time[g % HISTORY];
  double phase = (t - (g + (tb.n - tb.s) / 2.0) * 0.8 - 0.35) / 0.5;
  return phase - floor(phase + 0.5);
}

/* The same phase without the wrap, so a slip of the loop to another lock point shows as a step
 * of one. */
EXPORT double tbt_drift(void) {
  long long g = tb.word * tb.s - 1;
  double t = tb.adc_time[g % HISTORY];
  return (t - (g + (tb.n - tb.s) / 2.0) * 0.8 - 0.35) / 0.5;
}

/* CYCLIC CORRELATION REFERENCE
 * Pairing and window as in the design. With taper set, the partner of bin k is bin k - lag less
 * bin k - lag + 1. Call tbt_cyclic_update once per word, then tbt_cyclic: which = 0 |det| of the
 * window sum, 1 arg(det) in cycles, 2 and 3 the real and imaginary part of the plain Godard sum
 * (trace) of the last word alone. */
static struct {
  int lag, first, last, window, taper;
  cpx c[64][2][2];
  long long count;
} ted;

EXPORT void tbt_cyclic_config(int lag, int first, int last, int window, int taper) {
  memset(&ted, 0, sizeof(ted));
  ted.lag = lag;
  ted.first = first;
  ted.last = last;
  ted.window = window;
  ted.taper = taper;
}

EXPORT void tbt_cyclic_update(int valid) {
  cpx(*c)[2] = ted.c[ted.count % 64];
  memset(c, 0, sizeof(ted.c[0]));
  for (int k = ted.first; k <= ted.last && valid; k++) {
    int partner = (k - ted.lag + tb.n) % tb.n;
    for (int f = 0; f < 2; f++) {
      for (int g = 0; g < 2; g++) {
        cpx a = cx(tb.bin_re[f][k], tb.bin_im[f][k]);
        cpx b = cx(tb.bin_re[g][partner], tb.bin_im[g][partner]);
        if (ted.taper) {
          int next = (partner + 1) % tb.n;
          b = csub(b, cx(tb.bin_re[g][next], tb.bin_im[g][next]));
        }
        c[f][g] = cadd(c[f][g], cmul(a, cconj(b)));
      }
    }
  }
  ted.count++;
}

EXPORT double tbt_cyclic(int which) {
  cpx sum[2][2];
  memset(sum, 0, sizeof(sum));
  for (int back = 0; back < ted.window && back < ted.count; back++) {
    cpx(*c)[2] = ted.c[(ted.count - 1 - back) % 64];
    for (int f = 0; f < 2; f++) {
      for (int g = 0; g < 2; g++) sum[f][g] = cadd(sum[f][g], c[f][g]);
    }
  }
  cpx det = csub(cmul(sum[0][0], sum[1][1]), cmul(sum[0][1], sum[1][0]));
  cpx(*last)[2] = ted.c[(ted.count + 63) % 64];
  cpx trace = cadd(last[0][0], last[1][1]);
  if (which == 0) return sqrt(cabs2(det));
  if (which == 1) return atan2(det.im, det.re) / (2.0 * M_PI);
  if (which == 2) return trace.re;
  return trace.im;
}

/* OUTPUT TIMING
 * The testbench hands over one output word; the reference finds the time shift that best
 * matches the noise-free field and returns it as the phase of the T/2 grid, in T/2 samples,
 * wrapped to -0.5..0.5. which = 1 returns the shift itself against zero fine phase. */
EXPORT void tbt_out_sample(int pol, int index, int re, int im) { tb.out[pol][index] = cx(re, im); }

static double sample_time(double adc_index) {
  long long whole = (long long)floor(adc_index);
  double frac = adc_index - whole;
  double t0 = tb.adc_time[(whole + HISTORY) % HISTORY];
  double t1 = tb.adc_time[(whole + 1 + HISTORY) % HISTORY];
  return t0 + (t1 - t0) * frac;
}

/* ADC index of output q of data word w at zero fine phase: resampler delay 63.5/8 input
 * samples, interpolator delay 2 T/2 samples, and the (N-S)/2 offset of the kept block. */
static double nominal_index(long long w, int q) {
  double resampled = (double)(2LL * tb.p * w + q) - 2.0;
  return resampled * 5.0 / 8.0 - 63.5 / 8.0 - (tb.n - tb.s) / 2.0;
}

static double fit_cost(long long w, double shift, int count) {
  double cost = 0.0;
  for (int q = 0; q < count; q++) {
    double t = sample_time(nominal_index(w, q)) + shift;
    cpx x, y;
    rx_field(t, &x, &y);
    cost += cabs2(csub(tb.out[0][q], cscale(x, tb.scale)));
    cost += cabs2(csub(tb.out[1][q], cscale(y, tb.scale)));
  }
  return cost;
}

EXPORT double tbt_out_timing(long long w, int which) {
  int count = 2 * tb.p;
  double best = 0.0, best_cost = 1e300;
  for (int step = -40; step <= 40; step++) {
    double shift = step * 0.01;
    double cost = fit_cost(w, shift, count);
    if (cost < best_cost) {
      best_cost = cost;
      best = shift;
    }
  }
  double lo = fit_cost(w, best - 0.01, count);
  double hi = fit_cost(w, best + 0.01, count);
  double curve = lo + hi - 2.0 * best_cost;
  if (curve > 0.0) best += 0.005 * (lo - hi) / curve;
  if (which == 1) return best / 0.5;
  double phase = (sample_time(nominal_index(w, count / 2)) + best) / 0.5;
  return phase - floor(phase + 0.5);
}

/* Residual power of the last fit against the signal power, for the gain check. */
EXPORT double tbt_out_error_ratio(long long w, double shift_half) {
  int count = 2 * tb.p;
  double signal = 0.0;
  for (int q = 0; q < count; q++) {
    cpx x, y;
    rx_field(sample_time(nominal_index(w, q)) + shift_half * 0.5, &x, &y);
    signal += tb.scale * tb.scale * (cabs2(x) + cabs2(y));
  }
  return fit_cost(w, shift_half * 0.5, count) / signal;
}

/* INTERPOLATOR REFERENCE
 * The resampler is bit-exact to the unit note, the cubic Lagrange interpolation is in double
 * precision. Call tbt_farrow_push after every tbt_step whose data reach the unit. */
#define FARROW_RING 32768

static struct {
  int coef[8][16];
  long long words;
  int in[2][2][FARROW_RING];  /* pol, imag, input sample */
  int mid[2][2][FARROW_RING]; /* pol, imag, resampled T/2 sample */
} fr;

EXPORT void tbt_resamp_coef(int phase, int tap, int value) { fr.coef[phase][tap] = value; }

EXPORT void tbt_farrow_reset(void) {
  fr.words = 0;
  memset(fr.in, 0, sizeof(fr.in));
  memset(fr.mid, 0, sizeof(fr.mid));
}

static long long floor_div(long long a, long long b) {
  long long q = a / b;
  return (a % b != 0 && (a < 0) != (b < 0)) ? q - 1 : q;
}

EXPORT void tbt_farrow_push(void) {
  long long w = fr.words;
  for (int pol = 0; pol < 2; pol++) {
    for (int i = 0; i < tb.s; i++) {
      int slot = (int)((w * tb.s + i) % FARROW_RING);
      fr.in[pol][0][slot] = tb.data_re[pol][i];
      fr.in[pol][1][slot] = tb.data_im[pol][i];
    }
    for (int i = 0; i < tb.n; i++) {
      long long m = w * tb.n + i;
      long long base = floor_div(5 * m, 8);
      int phase = (int)(5 * m % 8);
      for (int imag = 0; imag < 2; imag++) {
        long long acc = 0;
        for (int j = 0; j < 16; j++) {
          long long n = base - j;
          int x = n < 0 ? 0 : fr.in[pol][imag][n % FARROW_RING];
          acc += (long long)x * fr.coef[phase][j];
        }
        long long y = floor_div(acc + 512, 1024);
        if (y > 511) y = 511;
        if (y < -511) y = -511;
        fr.mid[pol][imag][m % FARROW_RING] = (int)y;
      }
    }
  }
  fr.words++;
}

static int farrow_mid(int pol, int imag, long long m) {
  return m < 0 ? 0 : fr.mid[pol][imag][m % FARROW_RING];
}

/* First sample of the stencil (node -1) and the position t between nodes 0 and 1. */
static long long farrow_stencil(long long w, int index, int mu, double *t) {
  int back = mu < 0;
  *t = (mu + (back ? 1024 : 0)) / 1024.0;
  return w * tb.n + index - 3 - back;
}

EXPORT double tbt_farrow_expect(int pol, long long w, int index, int imag, int mu) {
  double t;
  long long first = farrow_stencil(w, index, mu, &t);
  double weight[4] = {-t * (t - 1.0) * (t - 2.0) / 6.0, (t + 1.0) * (t - 1.0) * (t - 2.0) / 2.0,
                      -(t + 1.0) * t * (t - 2.0) / 2.0, (t + 1.0) * t * (t - 1.0) / 6.0};
  double y = 0.0;
  for (int k = 0; k < 4; k++) y += weight[k] * farrow_mid(pol, imag, first + k);
  return y;
}

/* Largest magnitude in the stencil, for the error bound. */
EXPORT int tbt_farrow_peak(int pol, long long w, int index, int mu) {
  double t;
  long long first = farrow_stencil(w, index, mu, &t);
  int peak = 0;
  for (int k = 0; k < 4; k++) {
    for (int imag = 0; imag < 2; imag++) {
      int v = abs(farrow_mid(pol, imag, first + k));
      if (v > peak) peak = v;
    }
  }
  return peak;
}
