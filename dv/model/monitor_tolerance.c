#include <math.h>
#include <stdio.h>
#include <stdlib.h>

/* FREQUENCY LOOP OF THE KD_FOE NOTE
 * freq and rate in NCO steps, one update per clean word, the estimate of the increment that
 * the NCO used ESTIMATE_DELAY updates earlier. */
#define ESTIMATE_DELAY 25
#define KP_SHIFT 14

static void loop_run(int ki_shift, long updates, int impulse, double *increment) {
  double k1 = ldexp(1.0, -ki_shift);
  double freq = 0.0, rate = 0.0;
  long t;
  for (t = 0; t < updates; t++) {
    double used = t >= ESTIMATE_DELAY ? increment[t - ESTIMATE_DELAY] : 0.0;
    double drive = impulse ? (t == 0 ? 1.0 : 0.0) : 1.0;
    double error = drive - used;
    double next_rate = rate + k1 * k1 / 2.0 * error;
    freq = freq + k1 * error + rate;
    rate = next_rate;
    increment[t] = freq + error / ldexp(1.0, KP_SHIFT);
  }
}

/* RMS increment error per unit RMS of white estimate noise, over sqrt(K1) */
static double loop_gain(int ki_shift) {
  long updates = 200L << ki_shift, t;
  double *increment = malloc(sizeof(double) * (size_t)updates);
  double sum = 0.0;
  loop_run(ki_shift, updates, 1, increment);
  for (t = 0; t < updates; t++) sum += increment[t] * increment[t];
  free(increment);
  return sqrt(sum) / sqrt(ldexp(1.0, -ki_shift));
}

/* Largest step-response error after 16 x 2^KI_SHIFT updates, per unit initial error */
static double step_residual(int ki_shift) {
  long updates = 64L << ki_shift, t;
  double *increment = malloc(sizeof(double) * (size_t)updates);
  double worst = 0.0;
  loop_run(ki_shift, updates, 0, increment);
  for (t = 16L << ki_shift; t < updates; t++)
    if (fabs(1.0 - increment[t]) > worst) worst = fabs(1.0 - increment[t]);
  free(increment);
  return worst;
}

/* ESTIMATOR
 * The angle of the sum of (z(k) conj(z(k-1)))^4 over 16 symbols per polarization and the one
 * before, divided by four, on unit-power symbols with AWGN. */
static unsigned long long rng_state = 0x9E3779B97F4A7C15ULL;

static double uniform(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return ((double)(rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void) {
  return sqrt(-2.0 * log(uniform())) * cos(6.283185307179586 * uniform());
}

static double level(int qam) {
  if (!qam) return uniform() < 0.5 ? -1.0 / sqrt(2.0) : 1.0 / sqrt(2.0);
  return (2.0 * floor(uniform() * 4.0) - 3.0) / sqrt(10.0);
}

static double estimate_scatter(int qam, double esn0_db, long trials) {
  double sigma = sqrt(pow(10.0, -esn0_db / 10.0) / 2.0);
  double sum = 0.0;
  long trial;
  for (trial = 0; trial < trials; trial++) {
    double hr = 0.0, hi = 0.0, error;
    int pol, k;
    for (pol = 0; pol < 2; pol++) {
      double pr = 0.0, pi = 0.0;
      for (k = -1; k < 16; k++) {
        double zr = level(qam) + sigma * gauss();
        double zi = level(qam) + sigma * gauss();
        if (k >= 0) {
          double dr = zr * pr + zi * pi, di = zi * pr - zr * pi;
          double sr = dr * dr - di * di, si = 2.0 * dr * di;
          hr += sr * sr - si * si;
          hi += 2.0 * sr * si;
        }
        pr = zr;
        pi = zi;
      }
    }
    error = atan2(hi, hr) / 4.0;
    sum += error * error;
  }
  return sqrt(sum / (double)trials);
}

int main(void) {
  static const double esn0[] = {8.0, 11.0, 14.0, 14.5, 15.0, 20.0};
  int ki_shift, index, qam;
  printf("FOE loop, estimate delay %d updates\n", ESTIMATE_DELAY);
  for (ki_shift = 8; ki_shift <= 12; ki_shift += 2)
    printf("  KI_SHIFT %2d: RMS gain %.3f x 2^(-KI_SHIFT/2), step residual after 16 x 2^KI_SHIFT "
           "updates %.2e\n",
           ki_shift, loop_gain(ki_shift), step_residual(ki_shift));
  printf("Scatter of one estimate (rad per symbol)\n");
  for (qam = 0; qam < 2; qam++) {
    printf("  %-5s", qam ? "16QAM" : "QPSK");
    for (index = 0; index < (int)(sizeof(esn0) / sizeof(esn0[0])); index++)
      printf("  %4.1f dB %.4f", esn0[index], estimate_scatter(qam, esn0[index], 200000));
    printf("\n");
  }
  return 0;
}
