#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_bitexact.h"

#define KD_BX_PI 3.14159265358979323846

/* HELPERS */
static int sign_extend(int value, int width) {
  int mask = (1 << width) - 1;
  value &= mask;
  return (value & (1 << (width - 1))) ? value - (1 << width) : value;
}

static long long floor_div(long long value, long long divisor) {
  long long quotient = value / divisor;
  if ((value % divisor) != 0 && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

static int clamp_int(long long value, int low, int high, int *clipped) {
  if (value < low) {
    *clipped = 1;
    return low;
  }
  if (value > high) {
    *clipped = 1;
    return high;
  }
  return (int)value;
}

static int round_constant(double value) { return (int)floor(value + 0.5); }

static kd_bx_sb_t sb_unpack(int packed) {
  kd_bx_sb_t sb;
  sb.valid = (packed >> 18) & 1;
  sb.clean = (packed >> 17) & 1;
  sb.tag = (packed >> 16) & 1;
  sb.commit = (packed >> 15) & 1;
  sb.pos_valid = (packed >> 14) & 1;
  sb.pos = packed & 0x3FFF;
  return sb;
}

static int sb_pack(kd_bx_sb_t sb) {
  return (sb.valid << 18) | (sb.clean << 17) | (sb.tag << 16) | (sb.commit << 15) |
         (sb.pos_valid << 14) | (sb.pos & 0x3FFF);
}

static kd_bx_cplx_t cplx_unpack(int packed, int width) {
  kd_bx_cplx_t value;
  value.re = sign_extend(packed >> width, width);
  value.im = sign_extend(packed, width);
  return value;
}

static int cplx_pack(kd_bx_cplx_t value, int width) {
  int mask = (1 << width) - 1;
  return ((value.re & mask) << width) | (value.im & mask);
}

/* Symbol word from the MIMO output on, and the MIMO clamp inside it */
#define KD_BX_SYM_W 13
#define KD_BX_SYM_MAX ((1 << (KD_BX_SYM_W - 1)) - 1)
#define KD_BX_SYM_MIN (-(1 << (KD_BX_SYM_W - 1)))
#define KD_BX_SYM_CLAMP ((1 << (KD_BX_SYM_W - 1)) * 45 / 64)
#define KD_BX_SYM_AXIS_LIMIT (KD_BX_SYM_CLAMP * 1306 / 1000)
#define KD_BX_SYM_DIAGONAL_LIMIT (KD_BX_SYM_CLAMP * 1847 / 1000)

/* A symbol inside the square of the clamp or inside the octagon passes, and any other has each
   component clamped to the square. */
static void mimo_clamp(long long re, long long im, int *out_re, int *out_im, int *clipped) {
  long long mag_re = re < 0 ? -re : re;
  long long mag_im = im < 0 ? -im : im;
  int square = mag_re <= KD_BX_SYM_CLAMP && mag_im <= KD_BX_SYM_CLAMP;
  int octagon = mag_re <= KD_BX_SYM_AXIS_LIMIT && mag_im <= KD_BX_SYM_AXIS_LIMIT &&
                mag_re + mag_im <= KD_BX_SYM_DIAGONAL_LIMIT;
  if (square || octagon) {
    *out_re = (int)re;
    *out_im = (int)im;
    return;
  }
  *out_re = clamp_int(re, -KD_BX_SYM_CLAMP, KD_BX_SYM_CLAMP, clipped);
  *out_im = clamp_int(im, -KD_BX_SYM_CLAMP, KD_BX_SYM_CLAMP, clipped);
}

/* KD_DEMAP */
void kd_bx_demap_init(kd_bx_demap_t *unit, int p) {
  int slot;
  memset(unit, 0, sizeof(*unit));
  unit->p = p;
  unit->active.mode_16qam = 0;
  unit->active.llr_scale_auto = 0;
  unit->active.llr_scale = 0x0100;
  for (slot = 0; slot < KD_BX_DEMAP_DEPTH; slot++) unit->line[slot].reset_word = 1;
}

static int demap_metric(int y, int magnitude_slot, int mode_16qam) {
  int a = y < 0 ? -y : y;
  if (!mode_16qam) return magnitude_slot ? 0 : 2 * y;
  if (magnitude_slot) return 512 - a;
  if (a <= 512) return y;
  return y < 0 ? -(2 * a - 512) : 2 * a - 512;
}

static int demap_llr(int metric, int scale) {
  long long magnitude = metric < 0 ? -(long long)metric : metric;
  long long level = (magnitude * scale + 8192) / 16384;
  if (level > 31) level = 31;
  return metric < 0 ? -(int)level : (int)level;
}

void kd_bx_demap_step(kd_bx_demap_t *unit, const kd_bx_demap_in_t *in, kd_bx_demap_out_t *out) {
  kd_bx_demap_out_t word;
  int pol, lane, slot;
  int p = unit->p;

  if (in->sb.commit) unit->active = in->cfg;

  memset(&word, 0, sizeof(word));
  word.tvalid = in->sb.valid;
  word.tag = in->sb.tag;
  word.commit_done = in->sb.commit;
  word.locked = in->locked;

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    int source = in->swap ? 1 - pol : pol;
    int scale = unit->active.llr_scale_auto ? in->scale[source] : unit->active.llr_scale;
    for (lane = 0; lane < p; lane++) {
      int i_part = in->data[source][lane].re;
      int q_part = in->conj ? -in->data[source][lane].im : in->data[source][lane].im;
      for (slot = 0; slot < 4; slot++) {
        int y = (slot & 1) ? q_part : i_part;
        int metric = demap_metric(y, slot >> 1, unit->active.mode_16qam);
        word.llr[pol][lane][slot] = in->sb.clean ? demap_llr(metric, scale) : 0;
      }
    }
  }

  for (lane = 0; lane < p; lane++) {
    int s = (in->sb.pos + lane) % 16384;
    word.sf_start[lane] = in->sb.pos_valid && s == 0;
    word.known_symbol[lane] = in->sb.pos_valid && (s < 256 || s % 64 == 0);
  }

  *out = unit->line[unit->head];
  unit->line[unit->head] = word;
  unit->head = (unit->head + 1) % KD_BX_DEMAP_DEPTH;
}

/* KD_FOE */
static int foe_cos[256];
static int foe_sin[256];
static int foe_table_ready;

static void foe_table(void) {
  int entry;
  if (foe_table_ready) return;
  for (entry = 0; entry < 256; entry++) {
    foe_cos[entry] = round_constant(2048.0 * cos(KD_BX_PI * entry / 512.0));
    foe_sin[entry] = round_constant(2048.0 * sin(KD_BX_PI * entry / 512.0));
  }
  foe_table_ready = 1;
}

static int foe_cordic_angle[16];

static long long shift_right(long long value, int shift) {
  return floor_div(value, 1LL << shift);
}

static long long saturate_signed(long long value, int width) {
  long long high = (1LL << (width - 1)) - 1;
  if (value > high) return high;
  if (value < -high - 1) return -high - 1;
  return value;
}

void kd_bx_foe_init(kd_bx_foe_t *unit, int p) {
  int slot, step;
  foe_table();
  for (step = 0; step < 16; step++)
    foe_cordic_angle[step] = round_constant(16777216.0 * atan(ldexp(1.0, -step)) / (2.0 * KD_BX_PI));
  memset(unit, 0, sizeof(*unit));
  unit->p = p;
  unit->kp_shift = 14;
  unit->ki_shift = 12;
  unit->previous.reset_word = 1;
  for (slot = 0; slot < KD_BX_FOE_DEPTH; slot++) unit->line[slot].reset_word = 1;
}

/* Square of a complex value exactly, from the sum and difference */
static void foe_square(long long re, long long im, long long *out_re, long long *out_im) {
  *out_re = (re + im) * (re - im);
  *out_im = 2 * re * im;
}

static long long foe_clip12(long long value) {
  if (value > 2047) return 2047;
  if (value < -2048) return -2048;
  return value;
}

int kd_bx_foe_estimate(const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P],
                       const kd_bx_cplx_t before[KD_BX_NPOL]) {
  long long sum_re = 0, sum_im = 0, x, y, next_x, next_y;
  long long angle;
  int pol, k, step;

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (k = 0; k < 16; k++) {
      long long a = data[pol][k].re, b = data[pol][k].im;
      long long c = k == 0 ? before[pol].re : data[pol][k - 1].re;
      long long d = k == 0 ? before[pol].im : data[pol][k - 1].im;
      long long diff_re = foe_clip12(shift_right(a * c + b * d, 10));
      long long diff_im = foe_clip12(shift_right(b * c - a * d, 10));
      long long square_re, square_im, fourth_re, fourth_im;
      foe_square(diff_re, diff_im, &square_re, &square_im);
      square_re = foe_clip12(shift_right(square_re, 11));
      square_im = foe_clip12(shift_right(square_im, 11));
      foe_square(square_re, square_im, &fourth_re, &fourth_im);
      sum_re += shift_right(fourth_re + 128, 8);
      sum_im += shift_right(fourth_im + 128, 8);
    }
  }

  /* vectoring CORDIC in NCO units */
  x = sum_re;
  y = sum_im;
  angle = 0;
  if (sum_re < 0) {
    x = -sum_re;
    y = -sum_im;
    angle = 1 << 23;
  }
  for (step = 0; step < 16; step++) {
    if (y >= 0) {
      next_x = x + shift_right(y, step);
      next_y = y - shift_right(x, step);
      angle += foe_cordic_angle[step];
    } else {
      next_x = x - shift_right(y, step);
      next_y = y + shift_right(x, step);
      angle -= foe_cordic_angle[step];
    }
    x = next_x;
    y = next_y;
  }
  angle = sign_extend((int)(angle & 0xFFFFFF), 24);
  return (int)shift_right(angle, 2);
}

void kd_bx_foe_step(kd_bx_foe_t *unit, const kd_bx_foe_in_t *in, kd_bx_foe_out_t *out) {
  kd_bx_foe_out_t word;
  kd_bx_foe_estimate_t arriving;
  int pol, lane;
  int p = unit->p;
  int clipped = 0;
  int track_next = in->sb.commit ? (in->cfg_track_enable & 1) : unit->track_enable;
  int inc_next = in->sb.commit ? sign_extend(in->cfg_foe_inc, 24) : unit->inc;
  int increment;

  /* increment of the word entering stage 1 */
  if (track_next)
    increment = (int)saturate_signed(shift_right(unit->freq, 16) + unit->prop, 24);
  else
    increment = inc_next;

  memset(&word, 0, sizeof(word));
  word.sb = in->sb;
  word.phase = unit->phase;
  word.inc = increment;

  for (lane = 0; lane < p; lane++) {
    long long phi = ((long long)unit->phase + (long long)lane * increment) & 0xFFFFFF;
    int index = (int)(((phi + 8192) & 0xFFFFFF) / 16384);
    int quadrant = (index >> 8) & 3;
    int entry = index & 0xFF;
    long long c = foe_cos[entry];
    long long s = foe_sin[entry];
    for (pol = 0; pol < KD_BX_NPOL; pol++) {
      long long a = in->data[pol][lane].re;
      long long b = in->data[pol][lane].im;
      long long r = a * c + b * s;
      long long i = b * c - a * s;
      long long turned_re, turned_im;
      switch (quadrant) {
        case 0: turned_re = r; turned_im = i; break;
        case 1: turned_re = i; turned_im = -r; break;
        case 2: turned_re = -r; turned_im = -i; break;
        default: turned_re = -i; turned_im = r; break;
      }
      word.data[pol][lane].re =
          clamp_int(floor_div(turned_re + 1024, 2048), KD_BX_SYM_MIN, KD_BX_SYM_MAX, &clipped);
      word.data[pol][lane].im =
          clamp_int(floor_div(turned_im + 1024, 2048), KD_BX_SYM_MIN, KD_BX_SYM_MAX, &clipped);
    }
  }
  word.sat = in->sb.valid && clipped;

  unit->phase = (int)(((long long)unit->phase + (long long)p * increment) & 0xFFFFFF);

  *out = unit->line[unit->head];
  unit->line[unit->head] = word;
  unit->head = (unit->head + 1) % KD_BX_FOE_DEPTH;

  /* estimate of the word leaving, due KD_BX_FOE_ESTIMATE_DELAY clocks later */
  arriving = unit->estimates[unit->clock % 32];
  {
    kd_bx_foe_estimate_t *due =
        &unit->estimates[(unit->clock + KD_BX_FOE_ESTIMATE_DELAY) % 32];
    kd_bx_cplx_t before[KD_BX_NPOL];
    for (pol = 0; pol < KD_BX_NPOL; pol++) before[pol] = unit->previous.data[pol][p - 1];
    due->eligible = !out->reset_word && !unit->previous.reset_word && out->sb.clean &&
                    unit->previous.sb.clean;
    due->estimate = due->eligible ? kd_bx_foe_estimate(
                                        (const kd_bx_cplx_t(*)[KD_BX_MAX_P])out->data, before)
                                  : 0;
  }
  unit->previous = *out;

  /* loop, first matching rule */
  if (!track_next || in->reacquire) {
    unit->freq = (long long)inc_next * 65536;
    unit->rate = 0;
    unit->prop = 0;
    unit->blank = KD_BX_FOE_BLANK;
  } else if (in->coarse_valid) {
    unit->freq = (long long)sign_extend(in->coarse_inc, 24) * 65536;
    unit->rate = 0;
    unit->prop = 0;
    unit->blank = KD_BX_FOE_BLANK;
  } else if (unit->blank > 0) {
    unit->blank--;
  } else if (arriving.eligible && in->track && !in->freeze) {
    long long e = arriving.estimate;
    unit->freq = saturate_signed(
        unit->freq + shift_right(e * 65536, unit->ki_shift) + shift_right(unit->rate, 16), 40);
    unit->rate = saturate_signed(unit->rate + e * (1LL << (31 - 2 * unit->ki_shift)), 48);
    unit->prop = (int)shift_right(e, unit->kp_shift);
    unit->last_estimate = (int)e;
  }

  /* active copies */
  unit->track_enable = track_next;
  unit->inc = inc_next;
  if (in->sb.commit) {
    unit->kp_shift = in->cfg_kp_shift & 15;
    unit->ki_shift = in->cfg_ki_shift & 15;
  }
  unit->clock++;
}

/* KD_MIMO */
void kd_bx_mimo_init(kd_bx_mimo_t *unit, int p) {
  int slot;
  memset(unit, 0, sizeof(*unit));
  unit->p = p;
  unit->taps[0][0][7].re = 1024;
  unit->taps[1][1][7].re = 1024;
  for (slot = 0; slot < KD_BX_MIMO_DEPTH + 2; slot++) unit->line[slot].reset_word = 1;
}

static int mimo_align_clamp(int setting) {
  int value = sign_extend(setting, 3);
  if (value < -2) return -2;
  if (value > 2) return 2;
  return value;
}

void kd_bx_mimo_step(kd_bx_mimo_t *unit, const kd_bx_mimo_in_t *in, kd_bx_mimo_out_t *out) {
  kd_bx_mimo_word_t word;
  kd_bx_mimo_word_t *current, *previous;
  int p = unit->p;
  int row, col, tap, lane, slot;
  int align[KD_BX_NPOL];
  int clipped = 0;

  /* filter word of this clock */
  if (in->taps_load) memcpy(unit->taps, in->taps, sizeof(unit->taps));

  memset(&word, 0, sizeof(word));
  word.sb = in->sb;
  word.clean_now = in->sb.clean;
  word.clean_prev = unit->clean_prev;
  word.clean_prev2 = unit->clean_prev2;
  for (row = 0; row < KD_BX_NPOL; row++) {
    for (lane = 0; lane < p; lane++) {
      long long sum_re = 0, sum_im = 0;
      int known = 1;
      for (col = 0; col < KD_BX_NPOL; col++) {
        for (tap = 0; tap < KD_BX_NTAP; tap++) {
          int index = 2 * lane + 1 - tap;
          kd_bx_cplx_t x;
          kd_bx_cplx_t w = unit->taps[row][col][tap];
          if (index >= 0) {
            x = in->data[col][index];
          } else {
            x = unit->history[col][2 * p + index];
            if (!unit->history_known) known = 0;
          }
          sum_re += (long long)w.re * x.re - (long long)w.im * x.im;
          sum_im += (long long)w.re * x.im + (long long)w.im * x.re;
        }
      }
      mimo_clamp(floor_div(sum_re + 64, 128), floor_div(sum_im + 64, 128),
                 &word.filter[row][lane].re, &word.filter[row][lane].im, &clipped);
      word.filter_known[row][lane] = known;
    }
  }
  word.clamped = clipped;

  memcpy(unit->history, in->data, sizeof(unit->history));
  unit->history_known = 1;
  unit->clean_prev2 = unit->clean_prev;
  unit->clean_prev = in->sb.clean;

  /* shift the filter line, slot 0 is the newest */
  for (slot = KD_BX_MIMO_DEPTH + 1; slot > 0; slot--) unit->line[slot] = unit->line[slot - 1];
  unit->line[0] = word;

  for (slot = 4; slot > 0; slot--) {
    unit->align_line[slot][0] = unit->align_line[slot - 1][0];
    unit->align_line[slot][1] = unit->align_line[slot - 1][1];
  }
  unit->align_line[0][0] = mimo_align_clamp(in->align[0]);
  unit->align_line[0][1] = mimo_align_clamp(in->align[1]);

  /* output word, filter word k-9 through the aligner */
  current = &unit->line[KD_BX_MIMO_DEPTH];
  previous = &unit->line[KD_BX_MIMO_DEPTH + 1];
  for (row = 0; row < KD_BX_NPOL; row++) align[row] = unit->align_line[4][row];

  memset(out, 0, sizeof(*out));
  out->reset_word = current->reset_word;
  if (!current->reset_word) {
    int both_early = align[0] == -2 && align[1] == -2;
    out->sb = current->sb;
    out->sb.clean =
        current->clean_now && current->clean_prev && (both_early || current->clean_prev2);
    out->sat = current->clamped && current->clean_now && current->clean_prev;
    for (row = 0; row < KD_BX_NPOL; row++) {
      for (lane = 0; lane < p; lane++) {
        int offset = lane - 2 - align[row];
        if (offset >= 0) {
          out->data[row][lane] = current->filter[row][offset];
          out->data_known[row][lane] = current->filter_known[row][offset];
        } else if (!previous->reset_word) {
          out->data[row][lane] = previous->filter[row][p + offset];
          out->data_known[row][lane] = previous->filter_known[row][p + offset];
        }
      }
    }
  }
  out->sb.pos = unit->pos;
  out->sb.pos_valid = unit->pos_valid;
  unit->pos = in->pos & 0x3FFF;
  unit->pos_valid = in->pos_valid;
}

/* KD_CPR */
#define CPR_RING 32
#define CPR_ANGLE_OFFSET 16

typedef struct {
  int known;  /* entered since reset */
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P];
  kd_bx_sb_t sb;
  int mode_16qam;
  int cpr_enable;
  int freeze;
  /* batch that entered with this word */
  int batch_known;
  int raw[KD_BX_NPOL][KD_BX_MAX_BLOCK];
  int quadrant[KD_BX_NPOL][KD_BX_MAX_BLOCK];  /* q_i of the unwrap */
  int held;
  int ref_map;  /* sampled with the unwrap */
  int unwrapped[KD_BX_NPOL][KD_BX_MAX_BLOCK];
} cpr_word_t;

struct kd_bx_cpr_state {
  int p;
  int active_mode_16qam;
  int active_cpr_enable;
  int quadrant_state[KD_BX_NPOL];
  int raw_last[KD_BX_NPOL];
  int pilot_quadrant[KD_BX_NPOL];  /* Qp */
  int candidate[KD_BX_NPOL];  /* K */
  int armed;
  int quadrant_valid_before;
  int slips;  /* corrections of the last clock */
  int slips_before;  /* corrections of the clock before, as the count shows them */
  int sat_before;  /* saturation of the word that left in the last clock */
  int sat_known_before;
  long long clock;
  cpr_word_t ring[CPR_RING];
};

/* PILOT SEQUENCE
 * PRBS15 x^15 + x^14 + 1, two bits per symbol, c0 first */
static int pilot_table[KD_BX_NPOL][252];
static int pilot_table_ready;

int kd_bx_pilot_bits(int pol, int index) {
  static const int seeds[KD_BX_NPOL] = {0x1D0F, 0x6B3C};
  if (!pilot_table_ready) {
    int which, symbol, half;
    for (which = 0; which < KD_BX_NPOL; which++) {
      int state = seeds[which];
      for (symbol = 0; symbol < 252; symbol++) {
        int bits = 0;
        for (half = 0; half < 2; half++) {
          int b = ((state >> 14) ^ (state >> 13)) & 1;
          state = ((state << 1) | b) & 0x7FFF;
          bits |= b << half;
        }
        pilot_table[which][symbol] = bits;
      }
    }
    pilot_table_ready = 1;
  }
  return pilot_table[pol & 1][index];
}

static int cpr_cos[CPR_ANGLE_OFFSET + 256];
static int cpr_sin[CPR_ANGLE_OFFSET + 256];
static int cpr_table_ready;

static void cpr_table(void) {
  int angle;
  if (cpr_table_ready) return;
  for (angle = -CPR_ANGLE_OFFSET; angle < 256; angle++) {
    cpr_cos[angle + CPR_ANGLE_OFFSET] = round_constant(1024.0 * cos(2.0 * KD_BX_PI * angle / 1024.0));
    cpr_sin[angle + CPR_ANGLE_OFFSET] = round_constant(1024.0 * sin(2.0 * KD_BX_PI * angle / 1024.0));
  }
  cpr_table_ready = 1;
}

static kd_bx_cplx_t cpr_rotate(kd_bx_cplx_t x, int angle) {
  kd_bx_cplx_t y;
  long long c = cpr_cos[angle + CPR_ANGLE_OFFSET];
  long long s = cpr_sin[angle + CPR_ANGLE_OFFSET];
  y.re = sign_extend((int)floor_div(x.re * c + x.im * s + 512, 1024), KD_BX_SYM_W);
  y.im = sign_extend((int)floor_div(x.im * c - x.re * s + 512, 1024), KD_BX_SYM_W);
  return y;
}

static int cpr_error(int x, int mode_16qam) {
  int level, error;
  if (mode_16qam) {
    if (x >= 512) level = 768;
    else if (x >= 0) level = 256;
    else if (x >= -512) level = -256;
    else level = -768;
    error = abs(x - level) >> 2;
  } else {
    level = x >= 0 ? 512 : -512;
    error = abs(x - level) >> 3;
  }
  return error > 127 ? 127 : error;
}

static int cpr_distance(kd_bx_cplx_t x, int mode_16qam) {
  int error_re = cpr_error(x.re, mode_16qam);
  int error_im = cpr_error(x.im, mode_16qam);
  return error_re * error_re + error_im * error_im;
}

static cpr_word_t *cpr_word(kd_bx_cpr_t *unit, long long clock) {
  static cpr_word_t before_reset;
  if (clock < 0) {
    memset(&before_reset, 0, sizeof(before_reset));
    return &before_reset;
  }
  return &unit->ring[clock % CPR_RING];
}

kd_bx_cpr_t *kd_bx_cpr_new(int p) {
  kd_bx_cpr_t *unit = (kd_bx_cpr_t *)calloc(1, sizeof(kd_bx_cpr_t));
  kd_bx_cpr_init(unit, p);
  return unit;
}

void kd_bx_cpr_free(kd_bx_cpr_t *unit) { free(unit); }

void kd_bx_cpr_init(kd_bx_cpr_t *unit, int p) {
  cpr_table();
  memset(unit, 0, sizeof(*unit));
  unit->p = p;
  unit->active_mode_16qam = 0;
  unit->active_cpr_enable = 1;
  unit->sat_known_before = 1;
}

/* Blind phase search of the batch that enters with word `clock`. */
static void cpr_search(kd_bx_cpr_t *unit, long long clock) {
  int p = unit->p;
  int blocks = p / 16;
  cpr_word_t *word = cpr_word(unit, clock);
  int position, pol, offset, coarse, fine;

  word->batch_known = word->known && cpr_word(unit, clock - 1)->known &&
                      (p > 16 || cpr_word(unit, clock - 2)->known);

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (position = 0; position < blocks; position++) {
      long long coarse_metric[8], fine_metric[8];
      int coarse_best = 0, fine_best = 0;
      for (coarse = 0; coarse < 8; coarse++) coarse_metric[coarse] = 0;
      for (fine = 0; fine < 8; fine++) fine_metric[fine] = 0;

      for (offset = 16 * position - 24; offset <= 16 * position + 8; offset++) {
        long long word_clock = clock + floor_div(offset, p);
        int lane = (int)(offset - floor_div(offset, p) * p);
        cpr_word_t *source = cpr_word(unit, word_clock);
        kd_bx_cplx_t z = source->data[pol][lane];
        for (coarse = 0; coarse < 8; coarse++)
          coarse_metric[coarse] += cpr_distance(cpr_rotate(z, 32 * coarse + 16), source->mode_16qam);
      }
      for (coarse = 1; coarse < 8; coarse++)
        if (coarse_metric[coarse] < coarse_metric[coarse_best]) coarse_best = coarse;

      for (offset = 16 * position - 24; offset <= 16 * position + 8; offset++) {
        long long word_clock = clock + floor_div(offset, p);
        int lane = (int)(offset - floor_div(offset, p) * p);
        kd_bx_cplx_t z = cpr_word(unit, word_clock)->data[pol][lane];
        kd_bx_cplx_t w = cpr_rotate(z, 32 * coarse_best + 16);
        for (fine = 0; fine < 8; fine++)
          fine_metric[fine] += cpr_distance(cpr_rotate(w, 4 * fine - 14), word->mode_16qam);
      }
      for (fine = 1; fine < 8; fine++)
        if (fine_metric[fine] < fine_metric[fine_best]) fine_best = fine;

      word->raw[pol][position] = 32 * coarse_best + 4 * fine_best + 2;
    }
  }
}

/* Unwrap of the batch that entered with word `clock`, in clock `clock` + 17. */
static void cpr_unwrap(kd_bx_cpr_t *unit, long long clock, const kd_bx_cpr_in_t *in) {
  int p = unit->p;
  int blocks = p / 16;
  cpr_word_t *word = cpr_word(unit, clock);
  int held, pol, position;

  held = !word->known || cpr_word(unit, clock + 15)->freeze || !word->sb.clean ||
         !cpr_word(unit, clock - 1)->sb.clean || (p == 16 && !cpr_word(unit, clock - 2)->sb.clean);
  word->held = held;
  word->ref_map = in->ref_map & 3;

  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    int previous = unit->raw_last[pol];
    int jumps = 0;
    for (position = 0; position < blocks; position++) {
      int raw = word->raw[pol][position];
      int step = raw - previous;
      if (step > 128) jumps--;
      if (step < -128) jumps++;
      word->quadrant[pol][position] = (unit->quadrant_state[pol] + jumps) & 3;
      previous = raw;
    }
    if (!held) {
      unit->quadrant_state[pol] = (unit->quadrant_state[pol] + jumps) & 3;
      unit->raw_last[pol] = word->raw[pol][blocks - 1];
    }
    if (in->quadrant_valid)
      unit->quadrant_state[pol] = (unit->quadrant_state[pol] + in->quadrant[pol]) & 3;
  }
}

/* Lane of the pilot in block `block` of a word, or -1 */
static int cpr_pilot_lane(const cpr_word_t *word, int p, int block, int *index) {
  int slots = p / 64 > 1 ? p / 64 : 1;
  int slot;
  if (!word->known || !word->sb.pos_valid) return -1;
  for (slot = 0; slot < slots; slot++) {
    int lane = ((64 - word->sb.pos % 64) % 64) + 64 * slot;
    int position = (word->sb.pos + lane) % 16384;
    if (lane < p && position >= 256 && lane / 16 == block) {
      *index = position / 64 - 4;
      return lane;
    }
  }
  return -1;
}

static int cpr_quadrant_of(long long re, long long im) {
  if (re >= 0) return im >= 0 ? 0 : 3;
  return im >= 0 ? 1 : 2;
}

/* Pilot agreement and block phases of the batch that entered with word `clock`, in clock
 * `clock` + 18. */
static void cpr_pilots(kd_bx_cpr_t *unit, long long clock, const kd_bx_cpr_in_t *in) {
  int p = unit->p;
  int blocks = p / 16;
  cpr_word_t *word = cpr_word(unit, clock);
  int measure = !word->held && unit->armed && !in->quadrant_valid && !unit->quadrant_valid_before;
  int swap = (word->ref_map >> 1) & 1;
  int conj = word->ref_map & 1;
  int pol, position;

  unit->slips = 0;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    int correction = 0;
    if (!measure) unit->candidate[pol] = 0;
    for (position = 0; position < blocks; position++) {
      cpr_word_t *source = position == 0 ? cpr_word(unit, clock - 1) : word;
      int block = position == 0 ? blocks - 1 : position - 1;
      int raw = word->raw[pol][position];
      int quadrant = (word->quadrant[pol][position] + unit->pilot_quadrant[pol] + correction) & 3;
      int index, lane;
      word->unwrapped[pol][position] = (raw + 256 * quadrant) & 1023;
      lane = cpr_pilot_lane(source, p, block, &index);
      if (measure && lane >= 0) {
        long long c = cpr_cos[raw + CPR_ANGLE_OFFSET];
        long long sn = cpr_sin[raw + CPR_ANGLE_OFFSET];
        kd_bx_cplx_t z = source->data[pol][lane];
        int bits = kd_bx_pilot_bits(pol ^ swap, index);
        int c0 = bits & 1;
        int c1 = ((bits >> 1) & 1) ^ conj;
        int reference = c0 ? (c1 ? 2 : 1) : (c1 ? 3 : 0);
        int seen = cpr_quadrant_of(z.re * c + z.im * sn, z.im * c - z.re * sn);
        int turn = (seen - reference - quadrant) & 3;
        if (turn != 0 && turn == unit->candidate[pol]) {
          correction = (correction + turn) & 3;
          unit->candidate[pol] = 0;
          unit->slips++;
        } else {
          unit->candidate[pol] = turn;
        }
      }
    }
    unit->pilot_quadrant[pol] = (unit->pilot_quadrant[pol] + correction) & 3;
  }

  if (in->reacquire) {
    unit->armed = 0;
    unit->candidate[0] = 0;
    unit->candidate[1] = 0;
  } else if (in->quadrant_valid) {
    unit->armed = 1;
  }
  unit->quadrant_valid_before = in->quadrant_valid;
}

static void cpr_coefficient(int unwrapped, int *cosine, int *sine) {
  int entry = (unwrapped >> 2) & 63;
  int table_cos = cpr_cos[4 * entry + 2 + CPR_ANGLE_OFFSET];
  int table_sin = cpr_sin[4 * entry + 2 + CPR_ANGLE_OFFSET];
  switch ((unwrapped >> 8) & 3) {
    case 0: *cosine = table_cos; *sine = table_sin; break;
    case 1: *cosine = -table_sin; *sine = table_cos; break;
    case 2: *cosine = -table_cos; *sine = -table_sin; break;
    default: *cosine = table_sin; *sine = -table_cos; break;
  }
}

void kd_bx_cpr_step(kd_bx_cpr_t *unit, const kd_bx_cpr_in_t *in, kd_bx_cpr_out_t *out) {
  int p = unit->p;
  int blocks = p / 16;
  long long now = unit->clock;
  cpr_word_t *word = cpr_word(unit, now);
  cpr_word_t *leaving, *early;
  int pol, lane, block, clipped = 0;
  int sat = 0, sat_known = 1;

  /* accept the word */
  if (in->sb.commit) {
    unit->active_mode_16qam = in->cfg_mode_16qam & 1;
    unit->active_cpr_enable = in->cfg_cpr_enable & 1;
  }
  memset(word, 0, sizeof(*word));
  word->known = 1;
  memcpy(word->data, in->data, sizeof(word->data));
  word->sb = in->sb;
  word->mode_16qam = unit->active_mode_16qam;
  word->cpr_enable = unit->active_cpr_enable;
  word->freeze = in->freeze;

  cpr_search(unit, now);
  out->slips = unit->slips_before;
  unit->slips_before = unit->slips;
  cpr_pilots(unit, now - 18, in);
  cpr_unwrap(unit, now - 17, in);

  /* word leaving after 26 clocks */
  {
    int slips = out->slips;
    memset(out, 0, sizeof(*out));
    out->slips = slips;
  }
  leaving = cpr_word(unit, now - KD_BX_CPR_DEPTH);
  out->reset_word = !leaving->known;
  if (leaving->known) {
    cpr_word_t *batch_own = leaving;
    cpr_word_t *batch_next = cpr_word(unit, now - KD_BX_CPR_DEPTH + 1);
    int all_known = 1;
    out->sb = leaving->sb;
    out->sb.clean = leaving->sb.clean && cpr_word(unit, now - KD_BX_CPR_DEPTH - 1)->sb.clean &&
                    batch_next->sb.clean;
    for (block = 0; block < blocks; block++) {
      cpr_word_t *batch = block < blocks - 1 ? batch_own : batch_next;
      int position = block < blocks - 1 ? block + 1 : 0;
      for (pol = 0; pol < KD_BX_NPOL; pol++) {
        int cosine = 1024, sine = 0;
        if (leaving->cpr_enable) cpr_coefficient(batch->unwrapped[pol][position], &cosine, &sine);
        for (lane = 16 * block; lane < 16 * block + 16; lane++) {
          long long re = leaving->data[pol][lane].re;
          long long im = leaving->data[pol][lane].im;
          out->data[pol][lane].re =
              clamp_int(floor_div(re * cosine + im * sine + 512, 1024), KD_BX_SYM_MIN,
                        KD_BX_SYM_MAX, &clipped);
          out->data[pol][lane].im =
              clamp_int(floor_div(im * cosine - re * sine + 512, 1024), KD_BX_SYM_MIN,
                        KD_BX_SYM_MAX, &clipped);
          out->data_known[pol][lane] = batch->batch_known || !leaving->cpr_enable;
          if (!out->data_known[pol][lane]) all_known = 0;
        }
      }
    }
    sat = leaving->sb.valid && clipped;
    sat_known = all_known || !leaving->sb.valid;
  }

  /* the saturation flag shows one clock after its word */
  out->sat = unit->sat_before;
  out->sat_known = unit->sat_known_before;
  unit->sat_before = sat;
  unit->sat_known_before = sat_known;

  /* early estimates of every block of the word that entered 16 clocks ago */
  early = cpr_word(unit, now - 16);
  {
    cpr_word_t *next = cpr_word(unit, now - 15);
    int before_clean = cpr_word(unit, now - 17)->sb.clean;
    out->early_known = early->batch_known && next->batch_known;
    for (block = 0; block < blocks; block++) {
      cpr_word_t *batch = block < blocks - 1 ? early : next;
      int position = block < blocks - 1 ? block + 1 : 0;
      out->early_valid[block] = early->sb.clean && (block > 0 || before_clean) &&
                                (block < blocks - 1 || next->sb.clean);
      for (pol = 0; pol < KD_BX_NPOL; pol++)
        out->early_phase[pol][block] = early->cpr_enable ? batch->raw[pol][position] : 0;
    }
  }

  unit->clock++;
}

/* DPI ACCESS */
#define KD_BX_HANDLES 4

typedef struct {
  kd_bx_demap_t unit;
  kd_bx_demap_in_t in;
  kd_bx_demap_out_t out;
} demap_handle_t;

typedef struct {
  kd_bx_foe_t unit;
  kd_bx_foe_in_t in;
  kd_bx_foe_out_t out;
} foe_handle_t;

typedef struct {
  kd_bx_mimo_t unit;
  kd_bx_mimo_in_t in;
  kd_bx_mimo_out_t out;
} mimo_handle_t;

static demap_handle_t *demap_handles[KD_BX_HANDLES];
static foe_handle_t *foe_handles[KD_BX_HANDLES];
static mimo_handle_t *mimo_handles[KD_BX_HANDLES];

static int free_slot(void **table) {
  int handle;
  for (handle = 0; handle < KD_BX_HANDLES; handle++)
    if (!table[handle]) return handle;
  fprintf(stderr, "kd_bitexact_back: out of model handles\n");
  abort();
  return -1;
}

static void check_p(int p) {
  if (p < 16 || p > KD_BX_MAX_P || p % 16 != 0) {
    fprintf(stderr, "kd_bitexact_back: unsupported P %d\n", p);
    abort();
  }
}

/* demap */
int kd_bx_demap_open(int p) {
  int handle = free_slot((void **)demap_handles);
  check_p(p);
  demap_handles[handle] = (demap_handle_t *)calloc(1, sizeof(demap_handle_t));
  kd_bx_demap_init(&demap_handles[handle]->unit, p);
  return handle;
}

void kd_bx_demap_reset(int handle) {
  demap_handle_t *h = demap_handles[handle];
  kd_bx_demap_init(&h->unit, h->unit.p);
  memset(&h->out, 0, sizeof(h->out));
  h->out.reset_word = 1;
}

void kd_bx_demap_set_symbol(int handle, int pol, int lane, int value) {
  demap_handles[handle]->in.data[pol][lane] = cplx_unpack(value, KD_BX_SYM_W);
}

void kd_bx_demap_set_sideband(int handle, int value) {
  demap_handles[handle]->in.sb = sb_unpack(value);
}

void kd_bx_demap_set_config(int handle, int mode_16qam, int llr_scale_auto, int llr_scale) {
  kd_bx_demap_cfg_t *cfg = &demap_handles[handle]->in.cfg;
  cfg->mode_16qam = mode_16qam & 1;
  cfg->llr_scale_auto = llr_scale_auto & 1;
  cfg->llr_scale = llr_scale & 0xFFFF;
}

void kd_bx_demap_set_frame(int handle, int swap, int conj, int scale_x, int scale_y, int locked) {
  kd_bx_demap_in_t *in = &demap_handles[handle]->in;
  in->swap = swap & 1;
  in->conj = conj & 1;
  in->scale[0] = scale_x & 0xFFFF;
  in->scale[1] = scale_y & 0xFFFF;
  in->locked = locked & 1;
}

void kd_bx_demap_clock(int handle) {
  demap_handle_t *h = demap_handles[handle];
  kd_bx_demap_step(&h->unit, &h->in, &h->out);
}

int kd_bx_demap_reset_word(int handle) { return demap_handles[handle]->out.reset_word; }
int kd_bx_demap_tvalid(int handle) { return demap_handles[handle]->out.tvalid; }
int kd_bx_demap_commit_done(int handle) { return demap_handles[handle]->out.commit_done; }
int kd_bx_demap_sat(int handle) { return demap_handles[handle]->out.sat; }

int kd_bx_demap_llr(int handle, int pol, int lane, int slot) {
  return demap_handles[handle]->out.llr[pol][lane][slot];
}

int kd_bx_demap_tuser(int handle, int bit) {
  demap_handle_t *h = demap_handles[handle];
  int p = h->unit.p;
  if (bit < p) return h->out.sf_start[bit];
  if (bit < 2 * p) return h->out.known_symbol[bit - p];
  if (bit == 2 * p) return h->out.locked;
  return h->out.tag;
}

/* foe */
int kd_bx_foe_open(int p) {
  int handle = free_slot((void **)foe_handles);
  check_p(p);
  foe_handles[handle] = (foe_handle_t *)calloc(1, sizeof(foe_handle_t));
  kd_bx_foe_init(&foe_handles[handle]->unit, p);
  return handle;
}

void kd_bx_foe_reset(int handle) {
  foe_handle_t *h = foe_handles[handle];
  kd_bx_foe_init(&h->unit, h->unit.p);
  memset(&h->out, 0, sizeof(h->out));
  h->out.reset_word = 1;
}

void kd_bx_foe_set_symbol(int handle, int pol, int lane, int value) {
  foe_handles[handle]->in.data[pol][lane] = cplx_unpack(value, KD_BX_SYM_W);
}

void kd_bx_foe_set_sideband(int handle, int value) {
  foe_handles[handle]->in.sb = sb_unpack(value);
}

void kd_bx_foe_set_config(int handle, int foe_inc) {
  foe_handles[handle]->in.cfg_foe_inc = sign_extend(foe_inc, 24);
}

void kd_bx_foe_set_loop(int handle, int track_enable, int kp_shift, int ki_shift) {
  kd_bx_foe_in_t *in = &foe_handles[handle]->in;
  in->cfg_track_enable = track_enable & 1;
  in->cfg_kp_shift = kp_shift & 15;
  in->cfg_ki_shift = ki_shift & 15;
}

void kd_bx_foe_set_control(int handle, int track, int freeze, int reacquire, int coarse_inc,
                           int coarse_valid) {
  kd_bx_foe_in_t *in = &foe_handles[handle]->in;
  in->track = track & 1;
  in->freeze = freeze & 1;
  in->reacquire = reacquire & 1;
  in->coarse_inc = sign_extend(coarse_inc, 24);
  in->coarse_valid = coarse_valid & 1;
}

long long kd_bx_foe_freq(int handle) { return foe_handles[handle]->unit.freq; }

void kd_bx_foe_clock(int handle) {
  foe_handle_t *h = foe_handles[handle];
  kd_bx_foe_step(&h->unit, &h->in, &h->out);
}

int kd_bx_foe_reset_word(int handle) { return foe_handles[handle]->out.reset_word; }
int kd_bx_foe_sideband(int handle) { return sb_pack(foe_handles[handle]->out.sb); }
int kd_bx_foe_phase(int handle) { return foe_handles[handle]->out.phase; }
int kd_bx_foe_inc(int handle) { return foe_handles[handle]->out.inc; }
int kd_bx_foe_sat(int handle) { return foe_handles[handle]->out.sat; }

int kd_bx_foe_symbol(int handle, int pol, int lane) {
  return cplx_pack(foe_handles[handle]->out.data[pol][lane], KD_BX_SYM_W);
}

/* mimo */
int kd_bx_mimo_open(int p) {
  int handle = free_slot((void **)mimo_handles);
  check_p(p);
  mimo_handles[handle] = (mimo_handle_t *)calloc(1, sizeof(mimo_handle_t));
  kd_bx_mimo_init(&mimo_handles[handle]->unit, p);
  return handle;
}

void kd_bx_mimo_reset(int handle) {
  mimo_handle_t *h = mimo_handles[handle];
  kd_bx_mimo_init(&h->unit, h->unit.p);
  memset(&h->out, 0, sizeof(h->out));
  h->out.reset_word = 1;
}

void kd_bx_mimo_set_sample(int handle, int pol, int index, int value) {
  mimo_handles[handle]->in.data[pol][index] = cplx_unpack(value, 10);
}

void kd_bx_mimo_set_sideband(int handle, int value) {
  mimo_handles[handle]->in.sb = sb_unpack(value);
}

void kd_bx_mimo_set_tap(int handle, int out_pol, int in_pol, int tap, int value) {
  mimo_handles[handle]->in.taps[out_pol][in_pol][tap] = cplx_unpack(value, 12);
}

void kd_bx_mimo_set_control(int handle, int taps_load, int align_x, int align_y, int pos,
                            int pos_valid) {
  kd_bx_mimo_in_t *in = &mimo_handles[handle]->in;
  in->taps_load = taps_load & 1;
  in->align[0] = align_x & 7;
  in->align[1] = align_y & 7;
  in->pos = pos & 0x3FFF;
  in->pos_valid = pos_valid & 1;
}

void kd_bx_mimo_clock(int handle) {
  mimo_handle_t *h = mimo_handles[handle];
  kd_bx_mimo_step(&h->unit, &h->in, &h->out);
}

int kd_bx_mimo_reset_word(int handle) { return mimo_handles[handle]->out.reset_word; }
int kd_bx_mimo_sideband(int handle) { return sb_pack(mimo_handles[handle]->out.sb); }
int kd_bx_mimo_sat(int handle) { return mimo_handles[handle]->out.sat; }

int kd_bx_mimo_symbol(int handle, int pol, int lane) {
  return cplx_pack(mimo_handles[handle]->out.data[pol][lane], KD_BX_SYM_W);
}

int kd_bx_mimo_symbol_known(int handle, int pol, int lane) {
  return mimo_handles[handle]->out.data_known[pol][lane];
}

/* cpr */
typedef struct {
  kd_bx_cpr_t *unit;
  kd_bx_cpr_in_t in;
  kd_bx_cpr_out_t out;
} cpr_handle_t;

static cpr_handle_t *cpr_handles[KD_BX_HANDLES];

int kd_bx_cpr_open(int p) {
  int handle = free_slot((void **)cpr_handles);
  check_p(p);
  cpr_handles[handle] = (cpr_handle_t *)calloc(1, sizeof(cpr_handle_t));
  cpr_handles[handle]->unit = kd_bx_cpr_new(p);
  cpr_handles[handle]->out.reset_word = 1;
  return handle;
}

void kd_bx_cpr_reset(int handle) {
  cpr_handle_t *h = cpr_handles[handle];
  kd_bx_cpr_init(h->unit, h->unit->p);
  memset(&h->out, 0, sizeof(h->out));
  h->out.reset_word = 1;
}

void kd_bx_cpr_set_symbol(int handle, int pol, int lane, int value) {
  cpr_handles[handle]->in.data[pol][lane] = cplx_unpack(value, KD_BX_SYM_W);
}

void kd_bx_cpr_set_sideband(int handle, int value) {
  cpr_handles[handle]->in.sb = sb_unpack(value);
}

void kd_bx_cpr_set_config(int handle, int mode_16qam, int cpr_enable) {
  cpr_handles[handle]->in.cfg_mode_16qam = mode_16qam & 1;
  cpr_handles[handle]->in.cfg_cpr_enable = cpr_enable & 1;
}

void kd_bx_cpr_set_control(int handle, int freeze, int ref_map, int quadrant_x, int quadrant_y,
                           int quadrant_valid) {
  kd_bx_cpr_in_t *in = &cpr_handles[handle]->in;
  in->freeze = freeze & 1;
  in->ref_map = ref_map & 3;
  in->quadrant[0] = quadrant_x & 3;
  in->quadrant[1] = quadrant_y & 3;
  in->quadrant_valid = quadrant_valid & 1;
}

void kd_bx_cpr_set_reacquire(int handle, int reacquire) {
  cpr_handles[handle]->in.reacquire = reacquire & 1;
}

int kd_bx_cpr_armed(int handle) { return cpr_handles[handle]->unit->armed; }

void kd_bx_cpr_clock(int handle) {
  cpr_handle_t *h = cpr_handles[handle];
  kd_bx_cpr_step(h->unit, &h->in, &h->out);
}

int kd_bx_cpr_reset_word(int handle) { return cpr_handles[handle]->out.reset_word; }
int kd_bx_cpr_sideband(int handle) { return sb_pack(cpr_handles[handle]->out.sb); }
int kd_bx_cpr_sat(int handle) { return cpr_handles[handle]->out.sat; }
int kd_bx_cpr_sat_known(int handle) { return cpr_handles[handle]->out.sat_known; }
int kd_bx_cpr_slips(int handle) { return cpr_handles[handle]->out.slips; }
int kd_bx_cpr_early_known(int handle) { return cpr_handles[handle]->out.early_known; }

int kd_bx_cpr_symbol(int handle, int pol, int lane) {
  return cplx_pack(cpr_handles[handle]->out.data[pol][lane], KD_BX_SYM_W);
}

int kd_bx_cpr_symbol_known(int handle, int pol, int lane) {
  return cpr_handles[handle]->out.data_known[pol][lane];
}

int kd_bx_cpr_early_phase(int handle, int pol, int block) {
  return cpr_handles[handle]->out.early_phase[pol][block];
}

int kd_bx_cpr_early_valid(int handle, int block) {
  return cpr_handles[handle]->out.early_valid[block];
}
