#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model.h"
#include "kd_model_int.h"

#define KD_PI 3.14159265358979323846

static int failures;

static void report(const char *name, int ok, const char *detail) {
  printf("%-28s %-6s %s\n", name, ok ? "ok" : "FAIL", detail);
  failures += !ok;
}

static kd_model_t *new_model(int p, int mode_16qam, unsigned seed) {
  kd_model_t *m = (kd_model_t *)calloc(1, sizeof(kd_model_t));
  kd_model_defaults(m);
  m->p = p;
  m->mode_16qam = mode_16qam;
  m->seed = seed;
  m->clock_ppm = 0.0;
  return m;
}

static void drop_model(kd_model_t *m) {
  kd_model_release(m);
  free(m);
}

/* Direct sum of the truncated pulse over the transmitted symbols, no grid. */
static kd_cplx direct_field(kd_model_t *m, int pol, double t) {
  kd_cplx sum = {0.0, 0.0};
  long long j;
  for (j = (long long)floor(t) - KD_PULSE_HALF - 1; j <= (long long)ceil(t) + KD_PULSE_HALF + 1; j++) {
    double g;
    const kd_cplx *a;
    if (j < 0) continue;
    g = kd_pulse_at(m, t - (double)j);
    a = &m->sym_value[pol][j & (KD_SYM_RING - 1)];
    sum.re += g * a->re;
    sum.im += g * a->im;
  }
  return sum;
}

/* INTERPOLATION ACCURACY */
static void check_interpolation(void) {
  kd_model_t *m = new_model(16, 1, 7);
  double error_sum = 0.0;
  double power_sum = 0.0;
  double worst = 0.0;
  char detail[160];
  int word;
  kd_model_init(m);
  for (word = 0; word < 400; word++) {
    int index;
    kd_model_make_word(m, 0);
    if (word < 10) continue;
    for (index = 0; index < m->s; index++) {
      int pol;
      for (pol = 0; pol < 2; pol++) {
        kd_cplx ref = direct_field(m, pol, m->field_time[index]);
        double dr = m->field[pol][index].re - ref.re;
        double di = m->field[pol][index].im - ref.im;
        double e = dr * dr + di * di;
        error_sum += e;
        power_sum += ref.re * ref.re + ref.im * ref.im;
        if (e > worst) worst = e;
      }
    }
  }
  snprintf(detail, sizeof(detail), "rms error %.1f dB, worst %.1f dB below signal",
           -10.0 * log10(error_sum / power_sum), -10.0 * log10(worst / (power_sum / (390.0 * 40))));
  report("interpolation", error_sum / power_sum < 1e-6, detail);
  drop_model(m);
}

/* KNOWN-SYMBOL TABLES against the generated package */
static int parse_table(const char *text, const char *name, unsigned char *bits, int count) {
  const char *at = strstr(text, name);
  const char *hex;
  int length;
  int k;
  if (!at) return -1;
  hex = strstr(at, "'h");
  if (!hex) return -1;
  hex += 2;
  length = 0;
  while ((hex[length] >= '0' && hex[length] <= '9') || (hex[length] >= 'a' && hex[length] <= 'f')) length++;
  for (k = 0; k < count; k++) {
    int digit = length - 1 - k / 4;
    int value;
    char c;
    if (digit < 0) return -1;
    c = hex[digit];
    value = c <= '9' ? c - '0' : c - 'a' + 10;
    bits[k] = (unsigned char)((value >> (k % 4)) & 1);
  }
  return 0;
}

static void check_known_tables(const char *path) {
  static const char *const names[4] = {"TRAIN_X", "TRAIN_Y", "PILOT_X", "PILOT_Y"};
  kd_model_t *m = new_model(16, 0, 1);
  char *text;
  long size;
  FILE *file = fopen(path, "rb");
  int table;
  int mismatches = 0;
  char detail[120];
  if (!file) {
    report("known-symbol tables", 0, "package file not readable");
    free(m);
    return;
  }
  fseek(file, 0, SEEK_END);
  size = ftell(file);
  fseek(file, 0, SEEK_SET);
  text = (char *)calloc((size_t)size + 1, 1);
  if (fread(text, 1, (size_t)size, file) != (size_t)size) size = 0;
  fclose(file);
  kd_model_init(m);
  for (table = 0; table < 4; table++) {
    int count = table < 2 ? KD_TRAIN_HALF : KD_NPILOT;
    unsigned char bits[2 * KD_NPILOT];
    int k;
    if (parse_table(text, names[table], bits, 2 * count) != 0) {
      mismatches += 1000;
      continue;
    }
    for (k = 0; k < count; k++) {
      int pos = table < 2 ? k : KD_TRAIN_LEN + KD_PILOT_SPACING * k;
      int model_bits = kd_known_bits(m, table & 1, pos);
      mismatches += (model_bits & 1) != bits[2 * k];
      mismatches += ((model_bits >> 1) & 1) != bits[2 * k + 1];
    }
  }
  snprintf(detail, sizeof(detail), "%d bit mismatches", mismatches);
  report("known-symbol tables", mismatches == 0, detail);
  free(text);
  drop_model(m);
}

/* SYNTHESIZER
 * A constant word that cancels f0 gives the nominal period. A step passed in call n is the word
 * of clock n - 1, so it must set the period of the word made in call n + 1. */
static void check_synthesizer(void) {
  kd_model_t *m = new_model(16, 0, 3);
  double period_before;
  double periods[4];
  char detail[160];
  int word;
  int lock_word;
  int ok;
  m->clock_ppm = 20.0;
  kd_model_init(m);
  lock_word = (int)floor(20e-6 * 16777216.0 + 0.5);
  for (word = 0; word < 8; word++) kd_model_make_word(m, lock_word);
  period_before = (m->t_next - m->field_time[0]) / m->s;
  for (word = 0; word < 4; word++) {
    double first;
    kd_model_make_word(m, word == 0 ? lock_word + 1000 : lock_word);
    first = m->field_time[0];
    periods[word] = (m->t_next - first) / m->s;
  }
  ok = fabs(period_before / 0.8 - 1.0 - (20e-6 - lock_word / 16777216.0)) < 1e-11 &&
       fabs(periods[0] - period_before) < 1e-12 &&
       fabs(periods[1] / period_before - 1.0 + 1000.0 / 16777216.0) < 1e-9 &&
       fabs(periods[2] - period_before) < 1e-12 && fabs(periods[3] - period_before) < 1e-12;
  snprintf(detail, sizeof(detail), "locked period error %.3f ppm, step seen one call later (%.4f ppm)",
           (period_before / 0.8 - 1.0) * 1e6, (periods[1] / period_before - 1.0) * 1e6);
  report("synthesizer", ok, detail);
  drop_model(m);
}

/* CD SIGN
 * Samples through +D are compensated with exp(-j K D f^2) on the sample-rate grid and
 * compared with a run without CD. */
static void check_cd(double cd_ps_nm) {
  const int size = 8192;
  kd_model_t *with_cd = new_model(128, 0, 11);
  kd_model_t *without = new_model(128, 0, 11);
  kd_cplx *block = (kd_cplx *)malloc(sizeof(kd_cplx) * (size_t)size);
  kd_cplx *reference = (kd_cplx *)malloc(sizeof(kd_cplx) * (size_t)size);
  kd_cplx *twiddle = (kd_cplx *)malloc(sizeof(kd_cplx) * (size_t)size / 2);
  double kd_s2 = KD_PI * 1550e-9 * 1550e-9 / 299792458.0 * cd_ps_nm * 1e-3;
  double sample_rate;
  double error = 0.0;
  double power = 0.0;
  char detail[160];
  int n = 0;
  int k;
  with_cd->cd_ps_nm = cd_ps_nm;
  kd_model_init(with_cd);
  kd_model_init(without);
  sample_rate = with_cd->symbol_rate * 1.25;
  while (n < size) {
    int index;
    kd_model_make_word(with_cd, 0);
    kd_model_make_word(without, 0);
    for (index = 0; index < with_cd->s && n < size; index++, n++) {
      block[n] = with_cd->field[0][index];
      reference[n] = without->field[0][index];
    }
  }
  kd_fft_twiddles(twiddle, size);
  kd_fft(block, size, twiddle, 0);
  for (k = 0; k < size; k++) {
    int bin = k < size / 2 ? k : k - size;
    double f = bin * sample_rate / size;
    double phase = -kd_s2 * f * f;
    double re = block[k].re * cos(phase) - block[k].im * sin(phase);
    double im = block[k].re * sin(phase) + block[k].im * cos(phase);
    block[k].re = re;
    block[k].im = im;
  }
  kd_fft(block, size, twiddle, 1);

  /* compare away from the block edges, where the circular wrap spoils the result */
  for (n = size / 4; n < 3 * size / 4; n++) {
    double dr = block[n].re - reference[n].re;
    double di = block[n].im - reference[n].im;
    error += dr * dr + di * di;
    power += reference[n].re * reference[n].re + reference[n].im * reference[n].im;
  }
  snprintf(detail, sizeof(detail), "%.0f ps/nm at P=128, residual %.1f dB", cd_ps_nm,
           10.0 * log10(error / power));
  report("CD sign and scale", error / power < 1e-4, detail);
  free(block);
  free(reference);
  free(twiddle);
  drop_model(with_cd);
  drop_model(without);
}

/* STATIC TAPS
 * The MIMO output is formed in double precision from the model's T/2 samples at the AGC
 * level and compared with the decision grid. mimo_shift 7 keeps the taps inside 12 bits. */
static void check_static_taps(int mode_16qam, int design, double limit_db) {
  kd_model_t *m = new_model(16, mode_16qam, 5);
  int taps[KD_NTAP];
  double agc = 64.0 / sqrt(0.5);
  double grid = mode_16qam ? 256.0 : 512.0;
  double error = 0.0;
  double power = 0.0;
  char name[40];
  char detail[160];
  long long symbol;
  int k;

  kd_model_set("p", 16);
  kd_model_set("mode_16qam", mode_16qam);
  kd_model_set("mimo_shift", 7);
  kd_model_set("tap_design", design);
  kd_model_start();
  for (k = 0; k < KD_NTAP; k++) {
    int word = kd_model_static_tap(0, 0, k);
    taps[k] = (word & 0x800) ? (word & 0xFFF) - 4096 : (word & 0xFFF);
  }

  kd_model_init(m);
  for (symbol = 100; symbol < 2100; symbol++) {
    kd_cplx sum = {0.0, 0.0};
    kd_cplx field[2];
    const kd_cplx *sent;
    for (k = 0; k < KD_NTAP; k++) {
      kd_rx_field(m, symbol + 0.5 * (k - KD_TAP_CENTRE), field);
      sum.re += taps[k] * floor(agc * field[0].re + 0.5);
      sum.im += taps[k] * floor(agc * field[0].im + 0.5);
    }
    sum.re /= 128.0;
    sum.im /= 128.0;
    sent = &m->sym_value[0][symbol & (KD_SYM_RING - 1)];
    {
      double scale = grid * (mode_16qam ? sqrt(10.0) : sqrt(2.0));
      double dr = sum.re - scale * sent->re;
      double di = sum.im - scale * sent->im;
      error += dr * dr + di * di;
      power += scale * scale * (sent->re * sent->re + sent->im * sent->im);
    }
  }
  snprintf(name, sizeof(name), "static taps %s %s", design ? "MMSE" : "MF", mode_16qam ? "16QAM" : "QPSK");
  snprintf(detail, sizeof(detail), "centre tap %d, EVM %.1f dB", taps[KD_TAP_CENTRE], 10.0 * log10(error / power));
  report(name, 10.0 * log10(error / power) < limit_db, detail);
  drop_model(m);
}

int main(int argc, char **argv) {
  check_interpolation();
  check_synthesizer();
  check_cd(1600.0);
  check_cd(-1600.0);
  check_static_taps(0, 0, -24.0);
  check_static_taps(1, 0, -24.0);
  check_static_taps(0, 1, -30.0);
  check_static_taps(1, 1, -30.0);
  if (argc > 1) check_known_tables(argv[1]);
  printf("%s\n", failures ? "model check FAILED" : "model check passed");
  return failures != 0;
}
