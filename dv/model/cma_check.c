#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model.h"
#include "kd_model_rx.h"

static void usage(void) {
  fprintf(stderr,
          "usage: cma_check [--cases FILE] [--random N] [--esn0 DB] [--p P] [--seed N] [--dgd PS] [--mu-cma N]\n"
          "                 [--cma-hold CLOCKS] [--cd-error PS] [--scan-rms PS] [--trace]\n"
          "Runs the same-algorithm receiver on the draws of FILE, or on N random draws of the\n"
          "acquisition target's conditions, and prints the CMA state time at which the convergence\n"
          "test first passes on both outputs (-1 when it never passes within the hold). The CD in\n"
          "use differs from the link's by --cd-error on every draw, and on a random draw also by a\n"
          "Gaussian scan error of RMS --scan-rms.\n");
}

static double uniform(unsigned *state) {
  *state = *state * 1103515245u + 12345u;
  return ((*state >> 8) + 0.5) / 16777216.0;
}

static double gaussian(unsigned *state) {
  double u1 = uniform(state);
  double u2 = uniform(state);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * 3.14159265358979323846 * u2);
}

/* Uniform SU(2) matrix [a b; -conj(b) conj(a)] from a uniform point on the unit 3-sphere */
static void random_sop(unsigned *state, double m[2][2][2]) {
  double q[4];
  double norm = 0.0;
  int k;
  for (k = 0; k < 4; k++) {
    q[k] = gaussian(state);
    norm += q[k] * q[k];
  }
  norm = sqrt(norm);
  for (k = 0; k < 4; k++) q[k] /= norm;
  m[0][0][0] = q[0];
  m[0][0][1] = q[1];
  m[0][1][0] = q[2];
  m[0][1][1] = q[3];
  m[1][0][0] = -q[2];
  m[1][0][1] = q[3];
  m[1][1][0] = q[0];
  m[1][1][1] = -q[1];
}

/* Polar angle of the transmitted X at the output, on the Poincare sphere, without the DGD */
static double polar_angle(const double jones[2][2][2][2]) {
  double x[2][2];
  int row;
  for (row = 0; row < 2; row++) {
    const double (*a)[2][2] = jones[1];
    const double (*b)[2][2] = jones[0];
    x[row][0] = a[row][0][0] * b[0][0][0] - a[row][0][1] * b[0][0][1] + a[row][1][0] * b[1][0][0] - a[row][1][1] * b[1][0][1];
    x[row][1] = a[row][0][0] * b[0][0][1] + a[row][0][1] * b[0][0][0] + a[row][1][0] * b[1][0][1] + a[row][1][1] * b[1][0][0];
  }
  {
    double s0 = x[0][0] * x[0][0] + x[0][1] * x[0][1] + x[1][0] * x[1][0] + x[1][1] * x[1][1];
    double s1 = x[0][0] * x[0][0] + x[0][1] * x[0][1] - x[1][0] * x[1][0] - x[1][1] * x[1][1];
    return acos(fmax(-1.0, fmin(1.0, s1 / s0))) * 180.0 / 3.14159265358979323846;
  }
}

static int run_draw(kd_rx_config *config, const char *name, double cd, double cd_error, double fo_ghz, double phase) {
  kd_rx_result result;
  config->cd_ps_nm = cd;
  config->cd_error_ps_nm = cd_error;
  config->fo_hz = fo_ghz * 1e9 * config->p / 128.0;
  config->clock_phase = phase;
  kd_rx_run(config, &result);
  printf("RESULT cma_check draw=%s cd=%.0f cd_error=%.0f fo_ghz=%.1f phase=%.3f polar=%.1f converge=%lld acquired=%lld reacqs=%d ber=%.3e\n",
         name, cd, cd_error, fo_ghz, phase, polar_angle((const double(*)[2][2][2])config->jones), result.converge_time,
         result.acquired_clock, result.reacquisitions, result.ber);
  if (config->trace) {
    int r, c, t;
    for (r = 0; r < 2; r++)
      for (c = 0; c < 2; c++) {
        printf("cma taps %d%d:", r, c);
        for (t = 0; t < KD_RX_TAPS; t++) printf(" %5.0f", hypot(result.cma_taps[r][c][t][0], result.cma_taps[r][c][t][1]));
        printf("\n");
      }
  }
  fflush(stdout);
  return result.converge_time < 0;
}

int main(int argc, char **argv) {
  kd_rx_config config;
  const char *cases = NULL;
  int random_draws = 0;
  unsigned state;
  unsigned scan_state;
  int misses = 0;
  int arg;
  double cd_error = 0.0;
  double scan_rms = 0.0;

  kd_rx_defaults(&config);
  config.esn0_db = 16.0;
  config.symbols = 16384;
  config.dgd_ps = 30.0;
  config.cma_hold = 1856;
  config.jones_sop = 1;
  for (arg = 1; arg < argc; arg++) {
    const char *key = argv[arg];
    const char *value = arg + 1 < argc ? argv[arg + 1] : NULL;
    if (!strcmp(key, "--trace")) config.trace++;
    else if (value && !strcmp(key, "--cases")) { cases = value; arg++; }
    else if (value && !strcmp(key, "--random")) { random_draws = atoi(value); arg++; }
    else if (value && !strcmp(key, "--esn0")) { config.esn0_db = atof(value); arg++; }
    else if (value && !strcmp(key, "--p")) { config.p = atoi(value); arg++; }
    else if (value && !strcmp(key, "--seed")) { config.seed = (unsigned)atoi(value); arg++; }
    else if (value && !strcmp(key, "--dgd")) { config.dgd_ps = atof(value); arg++; }
    else if (value && !strcmp(key, "--mu-cma")) { config.mu_shift[0] = atoi(value); arg++; }
    else if (value && !strcmp(key, "--cma-hold")) { config.cma_hold = atoi(value); arg++; }
    else if (value && !strcmp(key, "--cd-error")) { cd_error = atof(value); arg++; }
    else if (value && !strcmp(key, "--scan-rms")) { scan_rms = atof(value); arg++; }
    else {
      usage();
      return 2;
    }
  }
  config.dgd_ps *= 128.0 / config.p;

  if (cases) {
    FILE *file = fopen(cases, "r");
    char line[1024];
    if (!file) {
      fprintf(stderr, "cma_check: cannot open %s\n", cases);
      return 2;
    }
    while (fgets(line, sizeof(line), file)) {
      char name[32];
      double cd;
      double fo_ghz;
      double phase;
      double *j = &config.jones[0][0][0][0];
      if (line[0] == '#') continue;
      if (sscanf(line, "%31s %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf %lf", name, &cd, &fo_ghz,
                 &phase, &j[0], &j[1], &j[2], &j[3], &j[4], &j[5], &j[6], &j[7], &j[8], &j[9], &j[10], &j[11], &j[12],
                 &j[13], &j[14], &j[15]) != 20)
        continue;
      misses += run_draw(&config, name, cd, cd_error, fo_ghz, phase);
    }
    fclose(file);
  }

  state = config.seed * 2654435761u;
  /* the scan error has a generator of its own, so the links are those of a run without it */
  scan_state = config.seed * 2246822519u + 1u;
  for (arg = 0; arg < random_draws; arg++) {
    char name[32];
    double cd = uniform(&state) < 0.5 ? -1600.0 : 1600.0;
    double fo_ghz = uniform(&state) < 0.5 ? -2.5 : 2.5;
    double phase = uniform(&state);
    double scan = gaussian(&scan_state) * scan_rms;
    random_sop(&state, config.jones[0]);
    random_sop(&state, config.jones[1]);
    snprintf(name, sizeof(name), "r%d", arg);
    misses += run_draw(&config, name, cd, cd_error + scan, fo_ghz, phase);
  }
  printf("RESULT cma_check misses=%d\n", misses);
  return misses != 0;
}
