#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ENV_MAX_P 128
#define ENV_NPOL 2
#define ENV_NTAP 15
#define ENV_RING 64
#define ENV_SF 16384
#define ENV_TRAIN 256
#define ENV_HALF 128
#define ENV_PILOT_SPACING 64
#define ENV_NPILOT 252
#define ENV_PULSE 9
#define ENV_MIMO_DEPTH 9
#define ENV_FOE_DEPTH 6
#define ENV_CPR_EARLY 16
#define ENV_ALIGN_DELAY 4

static const double env_pi = 3.14159265358979323846;

typedef struct {
  double re;
  double im;
} env_cplx_t;

typedef struct {
  int valid, clean, tag, commit;
} env_sb_t;

/* One clock of the environment: the T/2 word entering the MIMO and what the MIMO makes of it */
typedef struct {
  int sample_re[ENV_NPOL][2 * ENV_MAX_P];
  int sample_im[ENV_NPOL][2 * ENV_MAX_P];
  int filter_re[ENV_NPOL][ENV_MAX_P];
  int filter_im[ENV_NPOL][ENV_MAX_P];
  env_sb_t sb;
  int align[ENV_NPOL];
  unsigned phi0;
  int out_re[ENV_NPOL][ENV_MAX_P];
  int out_im[ENV_NPOL][ENV_MAX_P];
  env_sb_t out_sb;
  int out_pos;
  int out_pos_valid;
} env_word_t;

static int env_p = 16;
static uint64_t env_random = 1;
static long long env_cycle = -1;
static env_word_t env_ring[ENV_RING];
static int env_taps_re[ENV_NPOL][ENV_NPOL][ENV_NTAP];
static int env_taps_im[ENV_NPOL][ENV_NPOL][ENV_NTAP];

/* known symbols, two bits per symbol, c0 then c1 */
static int env_train[ENV_NPOL][ENV_HALF][2];
static int env_pilot[ENV_NPOL][ENV_NPILOT][2];

/* channel */
static int env_mode_16qam;
static double env_noise_rms;
static double env_mix[ENV_NPOL][ENV_NPOL][2];
static double env_theta;
static double env_theta_rate;
static double env_isi;
static int env_delay[ENV_NPOL];
static int env_same_pol;
static int env_swap, env_conj;
static int env_sf_offset;
static int env_garbage;
static int env_pos_enable = 1;
static unsigned env_inc;
static unsigned env_phi_start;
static double env_cpr_noise;

/* transmitted symbols per polarization, indexed by symbol */
#define ENV_HISTORY 4096
static env_cplx_t env_sent[ENV_NPOL][ENV_HISTORY];
static long long env_sent_count;

/* RANDOM NUMBERS */
static uint32_t env_next(void) {
  env_random = env_random * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(env_random >> 32);
}

static double env_uniform(void) { return ((double)env_next() + 0.5) / 4294967296.0; }

static double env_gauss(void) {
  return sqrt(-2.0 * log(env_uniform())) * cos(2.0 * env_pi * env_uniform());
}

int env_urand(int range) { return (int)(env_next() % (uint32_t)range); }

/* KNOWN SYMBOLS */
static void env_prbs15(int seed, int count, int bits[][2]) {
  int state = seed;
  for (int k = 0; k < count; k++) {
    for (int c = 0; c < 2; c++) {
      int b = ((state >> 14) ^ (state >> 13)) & 1;
      state = ((state << 1) | b) & 0x7FFF;
      bits[k][c] = b;
    }
  }
}

/* c0 of known symbol k; used by the testbench to check the package tables */
int env_known_bit(int kind, int pol, int index, int bit) {
  return kind == 0 ? env_train[pol][index][bit] : env_pilot[pol][index][bit];
}

/* Level of a known or data symbol in sample units, before the pulse */
static env_cplx_t env_symbol(int pol, long long symbol) {
  int pos = (int)((symbol + env_sf_offset) % ENV_SF);
  env_cplx_t value;
  int c0, c1;
  double known = env_mode_16qam ? 3.0 * 32.0 : 64.0;
  if (pos < ENV_TRAIN || pos % ENV_PILOT_SPACING == 0) {
    if (pos < ENV_TRAIN) {
      c0 = env_train[pol][pos % ENV_HALF][0];
      c1 = env_train[pol][pos % ENV_HALF][1];
    } else {
      c0 = env_pilot[pol][(pos - ENV_TRAIN) / ENV_PILOT_SPACING][0];
      c1 = env_pilot[pol][(pos - ENV_TRAIN) / ENV_PILOT_SPACING][1];
    }
    value.re = known * (1 - 2 * c0);
    value.im = known * (1 - 2 * c1);
    return value;
  }
  if (env_mode_16qam) {
    value.re = 32.0 * (2 * env_urand(4) - 3);
    value.im = 32.0 * (2 * env_urand(4) - 3);
  } else {
    value.re = env_urand(2) ? 64.0 : -64.0;
    value.im = env_urand(2) ? 64.0 : -64.0;
  }
  return value;
}

/* T/2 pulse of a 0.25 roll-off raised cosine, zero at the other symbol instants */
static double env_pulse(int offset) {
  double t = offset / 2.0;
  double beta = 0.25;
  double sinc, shape;
  if (offset == 0) return 1.0;
  if (offset % 2 == 0) return 0.0;
  sinc = sin(env_pi * t) / (env_pi * t);
  shape = cos(env_pi * beta * t) / (1.0 - 4.0 * beta * beta * t * t);
  return sinc * shape;
}

/* Field of transmitted polarization pol at T/2 sample index, with the ISI echo */
static env_cplx_t env_field(int pol, long long sample) {
  env_cplx_t sum = {0.0, 0.0};
  long long centre = sample / 2;
  for (long long q = centre - ENV_PULSE; q <= centre + ENV_PULSE; q++) {
    double g;
    env_cplx_t a;
    if (q < 0 || q >= env_sent_count) continue;
    a = env_sent[pol][q % ENV_HISTORY];
    g = env_pulse((int)(sample - 2 * q)) + env_isi * env_pulse((int)(sample - 2 * q - 3));
    sum.re += g * a.re;
    sum.im += g * a.im;
  }
  return sum;
}

/* SETUP */
void env_reset(int p, int seed) {
  env_p = p;
  env_random = 0x9E3779B97F4A7C15ULL ^ (uint64_t)(unsigned)seed;
  env_cycle = -1;
  memset(env_ring, 0, sizeof env_ring);
  memset(env_taps_re, 0, sizeof env_taps_re);
  memset(env_taps_im, 0, sizeof env_taps_im);
  env_taps_re[0][0][ENV_NTAP / 2] = 1024;
  env_taps_re[1][1][ENV_NTAP / 2] = 1024;
  env_prbs15(0x4E37, ENV_HALF, env_train[0]);
  env_prbs15(0x2A5A, ENV_HALF, env_train[1]);
  env_prbs15(0x1D0F, ENV_NPILOT, env_pilot[0]);
  env_prbs15(0x6B3C, ENV_NPILOT, env_pilot[1]);
  env_sent_count = 0;
  env_phi_start = env_next() & 0xFFFFFF;
}

/* Jones matrix of a polarization rotation by theta with phase phi, in millidegrees */
void env_channel(int mode_16qam, int snr_db_x10, int theta_mdeg, int phi_mdeg, int isi_percent,
                 int delay_x, int delay_y, int same_pol) {
  double theta = theta_mdeg * env_pi / 180000.0;
  double phi = phi_mdeg * env_pi / 180000.0;
  double signal = mode_16qam ? 5120.0 : 4096.0;
  env_mode_16qam = mode_16qam;
  env_mix[0][0][0] = cos(theta) * cos(phi);
  env_mix[0][0][1] = cos(theta) * sin(phi);
  env_mix[0][1][0] = -sin(theta);
  env_mix[0][1][1] = 0.0;
  env_mix[1][0][0] = sin(theta);
  env_mix[1][0][1] = 0.0;
  env_mix[1][1][0] = cos(theta) * cos(phi);
  env_mix[1][1][1] = -cos(theta) * sin(phi);
  env_isi = isi_percent / 100.0;
  env_delay[0] = delay_x;
  env_delay[1] = delay_y;
  env_same_pol = same_pol;
  env_noise_rms = snr_db_x10 >= 990 ? 0.0 : sqrt(signal / pow(10.0, snr_db_x10 / 100.0));
}

void env_carrier(int theta_mrad, int inc, int cpr_noise_mrad) {
  env_theta = theta_mrad / 1000.0;
  env_inc = (unsigned)inc & 0xFFFFFF;
  env_theta_rate = 2.0 * env_pi * (double)inc / 16777216.0;
  env_cpr_noise = cpr_noise_mrad / 1000.0;
}

void env_frame(int sf_offset, int swap, int conj, int pos_enable) {
  env_pos_enable = pos_enable;
  env_sf_offset = ((sf_offset % ENV_SF) + ENV_SF) % ENV_SF;
  env_swap = swap;
  env_conj = conj;
}

/* Invalid and unclean words carry random samples instead of the channel when set */
void env_garbage_words(int enable) { env_garbage = enable; }

void env_set_tap(int out_pol, int in_pol, int tap, int re, int im) {
  env_taps_re[out_pol][in_pol][tap] = re;
  env_taps_im[out_pol][in_pol][tap] = im;
}

static env_word_t *env_word(long long cycle) {
  return &env_ring[((cycle % ENV_RING) + ENV_RING) % ENV_RING];
}

/* MIMO */
static void env_sample(long long cycle, int pol, int index, int *re, int *im) {
  env_word_t *word;
  if (index < 0) {
    cycle--;
    index += 2 * env_p;
  }
  if (cycle < 0) {
    *re = 0;
    *im = 0;
    return;
  }
  word = env_word(cycle);
  *re = word->sample_re[pol][index];
  *im = word->sample_im[pol][index];
}

static long long env_floor_div(long long value, long long divisor) {
  long long quotient = value / divisor;
  if (value % divisor != 0 && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

static int env_clamp(long long value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return (int)value;
}

static void env_filter(long long cycle) {
  env_word_t *word = env_word(cycle);
  for (int r = 0; r < ENV_NPOL; r++) {
    for (int j = 0; j < env_p; j++) {
      long long sum_re = 0, sum_im = 0;
      for (int c = 0; c < ENV_NPOL; c++) {
        for (int t = 0; t < ENV_NTAP; t++) {
          int a, b;
          long long wr = env_taps_re[r][c][t], wi = env_taps_im[r][c][t];
          env_sample(cycle, c, 2 * j + 1 - t, &a, &b);
          sum_re += wr * a - wi * b;
          sum_im += wr * b + wi * a;
        }
      }
      word->filter_re[r][j] = env_clamp(env_floor_div(sum_re + 64, 128), 2047);
      word->filter_im[r][j] = env_clamp(env_floor_div(sum_im + 64, 128), 2047);
    }
  }
}

/* Output of the MIMO in this cycle, filter word cycle - 9 through the aligner */
static void env_mimo_output(long long cycle) {
  env_word_t *out = env_word(cycle);
  long long source = cycle - ENV_MIMO_DEPTH;
  env_word_t *word = env_word(source);
  env_word_t *align_word = env_word(cycle - ENV_ALIGN_DELAY);
  int all_low = 1;
  int c0, c1, c2;
  for (int r = 0; r < ENV_NPOL; r++) {
    int d = source >= 0 && cycle - ENV_ALIGN_DELAY >= 0 ? align_word->align[r] : 0;
    if (d != -2) all_low = 0;
    for (int j = 0; j < env_p; j++) {
      int index = j - 2 - d;
      long long from = index >= 0 ? source : source - 1;
      if (index < 0) index += env_p;
      if (from < 0) {
        out->out_re[r][j] = 0;
        out->out_im[r][j] = 0;
      } else {
        out->out_re[r][j] = env_word(from)->filter_re[r][index];
        out->out_im[r][j] = env_word(from)->filter_im[r][index];
      }
    }
  }
  if (source < 0) {
    memset(&out->out_sb, 0, sizeof out->out_sb);
    out->out_pos_valid = 0;
    out->out_pos = 0;
    return;
  }
  c0 = word->sb.clean;
  c1 = source >= 1 ? env_word(source - 1)->sb.clean : 0;
  c2 = source >= 2 ? env_word(source - 2)->sb.clean : 0;
  out->out_sb.valid = word->sb.valid;
  out->out_sb.tag = word->sb.tag;
  out->out_sb.commit = word->sb.commit;
  out->out_sb.clean = c0 && c1 && (all_low || c2);
  /* lane j of filter word k carries symbol kP + j through the centre tap */
  {
    long long symbol = source * env_p - 2 - align_word->align[0];
    out->out_pos = (int)(((symbol + env_sf_offset) % ENV_SF + ENV_SF) % ENV_SF);
    out->out_pos_valid = env_pos_enable && symbol >= 0;
  }
}

/* ADVANCE ONE CLOCK */
void env_step(int valid, int clean, int tag, int commit, int align_x, int align_y) {
  env_word_t *word;
  long long cycle = ++env_cycle;
  word = env_word(cycle);
  memset(word, 0, sizeof *word);
  word->sb.valid = valid;
  word->sb.clean = clean && valid;
  word->sb.tag = tag;
  word->sb.commit = commit;
  word->align[0] = align_x < -2 ? -2 : align_x > 2 ? 2 : align_x;
  word->align[1] = align_y < -2 ? -2 : align_y > 2 ? 2 : align_y;
  word->phi0 = cycle == 0 ? env_phi_start
                          : (env_word(cycle - 1)->phi0 + (unsigned)env_p * env_inc) & 0xFFFFFF;

  /* transmit the symbols this word needs */
  while (env_sent_count <= (cycle + 1) * env_p + ENV_PULSE + 8) {
    for (int pol = 0; pol < ENV_NPOL; pol++) {
      env_sent[pol][env_sent_count % ENV_HISTORY] = env_symbol(pol, env_sent_count);
    }
    env_sent_count++;
  }

  /* channel, T/2 sample 2q - 6 carries symbol q of the centre tap */
  for (int i = 0; i < 2 * env_p; i++) {
    long long sample = cycle * 2 * env_p + i + 6;
    env_cplx_t field[ENV_NPOL], rx[ENV_NPOL];
    double angle = env_theta + env_theta_rate * (sample / 2.0);
    for (int pol = 0; pol < ENV_NPOL; pol++) {
      int source = env_swap ? 1 - pol : pol;
      if (env_same_pol) source = 0;
      field[pol] = env_field(source, sample - env_delay[pol]);
      if (env_conj) field[pol].im = -field[pol].im;
    }
    for (int r = 0; r < ENV_NPOL; r++) {
      env_cplx_t sum = {0.0, 0.0};
      for (int c = 0; c < ENV_NPOL; c++) {
        double mr = env_mix[r][c][0], mi = env_mix[r][c][1];
        sum.re += mr * field[c].re - mi * field[c].im;
        sum.im += mr * field[c].im + mi * field[c].re;
      }
      rx[r].re = sum.re * cos(angle) - sum.im * sin(angle) + env_noise_rms * env_gauss();
      rx[r].im = sum.im * cos(angle) + sum.re * sin(angle) + env_noise_rms * env_gauss();
    }
    for (int pol = 0; pol < ENV_NPOL; pol++) {
      if (env_garbage && !word->sb.clean) {
        word->sample_re[pol][i] = env_urand(1024) - 512;
        word->sample_im[pol][i] = env_urand(1024) - 512;
      } else {
        word->sample_re[pol][i] = env_clamp((long long)floor(rx[pol].re + 0.5), 511);
        word->sample_im[pol][i] = env_clamp((long long)floor(rx[pol].im + 0.5), 511);
        if (rx[pol].re < -512.0) word->sample_re[pol][i] = -512;
        if (rx[pol].im < -512.0) word->sample_im[pol][i] = -512;
      }
    }
  }

  env_filter(cycle);
  env_mimo_output(cycle);
}

int env_t2_re(int pol, int index) { return env_word(env_cycle)->sample_re[pol][index]; }
int env_t2_im(int pol, int index) { return env_word(env_cycle)->sample_im[pol][index]; }
int env_mimo_re(int pol, int lane) { return env_word(env_cycle)->out_re[pol][lane]; }
int env_mimo_im(int pol, int lane) { return env_word(env_cycle)->out_im[pol][lane]; }

/* valid, clean, tag, commit, pos_valid in bits 0 to 4 and pos from bit 5 */
int env_mimo_sb(void) {
  env_word_t *word = env_word(env_cycle);
  return word->out_sb.valid | word->out_sb.clean << 1 | word->out_sb.tag << 2 |
         word->out_sb.commit << 3 | word->out_pos_valid << 4 | word->out_pos << 5;
}

/* FOE word leaving in this cycle is the MIMO output of six clocks earlier */
int env_foe_phase(void) { return (int)env_word(env_cycle - ENV_FOE_DEPTH)->phi0; }
int env_foe_inc(void) { return (int)(((int)(env_inc << 8)) >> 8); }

/* Derotated MIMO output symbol at a lane offset from lane 0 of MIMO output cycle */
static env_cplx_t env_derotated(long long cycle, int pol, int lane) {
  env_word_t *word;
  env_cplx_t z;
  double angle;
  while (lane < 0) {
    cycle--;
    lane += env_p;
  }
  while (lane >= env_p) {
    cycle++;
    lane -= env_p;
  }
  word = env_word(cycle);
  angle = 2.0 * env_pi * (double)((word->phi0 + (unsigned)lane * env_inc) & 0xFFFFFF) / 16777216.0;
  z.re = word->out_re[pol][lane] * cos(angle) + word->out_im[pol][lane] * sin(angle);
  z.im = word->out_im[pol][lane] * cos(angle) - word->out_re[pol][lane] * sin(angle);
  return z;
}

/* Early block estimate: the phase modulo pi/2 of the word that left the FOE 16 clocks ago, from
 * the fourth power over the 33-symbol window, on the 2-mod-4 grid of the phase search */
int env_cpr_phase(int pol, int block) {
  long long cycle = env_cycle - ENV_CPR_EARLY - ENV_FOE_DEPTH;
  double sum_re = 0.0, sum_im = 0.0, angle;
  int raw;
  if (cycle < 1) return env_urand(64) * 4 + 2;
  for (int k = 16 * block - 8; k <= 16 * block + 24; k++) {
    env_cplx_t z = env_derotated(cycle, pol, k);
    double r2 = z.re * z.re - z.im * z.im, i2 = 2.0 * z.re * z.im;
    sum_re += r2 * r2 - i2 * i2;
    sum_im += 2.0 * r2 * i2;
  }
  angle = atan2(-sum_im, -sum_re) / 4.0 + env_cpr_noise * env_gauss();
  raw = (int)floor(angle / (2.0 * env_pi) * 1024.0);
  raw = ((raw % 256) + 256) % 256;
  return (raw & ~3) | 2;
}

int env_cpr_valid(int block) {
  long long cycle = env_cycle - ENV_CPR_EARLY - ENV_FOE_DEPTH;
  int first = (16 * block - 8) < 0 ? -1 : 0;
  int last = (16 * block + 24) >= env_p ? 1 : 0;
  if (cycle + first < 0) return 0;
  for (int k = first; k <= last; k++) {
    if (!env_word(cycle + k)->out_sb.clean) return 0;
  }
  return 1;
}

#ifdef __cplusplus
}
#endif
