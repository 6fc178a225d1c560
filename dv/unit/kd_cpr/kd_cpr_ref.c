#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_P 128
#define MAX_BLOCK 8
#define NPOL 2
#define RING 64
#define DEPTH 26
#define EARLY 16
#define HOLD_AT 15
#define UNWRAP_AT 17
#define PILOT_AT 18
#define NPILOT 252
#define NANGLE 8
#define WINDOW 33
#define BLOCK 16
#define SYM_W 13
#define SYM_MAX ((1 << (SYM_W - 1)) - 1)
#define SYM_MIN (-(1 << (SYM_W - 1)))

typedef struct {
  int re;
  int im;
} cplx_t;

typedef struct {
  long long index;
  cplx_t symbol[NPOL][MAX_P];
  int valid, clean, tag, commit, pos_valid, pos;
  int mode_16qam, enable;
  int raw[NPOL][MAX_BLOCK];
  int hold;
  int ref_map;
  int jump[NPOL][MAX_BLOCK];
  int quadrant[NPOL][MAX_BLOCK];
  int phase[NPOL][MAX_BLOCK];
} word_t;

static int p = 16;
static int nblock = 1;
static word_t ring[RING];
static long long now = -1;
static int active_mode_16qam, active_enable;
static int raw_last[NPOL];
static int quadrant_state[NPOL];
static int pilot_quadrant[NPOL];
static int candidate[NPOL];
static int armed;
static int quadrant_valid_before;
static int slips_now, slips_before, slips_out;
static int checked_now[NPOL], checked_before[NPOL], checked_out[NPOL];
static int wrong_now[NPOL], wrong_before[NPOL], wrong_out[NPOL];
static int pilot_bits[NPOL][NPILOT];
static cplx_t pending[NPOL][MAX_P];

static int coarse_cos[NANGLE], coarse_sin[NANGLE], fine_cos[NANGLE], fine_sin[NANGLE];
static int table_cos[64], table_sin[64];

/* ARITHMETIC */
static long long floor_div(long long value, long long divisor) {
  long long quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

static int to_fixed(double value) { return (int)floor(value * 1024.0 + 0.5); }

static int wrap(long long value, int bits) {
  long long span = 1LL << bits;
  long long result = ((value % span) + span) % span;
  if (result >= span / 2) result -= span;
  return (int)result;
}

static cplx_t rotate(cplx_t x, int c, int s) {
  cplx_t y;
  y.re = wrap(floor_div((long long)x.re * c + (long long)x.im * s + 512, 1024), 13);
  y.im = wrap(floor_div((long long)x.im * c - (long long)x.re * s + 512, 1024), 13);
  return y;
}

static int level_error(int x, int mode_16qam) {
  int error, magnitude;
  if (mode_16qam) {
    int level = (x >= 512) ? 768 : (x >= 0) ? 256 : (x >= -512) ? -256 : -768;
    error = x - level;
    magnitude = abs(error) >> 2;
  } else {
    error = x - ((x >= 0) ? 512 : -512);
    magnitude = abs(error) >> 3;
  }
  return magnitude > 127 ? 127 : magnitude;
}

static int distance(cplx_t x, int mode_16qam) {
  int a = level_error(x.re, mode_16qam);
  int b = level_error(x.im, mode_16qam);
  return a * a + b * b;
}

static word_t *slot(long long index) { return &ring[((index % RING) + RING) % RING]; }

static int known(long long index) { return index >= 0 && index <= now && slot(index)->index == index; }

/* Symbol at lane offset from the start of word index; words before reset read as zero. */
static cplx_t symbol_at(long long index, int offset, int pol, int *mode_16qam) {
  long long global = index * p + offset;
  long long word = floor_div(global, p);
  int lane = (int)(global - word * p);
  cplx_t zero = {0, 0};
  if (!known(word)) {
    *mode_16qam = 0;
    return zero;
  }
  *mode_16qam = slot(word)->mode_16qam;
  return slot(word)->symbol[pol][lane];
}

static int clean_of(long long index) { return known(index) ? slot(index)->clean : 0; }

/* SEARCH */
static void search(long long index) {
  word_t *w = slot(index);
  for (int pol = 0; pol < NPOL; pol++) {
    for (int block = 0; block < nblock; block++) {
      cplx_t z[WINDOW];
      int mode[WINDOW];
      for (int k = 0; k < WINDOW; k++) z[k] = symbol_at(index, BLOCK * block - 24 + k, pol, &mode[k]);

      int best_coarse = 0;
      long long best_metric = -1;
      for (int c = 0; c < NANGLE; c++) {
        long long metric = 0;
        for (int k = 0; k < WINDOW; k++) metric += distance(rotate(z[k], coarse_cos[c], coarse_sin[c]), mode[k]);
        if (best_metric < 0 || metric < best_metric) {
          best_metric = metric;
          best_coarse = c;
        }
      }

      int best_fine = 0;
      best_metric = -1;
      for (int f = 0; f < NANGLE; f++) {
        long long metric = 0;
        for (int k = 0; k < WINDOW; k++) {
          cplx_t v = rotate(z[k], coarse_cos[best_coarse], coarse_sin[best_coarse]);
          metric += distance(rotate(v, fine_cos[f], fine_sin[f]), w->mode_16qam);
        }
        if (best_metric < 0 || metric < best_metric) {
          best_metric = metric;
          best_fine = f;
        }
      }
      w->raw[pol][block] = 32 * best_coarse + 4 * best_fine + 2;
    }
  }
}

/* UNWRAP */
static void jumps(long long index, int freeze) {
  word_t *w = slot(index);
  int batch_clean = clean_of(index) && clean_of(index - 1) && (p > BLOCK || clean_of(index - 2));
  w->hold = freeze || !batch_clean;
  for (int pol = 0; pol < NPOL; pol++) {
    for (int block = 0; block < nblock; block++) {
      int previous = block == 0 ? raw_last[pol] : w->raw[pol][block - 1];
      int step = w->raw[pol][block] - previous;
      w->jump[pol][block] = step > 128 ? 3 : step < -128 ? 1 : 0;
    }
    if (!w->hold) raw_last[pol] = w->raw[pol][nblock - 1];
  }
}

static void unwrap(long long index, int quadrant_valid, const int *quadrant) {
  for (int pol = 0; pol < NPOL; pol++) {
    int total = 0;
    if (known(index)) {
      word_t *w = slot(index);
      int prefix = 0;
      for (int block = 0; block < nblock; block++) {
        prefix = (prefix + w->jump[pol][block]) & 3;
        w->quadrant[pol][block] = (quadrant_state[pol] + prefix) & 3;
      }
      total = w->hold ? 0 : prefix;
    }
    quadrant_state[pol] = (quadrant_state[pol] + total + (quadrant_valid ? quadrant[pol] : 0)) & 3;
  }
}

/* PILOTS
 * Each pilot of a batch is compared with its reference after the full quadrant of its block,
 * and two pilots in a row with the same quarter turn correct the pilot quadrant state. */
static int pilot_lane(long long index, int block, int *pilot) {
  if (!known(index) || !slot(index)->pos_valid) return -1;
  word_t *w = slot(index);
  int slots = p / 64 > 1 ? p / 64 : 1;
  for (int s = 0; s < slots; s++) {
    int lane = ((64 - w->pos % 64) % 64) + 64 * s;
    int position = (w->pos + lane) % 16384;
    if (lane < p && position >= 256 && lane / BLOCK == block) {
      *pilot = position / 64 - 4;
      return lane;
    }
  }
  return -1;
}

static void pilots(long long index, int quadrant_valid, int reacquire) {
  int measure = known(index) && !slot(index)->hold && armed && !quadrant_valid && !quadrant_valid_before;
  slips_now = 0;
  for (int pol = 0; pol < NPOL; pol++) checked_now[pol] = wrong_now[pol] = 0;
  if (known(index)) {
    word_t *w = slot(index);
    int swap = (w->ref_map >> 1) & 1, conj = w->ref_map & 1;
    for (int pol = 0; pol < NPOL; pol++) {
      int correction = 0;
      if (!measure) candidate[pol] = 0;
      for (int position = 0; position < nblock; position++) {
        long long source = position == 0 ? index - 1 : index;
        int block = position == 0 ? nblock - 1 : position - 1;
        int raw = w->raw[pol][position];
        int q = (w->quadrant[pol][position] + pilot_quadrant[pol] + correction) & 3;
        int pilot, lane;
        w->phase[pol][position] = (raw + 256 * q) & 1023;
        lane = pilot_lane(source, block, &pilot);
        if (!measure || lane < 0) continue;
        double angle = 2.0 * M_PI * raw / 1024.0;
        long long c = to_fixed(cos(angle)), sn = to_fixed(sin(angle));
        cplx_t z = slot(source)->symbol[pol][lane];
        long long re = z.re * c + z.im * sn, im = z.im * c - z.re * sn;
        int seen = re >= 0 ? (im >= 0 ? 0 : 3) : (im >= 0 ? 1 : 2);
        int bits = pilot_bits[pol ^ swap][pilot];
        int c0 = bits & 1, c1 = ((bits >> 1) & 1) ^ conj;
        int reference = c0 ? (c1 ? 2 : 1) : (c1 ? 3 : 0);
        int turn = (seen - reference - q) & 3;
        checked_now[pol]++;
        if (turn != 0) wrong_now[pol]++;
        if (turn != 0 && turn == candidate[pol]) {
          correction = (correction + turn) & 3;
          candidate[pol] = 0;
          slips_now++;
        } else {
          candidate[pol] = turn;
        }
      }
      pilot_quadrant[pol] = (pilot_quadrant[pol] + correction) & 3;
    }
  } else {
    candidate[0] = candidate[1] = 0;
  }
  if (reacquire) {
    armed = 0;
    candidate[0] = candidate[1] = 0;
  } else if (quadrant_valid) {
    armed = 1;
  }
  quadrant_valid_before = quadrant_valid;
}

/* OUTPUT ROTATION */
static int saturation;

static int saturate(long long value) {
  if (value > SYM_MAX) {
    saturation = 1;
    return SYM_MAX;
  }
  if (value < SYM_MIN) {
    saturation = 1;
    return SYM_MIN;
  }
  return (int)value;
}

static cplx_t correct(cplx_t z, int phase, int enable) {
  int c = 1024, s = 0;
  if (enable) {
    int k = (phase >> 2) & 63;
    int base_c = table_cos[k], base_s = table_sin[k];
    switch (phase >> 8) {
      case 0: c = base_c; s = base_s; break;
      case 1: c = -base_s; s = base_c; break;
      case 2: c = -base_c; s = -base_s; break;
      default: c = base_s; s = -base_c; break;
    }
  }
  cplx_t y;
  y.re = saturate(floor_div((long long)z.re * c + (long long)z.im * s + 512, 1024));
  y.im = saturate(floor_div((long long)z.im * c - (long long)z.re * s + 512, 1024));
  return y;
}

/* DPI */
void cpr_ref_reset(int symbols_per_clock) {
  p = symbols_per_clock;
  nblock = p / BLOCK;
  memset(ring, 0, sizeof(ring));
  for (int i = 0; i < RING; i++) ring[i].index = -1000;
  now = -1;
  active_mode_16qam = 0;
  active_enable = 1;
  memset(raw_last, 0, sizeof(raw_last));
  memset(quadrant_state, 0, sizeof(quadrant_state));
  memset(pilot_quadrant, 0, sizeof(pilot_quadrant));
  memset(candidate, 0, sizeof(candidate));
  armed = 0;
  quadrant_valid_before = 0;
  slips_now = slips_before = slips_out = 0;
  memset(checked_now, 0, sizeof(checked_now));
  memset(checked_before, 0, sizeof(checked_before));
  memset(checked_out, 0, sizeof(checked_out));
  memset(wrong_now, 0, sizeof(wrong_now));
  memset(wrong_before, 0, sizeof(wrong_before));
  memset(wrong_out, 0, sizeof(wrong_out));
  for (int pol = 0; pol < NPOL; pol++) {
    int state = pol ? 0x6B3C : 0x1D0F;
    for (int k = 0; k < NPILOT; k++) {
      int bits = 0;
      for (int half = 0; half < 2; half++) {
        int b = ((state >> 14) ^ (state >> 13)) & 1;
        state = ((state << 1) | b) & 0x7FFF;
        bits |= b << half;
      }
      pilot_bits[pol][k] = bits;
    }
  }
  for (int a = 0; a < NANGLE; a++) {
    double coarse = 2.0 * M_PI * (32 * a + 16) / 1024.0;
    double fine = 2.0 * M_PI * (4 * a - 14) / 1024.0;
    coarse_cos[a] = to_fixed(cos(coarse));
    coarse_sin[a] = to_fixed(sin(coarse));
    fine_cos[a] = to_fixed(cos(fine));
    fine_sin[a] = to_fixed(sin(fine));
  }
  for (int k = 0; k < 64; k++) {
    double angle = 2.0 * M_PI * (4 * k + 2) / 1024.0;
    table_cos[k] = to_fixed(cos(angle));
    table_sin[k] = to_fixed(sin(angle));
  }
}

void cpr_ref_symbol(int pol, int lane, int re, int im) {
  pending[pol][lane].re = re;
  pending[pol][lane].im = im;
}

void cpr_ref_cycle(int valid, int clean, int tag, int commit, int pos_valid, int pos, int cfg_mode_16qam,
                   int cfg_enable, int freeze, int quadrant_valid, int quadrant_x, int quadrant_y,
                   int ref_map, int reacquire) {
  int quadrant[NPOL] = {quadrant_x, quadrant_y};
  now++;
  word_t *w = slot(now);
  memset(w, 0, sizeof(*w));
  w->index = now;
  memcpy(w->symbol, pending, sizeof(pending));
  w->valid = valid;
  w->clean = clean;
  w->tag = tag;
  w->commit = commit;
  w->pos_valid = pos_valid;
  w->pos = pos;
  if (commit) {
    active_mode_16qam = cfg_mode_16qam;
    active_enable = cfg_enable;
  }
  w->mode_16qam = active_mode_16qam;
  w->enable = active_enable;

  search(now);
  if (known(now - HOLD_AT)) jumps(now - HOLD_AT, freeze);
  slips_out = slips_before;
  slips_before = slips_now;
  for (int pol = 0; pol < NPOL; pol++) {
    checked_out[pol] = checked_before[pol];
    checked_before[pol] = checked_now[pol];
    wrong_out[pol] = wrong_before[pol];
    wrong_before[pol] = wrong_now[pol];
  }
  pilots(now - PILOT_AT, quadrant_valid, reacquire);
  if (known(now - UNWRAP_AT)) slot(now - UNWRAP_AT)->ref_map = ref_map;
  unwrap(now - UNWRAP_AT, quadrant_valid, quadrant);
}

/* Corrections of the batch measured two clocks before, as the count shows them */
int cpr_ref_out_slips(void) { return slips_out; }

/* Pilots measured and pilots off their reference in the same batch, per polarization */
int cpr_ref_out_checked(int pol) { return checked_out[pol & 1]; }
int cpr_ref_out_wrong(int pol) { return wrong_out[pol & 1]; }

/* Pilot bits c0 | c1 << 1 */
int cpr_ref_pilot_bits(int pol, int pilot) { return pilot_bits[pol & 1][pilot]; }

/* Expected outputs in the cycle of the last cpr_ref_cycle call. */
int cpr_ref_out_sb(void) {
  long long index = now - DEPTH;
  if (!known(index)) return 0;
  word_t *w = slot(index);
  int clean = clean_of(index - 1) && w->clean && clean_of(index + 1);
  return w->valid | (clean << 1) | (w->tag << 2) | (w->commit << 3) | (w->pos_valid << 4) | (w->pos << 5);
}

static int phase_of(long long index, int pol, int block) {
  if (!known(index) || !known(index + 1)) return -1;
  return block < nblock - 1 ? slot(index)->phase[pol][block + 1] : slot(index + 1)->phase[pol][0];
}

int cpr_ref_out_phase(int pol, int block) { return phase_of(now - DEPTH, pol, block); }

static cplx_t symbol_of(long long index, int pol, int lane) {
  cplx_t zero = {0, 0};
  if (!known(index)) return zero;
  int phase = phase_of(index, pol, lane / BLOCK);
  return correct(slot(index)->symbol[pol][lane], phase < 0 ? 0 : phase, slot(index)->enable);
}

int cpr_ref_out_re(int pol, int lane) { return symbol_of(now - DEPTH, pol, lane).re; }
int cpr_ref_out_im(int pol, int lane) { return symbol_of(now - DEPTH, pol, lane).im; }

/* Saturation of the word that left in the clock before */
int cpr_ref_out_sat(void) {
  long long index = now - DEPTH - 1;
  if (!known(index) || !slot(index)->valid) return 0;
  saturation = 0;
  for (int pol = 0; pol < NPOL; pol++)
    for (int lane = 0; lane < p; lane++) symbol_of(index, pol, lane);
  return saturation;
}

int cpr_ref_adapt_valid(int block) {
  long long index = now - EARLY;
  return clean_of(index) && (block > 0 || clean_of(index - 1)) &&
         (block < nblock - 1 || clean_of(index + 1));
}

int cpr_ref_adapt_phase(int pol, int block) {
  long long index = now - EARLY;
  if (!known(index) || !known(index + 1) || !slot(index)->enable) return 0;
  if (block < nblock - 1) return slot(index)->raw[pol][block + 1];
  return slot(index + 1)->raw[pol][0];
}

#ifdef __cplusplus
}
#endif
