#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/kd_bitexact_mirror.c"

#ifdef __cplusplus
extern "C" {
#endif

#define REF_MAX_P 128
#define REF_NPOL 2
#define REF_NTAP 15
#define REF_CENTRE 7
#define REF_TAPS 60
#define REF_MAX_BLOCK 8
#define REF_BLOCK 16
#define REF_RING 64
#define REF_FRACTION 14
#define REF_RATE_FRACTION 8                 /* rate bits below the accumulator LSB */
#define REF_RATE_LIMIT ((1LL << 24) - 1)    /* +/-4 tap LSB per update */
#define REF_WINDOW_WORDS 64
#define REF_HOLD_OFF 32

/* pipeline offsets from the cycle L of the word on timing_adapt_data */
#define REF_AT_ALIGN 5
#define REF_AT_FATE 9
#define REF_AT_NCO 15
#define REF_AT_BLOCK_PHASE 31
#define REF_AT_UPDATE 43
#define REF_RESTART_LAG 33 /* mode of the word at the gradient stage */
#define REF_CANCEL_SPAN 33
#define REF_COG_READY 5
#define REF_CENTRE_READ 2
#define REF_CENTRE_LIMIT 7
#define REF_MIRROR_MEASURE 6
#define REF_DECISION_DELAY 8
#define REF_START_PAIRS 16
#define REF_START_DROP 2
#define REF_START_LAG 7    /* a start load reads the window words up to this many cycles back */
#define REF_STOKES_DROP 4
#define REF_START_SCALE 11585LL             /* 2^14 / sqrt(2) */
#define REF_START_LIMIT 0xFFFFFFFFLL

enum { MODE_CMA, MODE_RDE, MODE_PILOT, MODE_DD };

typedef struct {
  int adapt_enable, mode_16qam, mu[4], leak_shift, cog_shift, force_mode, force, mu_cma_track, rate_shift, rate_leak;
} ref_cfg_t;

/* everything on the input ports in one cycle, and what the unit derives in that cycle */
typedef struct {
  int t2_re[REF_NPOL][2 * REF_MAX_P], t2_im[REF_NPOL][2 * REF_MAX_P];
  int t2_valid, t2_clean, t2_commit;
  int sym_re[REF_NPOL][REF_MAX_P], sym_im[REF_NPOL][REF_MAX_P];
  int sym_valid, sym_clean, sym_commit, sym_pos_valid, sym_pos;
  unsigned foe_phase;
  int foe_inc;
  int cpr_phase[REF_NPOL][REF_MAX_BLOCK];
  int cpr_valid;
  int same_pol;
  int align[REF_NPOL];
  int ref_map;
  ref_cfg_t cfg;
  int freeze, reacquire, adapt_run, adapt_mode;
  int start_pick, start_load;
  int start_odd_more;  /* odd parity ahead in the start sums after this cycle's word */
  int start_axis;      /* Stokes axis of least spread after this cycle's word */

  /* fate of the word whose L is this slot, fixed in L + 9 */
  int block;
  int run, mode, mode_16qam, mu, leak, rate, rate_leak, canceled;

  /* measure of the set in use in this cycle, and the row centres it is judged against */
  long long row_energy[REF_NPOL][REF_NTAP];
  long long d_x, e_x;
  int centre_used[REF_NPOL];
} ref_slot_t;

static const int ref_cfg_reset[13] = {0, 0, 4, 4, 2, 3, 15, 8, 0, 0, 8, 13, 11};

/* CMA words before MU_CMA_TRACK takes over from MU_CMA */
#define REF_CMA_GEAR 4096
#define REF_CMA_RATE_OFFSET 7              /* CMA rate shift above MU_CMA */
#define REF_CMA_RATE_LEAK 8
static int ref_cma_words, ref_geared_words;

static int ref_p = 16;
static int ref_nblock = 1;
static long long ref_cycle;
static ref_slot_t ref_in;
static ref_slot_t ref_ring[REF_RING];
static ref_cfg_t ref_active;
static int ref_from_update[REF_RING];  /* set in use in that cycle came from an update */

/* known symbols, c0 and c1 per symbol */
static int ref_train[REF_NPOL][128][2];
static int ref_pilot[REF_NPOL][252][2];
static int ref_cos[256], ref_sin[256];

/* TAP STORE */
static int ref_shadow_re[REF_TAPS], ref_shadow_im[REF_TAPS];
static long long ref_acc_re[REF_TAPS], ref_acc_im[REF_TAPS];
/* tap rates now and as they stood in the cycle before, with the clear of that cycle */
static long long ref_rate_re[REF_TAPS], ref_rate_im[REF_TAPS];
static long long ref_rate_before_re[REF_TAPS], ref_rate_before_im[REF_TAPS];
static int ref_rate_cleared_before;
static int ref_mode_history[REF_RING], ref_rate_restart;

/* OUTPUTS */
static int ref_rdata_re, ref_rdata_im;
static int ref_load_out, ref_reinit_out, ref_sat_out;
static long long ref_cog;
static int ref_centre[REF_NPOL];  /* integer row centres of the COG steer */
static long long ref_cog_term;  /* last D added, for messages */
static int ref_clamp_index;     /* first clamped accumulator of the last update, for messages */
static long long ref_clamp_value;

/* SINGULARITY STATE */
static long long ref_corr_re, ref_corr_im, ref_energy_x, ref_energy_y;
static int ref_window_count;
static int ref_hold_off;
static int ref_same_pol_last;
static int ref_frame_request;
static long long ref_decision_at;  /* request cycle of a singular window, -1 for none */

/* MIRROR SOURCE */
static int ref_mirror_row[REF_NPOL][REF_NTAP][2];  /* in use, {re, im} per X-row entry and tap */
static int ref_mirror_snapshot[REF_NPOL][REF_NTAP][2];
static int ref_mirror_row_index;                   /* kernel index of the row in use */
static int ref_mirror_index, ref_mirror_next_index;
static int ref_mirror_kernels; /* reinits whose source took a kernel other than the unit tap */

/* START MEASURE */
static long long ref_start_sum[2];
static long long ref_stokes_sum[3];
static int ref_shadow_last_re[REF_TAPS], ref_shadow_last_im[REF_TAPS];  /* as it stood a cycle back */
static long long ref_axis_moves[3];
static long long ref_start_stays;  /* start loads that found the set where it was */
static int ref_start_pick_last;

/* counters for the testbench */
static int ref_update_count, ref_reinit_count, ref_frame_requests, ref_measure_requests;
static int ref_singular_windows, ref_windows, ref_clamped_updates, ref_cancelled_words;
static int ref_centre_steps, ref_cog_clamps;
static int ref_start_moves;
static int ref_rate_updates, ref_rate_clears, ref_rate_restarts, ref_rate_clamps;

/* ARITHMETIC */
static long long ref_floor_div(long long value, long long divisor) {
  long long quotient = value / divisor;
  if (value % divisor != 0 && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

static long long ref_shift(long long value, int amount) { return ref_floor_div(value, 1LL << amount); }

static long long ref_clamp(long long value, long long low, long long high) {
  return value < low ? low : value > high ? high : value;
}

static ref_slot_t *ref_slot(long long cycle) {
  return &ref_ring[((cycle % REF_RING) + REF_RING) % REF_RING];
}

/* mode decided in a cycle, CMA (the reset value of the stage registers) before the first */
static int ref_mode_at(long long cycle) { return cycle < 0 ? MODE_CMA : ref_mode_history[cycle % REF_RING]; }

static int ref_tap_re(int index) { return (int)ref_shift(ref_acc_re[index], REF_FRACTION); }
static int ref_tap_im(int index) { return (int)ref_shift(ref_acc_im[index], REF_FRACTION); }

static int ref_index(int out_pol, int in_pol, int tap) {
  return (out_pol * REF_NPOL + in_pol) * REF_NTAP + tap;
}

static void ref_prbs15(int seed, int count, int bits[][2]) {
  int state = seed;
  for (int k = 0; k < count; k++) {
    for (int c = 0; c < 2; c++) {
      int b = ((state >> 14) ^ (state >> 13)) & 1;
      state = ((state << 1) | b) & 0x7FFF;
      bits[k][c] = b;
    }
  }
}

static void ref_load_shadow(void) {
  for (int index = 0; index < REF_TAPS; index++) {
    ref_acc_re[index] = (long long)ref_shadow_re[index] * (1LL << REF_FRACTION);
    ref_acc_im[index] = (long long)ref_shadow_im[index] * (1LL << REF_FRACTION);
  }
}

static void ref_empty_window(void) {
  ref_corr_re = ref_corr_im = ref_energy_x = ref_energy_y = 0;
  ref_window_count = 0;
}

/* Power of the even (parity 0) or odd T/2 samples among the first pairs of the word */
static long long ref_start_power(const ref_slot_t *slot, int parity) {
  long long total = 0;
  for (int pair = 0; pair < REF_START_PAIRS; pair++) {
    for (int pol = 0; pol < REF_NPOL; pol++) {
      long long re = ref_shift(slot->t2_re[pol][2 * pair + parity], REF_START_DROP);
      long long im = ref_shift(slot->t2_im[pol][2 * pair + parity], REF_START_DROP);
      total += re * re + im * im;
    }
  }
  return total;
}

/* Squares of the Stokes components S1, S2 and S3 of every measured sample of the word */
static void ref_stokes_power(const ref_slot_t *slot, long long power[3]) {
  power[0] = power[1] = power[2] = 0;
  for (int index = 0; index < 2 * REF_START_PAIRS; index++) {
    long long xr = ref_shift(slot->t2_re[0][index], REF_START_DROP);
    long long xi = ref_shift(slot->t2_im[0][index], REF_START_DROP);
    long long yr = ref_shift(slot->t2_re[1][index], REF_START_DROP);
    long long yi = ref_shift(slot->t2_im[1][index], REF_START_DROP);
    long long stokes[3] = {xr * xr + xi * xi - yr * yr - yi * yi, 2 * (xr * yr + xi * yi), 2 * (xi * yr - xr * yi)};
    for (int axis = 0; axis < 3; axis++) {
      long long part = ref_shift(stokes[axis], REF_STOKES_DROP);
      power[axis] += part * part;
    }
  }
}

static void ref_start_measure(ref_slot_t *now) {
  if (now->start_pick) {
    long long stokes[3] = {0, 0, 0};
    int measured = now->t2_valid && now->t2_clean;
    for (int parity = 0; parity < 2; parity++) {
      long long word = measured ? ref_start_power(now, parity) : 0;
      long long sum = ref_start_pick_last ? ref_start_sum[parity] + word : word;
      ref_start_sum[parity] = sum > REF_START_LIMIT ? REF_START_LIMIT : sum;
    }
    if (measured) ref_stokes_power(now, stokes);
    for (int axis = 0; axis < 3; axis++) {
      long long sum = ref_start_pick_last ? ref_stokes_sum[axis] + stokes[axis] : stokes[axis];
      ref_stokes_sum[axis] = sum > REF_START_LIMIT ? REF_START_LIMIT : sum;
    }
  }
  ref_start_pick_last = now->start_pick;
  now->start_odd_more = ref_start_sum[1] > ref_start_sum[0];
  now->start_axis = ref_stokes_sum[2] < ref_stokes_sum[0] && ref_stokes_sum[2] < ref_stokes_sum[1] ? 2
                     : ref_stokes_sum[1] < ref_stokes_sum[0] ? 1 : 0;
}

static long long ref_start_scaled(long long value) {
  long long product = value * REF_START_SCALE;
  return ref_clamp(product, -(2047LL << REF_FRACTION), (2048LL << REF_FRACTION) - 1);
}

/* The start set from the shadow as it stood a cycle back: with the shift every tap takes the
 * next one and the last tap of every row clears, and the axis turns the two rows into each
 * other with a weight of 1/sqrt(2). */
static void ref_move_shadow(int shift, int axis) {
  for (int row = 0; row < REF_NPOL * REF_NPOL; row++) {
    int out_pol = row / REF_NPOL;
    int other_row = (REF_NPOL - 1 - out_pol) * REF_NPOL + row % REF_NPOL;
    for (int tap = 0; tap < REF_NTAP; tap++) {
      int index = row * REF_NTAP + tap;
      int source = shift ? (tap + 1 < REF_NTAP ? tap + 1 : -1) : tap;
      long long a_re = source < 0 ? 0 : ref_shadow_last_re[row * REF_NTAP + source];
      long long a_im = source < 0 ? 0 : ref_shadow_last_im[row * REF_NTAP + source];
      long long b_re = source < 0 ? 0 : ref_shadow_last_re[other_row * REF_NTAP + source];
      long long b_im = source < 0 ? 0 : ref_shadow_last_im[other_row * REF_NTAP + source];
      if (axis == 1) {
        ref_acc_re[index] = ref_start_scaled(out_pol ? a_re - b_re : a_re + b_re);
        ref_acc_im[index] = ref_start_scaled(out_pol ? a_im - b_im : a_im + b_im);
      } else if (axis == 2) {
        ref_acc_re[index] = ref_start_scaled(a_re + b_im);
        ref_acc_im[index] = ref_start_scaled(a_im - b_re);
      } else {
        ref_acc_re[index] = a_re * (1LL << REF_FRACTION);
        ref_acc_im[index] = a_im * (1LL << REF_FRACTION);
      }
    }
  }
}

void adapt_ref_reset(int p) {
  const double pi = 3.14159265358979323846;
  ref_p = p;
  ref_nblock = p / REF_BLOCK;
  ref_cycle = 0;
  memset(ref_mirror_row, 0, sizeof ref_mirror_row);
  ref_mirror_row[0][REF_CENTRE][0] = 1024;
  ref_mirror_row_index = ref_mirror_index = ref_mirror_next_index = 0;
  memset(&ref_in, 0, sizeof ref_in);
  memset(ref_ring, 0, sizeof ref_ring);
  memset(ref_from_update, 0, sizeof ref_from_update);
  ref_active.adapt_enable = ref_cfg_reset[0];
  ref_active.mode_16qam = ref_cfg_reset[1];
  for (int mode = 0; mode < 4; mode++) ref_active.mu[mode] = ref_cfg_reset[2 + mode];
  ref_active.leak_shift = ref_cfg_reset[6];
  ref_active.cog_shift = ref_cfg_reset[7];
  ref_active.force_mode = ref_cfg_reset[8];
  ref_active.force = ref_cfg_reset[9];
  ref_active.mu_cma_track = ref_cfg_reset[10];
  ref_active.rate_shift = ref_cfg_reset[11];
  ref_active.rate_leak = ref_cfg_reset[12];
  ref_cma_words = 0;
  memset(ref_rate_re, 0, sizeof ref_rate_re);
  memset(ref_rate_im, 0, sizeof ref_rate_im);
  memset(ref_rate_before_re, 0, sizeof ref_rate_before_re);
  memset(ref_rate_before_im, 0, sizeof ref_rate_before_im);
  ref_rate_cleared_before = 0;
  memset(ref_mode_history, 0, sizeof ref_mode_history);
  ref_rate_restart = 0;
  memset(ref_shadow_re, 0, sizeof ref_shadow_re);
  memset(ref_shadow_im, 0, sizeof ref_shadow_im);
  ref_shadow_re[REF_CENTRE] = 1024;
  ref_shadow_re[3 * REF_NTAP + REF_CENTRE] = 1024;
  memcpy(ref_shadow_last_re, ref_shadow_re, sizeof ref_shadow_re);
  memcpy(ref_shadow_last_im, ref_shadow_im, sizeof ref_shadow_im);
  ref_load_shadow();
  ref_rdata_re = ref_rdata_im = 0;
  ref_load_out = ref_reinit_out = ref_sat_out = 0;
  ref_cog = 0;
  ref_centre[0] = ref_centre[1] = 0;
  ref_empty_window();
  ref_hold_off = 0;
  ref_same_pol_last = 0;
  ref_frame_request = 0;
  ref_decision_at = -1;
  ref_start_sum[0] = ref_start_sum[1] = 0;
  memset(ref_stokes_sum, 0, sizeof ref_stokes_sum);
  memset(ref_axis_moves, 0, sizeof ref_axis_moves);
  ref_start_stays = 0;
  ref_start_pick_last = 0;
  ref_prbs15(0x4E37, 128, ref_train[0]);
  ref_prbs15(0x2A5A, 128, ref_train[1]);
  ref_prbs15(0x1D0F, 252, ref_pilot[0]);
  ref_prbs15(0x6B3C, 252, ref_pilot[1]);
  for (int e = 0; e < 256; e++) {
    ref_cos[e] = (int)floor(2048.0 * cos(pi * e / 512.0) + 0.5);
    ref_sin[e] = (int)floor(2048.0 * sin(pi * e / 512.0) + 0.5);
  }
}

/* PER-CLOCK INPUTS */
void adapt_ref_t2(int pol, int index, int re, int im) {
  ref_in.t2_re[pol][index] = re;
  ref_in.t2_im[pol][index] = im;
}

void adapt_ref_symbol(int pol, int lane, int re, int im) {
  ref_in.sym_re[pol][lane] = re;
  ref_in.sym_im[pol][lane] = im;
}

void adapt_ref_block_phase(int pol, int block, int phase) { ref_in.cpr_phase[pol][block] = phase; }

void adapt_ref_sideband(int t2_valid, int t2_clean, int t2_commit, int sym_valid, int sym_clean,
                        int sym_commit, int sym_pos_valid, int sym_pos) {
  ref_in.t2_valid = t2_valid;
  ref_in.t2_clean = t2_clean;
  ref_in.t2_commit = t2_commit;
  ref_in.sym_valid = sym_valid;
  ref_in.sym_clean = sym_clean;
  ref_in.sym_commit = sym_commit;
  ref_in.sym_pos_valid = sym_pos_valid;
  ref_in.sym_pos = sym_pos;
}

void adapt_ref_side(int foe_phase, int foe_inc, int cpr_valid, int same_pol, int align_x,
                    int align_y, int ref_map) {
  ref_in.foe_phase = (unsigned)foe_phase & 0xFFFFFF;
  ref_in.foe_inc = foe_inc;
  ref_in.cpr_valid = cpr_valid;
  ref_in.same_pol = same_pol;
  ref_in.align[0] = align_x;
  ref_in.align[1] = align_y;
  ref_in.ref_map = ref_map;
}

void adapt_ref_config(int adapt_enable, int mode_16qam, int mu_cma, int mu_rde, int mu_pilot,
                      int mu_dd, int leak_shift, int cog_shift, int force_mode, int forced,
                      int mu_cma_track, int rate_shift, int rate_leak) {
  ref_in.cfg.adapt_enable = adapt_enable;
  ref_in.cfg.mode_16qam = mode_16qam;
  ref_in.cfg.mu[0] = mu_cma;
  ref_in.cfg.mu[1] = mu_rde;
  ref_in.cfg.mu[2] = mu_pilot;
  ref_in.cfg.mu[3] = mu_dd;
  ref_in.cfg.leak_shift = leak_shift;
  ref_in.cfg.cog_shift = cog_shift;
  ref_in.cfg.force_mode = force_mode;
  ref_in.cfg.force = forced;
  ref_in.cfg.mu_cma_track = mu_cma_track;
  ref_in.cfg.rate_shift = rate_shift;
  ref_in.cfg.rate_leak = rate_leak;
}

void adapt_ref_start(int start_pick, int start_load) {
  ref_in.start_pick = start_pick;
  ref_in.start_load = start_load;
}

void adapt_ref_sequencer(int freeze, int reacquire, int adapt_run, int adapt_mode) {
  ref_in.freeze = freeze;
  ref_in.reacquire = reacquire;
  ref_in.adapt_run = adapt_run;
  ref_in.adapt_mode = adapt_mode;
}

/* ERRORS */
static int ref_clamp_align(int value) {
  /* three-bit two's complement, clamped as kd_mimo does */
  value &= 7;
  if (value >= 4) value -= 8;
  return value < -2 ? -2 : value > 2 ? 2 : value;
}

/* turn y back by table angle k, as kd_foe turns its symbols */
static void ref_turn_back(int a, int b, int k, int *z_re, int *z_im) {
  int q = (k >> 8) & 3, e = k & 255;
  long long c = ref_cos[e], s = ref_sin[e];
  long long r = a * c + b * s, i = b * c - a * s, x_re, x_im;
  switch (q) {
    case 0: x_re = r; x_im = i; break;
    case 1: x_re = i; x_im = -r; break;
    case 2: x_re = -r; x_im = -i; break;
    default: x_re = -i; x_im = r; break;
  }
  *z_re = (int)ref_clamp(ref_floor_div(x_re + 1024, 2048), -2048, 2047);
  *z_im = (int)ref_clamp(ref_floor_div(x_im + 1024, 2048), -2048, 2047);
}

static int ref_slice(int v, int mode_16qam) {
  if (!mode_16qam) return v >= 0 ? 2 : -2;
  return v >= 512 ? 3 : v >= 0 ? 1 : v >= -512 ? -1 : -3;
}

/* decision (alpha, beta) in units of 256 in the carrier frame, back to the frame of y */
static void ref_decision_error(int alpha, int beta, int k, int a, int b, int *e_re, int *e_im) {
  int q = (k >> 8) & 3, e = k & 255;
  long long c = ref_cos[e], s = ref_sin[e], ar, br, x_re, x_im;
  switch (q) {
    case 0: ar = alpha; br = beta; break;
    case 1: ar = -beta; br = alpha; break;
    case 2: ar = -alpha; br = -beta; break;
    default: ar = beta; br = -alpha; break;
  }
  x_re = ar * c - br * s;
  x_im = ar * s + br * c;
  *e_re = (int)ref_clamp(ref_floor_div(x_re + 4, 8) - a, -2047, 2047);
  *e_im = (int)ref_clamp(ref_floor_div(x_im + 4, 8) - b, -2047, 2047);
}

static int ref_radius(int mode, int mode_16qam, long long m) {
  if (!mode_16qam) return 524288;
  if (mode == MODE_CMA) return 865075;
  return m < 393216 ? 131072 : m < 917504 ? 655360 : 1179648;
}

/* known symbol of output r at superframe position s, 0 when the position is data */
static int ref_known(int pol, int s, int *c0, int *c1) {
  if (s < 256) {
    *c0 = ref_train[pol][s % 128][0];
    *c1 = ref_train[pol][s % 128][1];
    return 1;
  }
  if (s % 64 == 0) {
    *c0 = ref_pilot[pol][s / 64 - 4][0];
    *c1 = ref_pilot[pol][s / 64 - 4][1];
    return 1;
  }
  return 0;
}

/* Errors of the block of word L for output r */
static void ref_block_errors(long long word, int r, int eps_re[REF_BLOCK], int eps_im[REF_BLOCK]) {
  ref_slot_t *at_input = ref_slot(word);
  ref_slot_t *fate = ref_slot(word + REF_AT_FATE);
  ref_slot_t *nco = ref_slot(word + REF_AT_NCO);
  ref_slot_t *phase = ref_slot(word + REF_AT_BLOCK_PHASE);
  int b = at_input->block;
  int mode = at_input->mode;
  int qam = at_input->mode_16qam;
  int k[REF_BLOCK], z_re[REF_BLOCK], z_im[REF_BLOCK];
  int known[REF_BLOCK], sr[REF_BLOCK], si[REF_BLOCK];
  long long sum_u = 0, sum_v = 0;
  int qp;

  for (int l = 0; l < REF_BLOCK; l++) {
    int lane = REF_BLOCK * b + l;
    int a = fate->sym_re[r][lane], bb = fate->sym_im[r][lane];
    if (mode == MODE_CMA || mode == MODE_RDE) {
      long long m = (long long)a * a + (long long)bb * bb;
      long long g1 = ref_clamp(ref_shift(ref_radius(mode, qam, m) - m, 10), -2047, 2047);
      eps_re[l] = (int)ref_clamp(ref_floor_div(a * g1 + 256, 512), -2047, 2047);
      eps_im[l] = (int)ref_clamp(ref_floor_div(bb * g1 + 256, 512), -2047, 2047);
      continue;
    }
    {
      unsigned lane_phase = (nco->foe_phase + (unsigned)lane * (unsigned)nco->foe_inc + 8192u) &
                            0xFFFFFFu;
      int i10 = (int)(lane_phase >> 14);
      k[l] = (i10 + phase->cpr_phase[r][b]) & 1023;
    }
    ref_turn_back(a, bb, k[l], &z_re[l], &z_im[l]);
  }
  if (mode == MODE_CMA || mode == MODE_RDE) return;

  if (mode == MODE_DD) {
    for (int l = 0; l < REF_BLOCK; l++) {
      int lane = REF_BLOCK * b + l;
      ref_decision_error(ref_slice(z_re[l], qam), ref_slice(z_im[l], qam), k[l],
                         fate->sym_re[r][lane], fate->sym_im[r][lane], &eps_re[l], &eps_im[l]);
    }
    return;
  }

  /* pilot: known symbols of this output, then the quarter turn from their sums, and decisions
   * for the rest */
  {
    int swap = (fate->ref_map >> 1) & 1, conj = fate->ref_map & 1;
    int source = r ^ swap;
    for (int l = 0; l < REF_BLOCK; l++) {
      int s = (fate->sym_pos + REF_BLOCK * b + l) % 16384, c0, c1;
      known[l] = fate->sym_pos_valid && ref_known(source, s, &c0, &c1);
      if (!known[l]) continue;
      sr[l] = 1 - 2 * c0;
      si[l] = (1 - 2 * c1) * (conj ? -1 : 1);
      if (sr[l] > 0 && si[l] > 0) {
        sum_u += z_im[l];
        sum_v += z_re[l];
      } else if (sr[l] > 0) {
        sum_u += z_re[l];
        sum_v += -z_im[l];
      } else if (si[l] > 0) {
        sum_u += -z_re[l];
        sum_v += z_im[l];
      } else {
        sum_u += -z_im[l];
        sum_v += -z_re[l];
      }
    }
  }
  qp = sum_u >= 0 ? (sum_v >= 0 ? 0 : 1) : (sum_v < 0 ? 2 : 3);
  for (int l = 0; l < REF_BLOCK; l++) {
    int lane = REF_BLOCK * b + l;
    int level = qam ? 3 : 2, alpha, beta, turned;
    if (!known[l]) {
      ref_decision_error(ref_slice(z_re[l], qam), ref_slice(z_im[l], qam), k[l],
                         fate->sym_re[r][lane], fate->sym_im[r][lane], &eps_re[l], &eps_im[l]);
      continue;
    }
    alpha = level * sr[l];
    beta = level * si[l];
    for (int turn = 0; turn < qp; turn++) {
      turned = alpha;
      alpha = -beta;
      beta = turned;
    }
    ref_decision_error(alpha, beta, k[l], fate->sym_re[r][lane], fate->sym_im[r][lane],
                       &eps_re[l], &eps_im[l]);
  }
}

/* T/2 sample of input c at index i of word L, negative indices from word L - 1 */
static void ref_sample(long long word, int c, int i, int *re, int *im) {
  ref_slot_t *slot = ref_slot(i < 0 ? word - 1 : word);
  if (i < 0) i += 2 * ref_p;
  *re = slot->t2_re[c][i];
  *im = slot->t2_im[c][i];
}

static void ref_gradient(long long word, long long grad_re[REF_TAPS], long long grad_im[REF_TAPS]) {
  int b = ref_slot(word)->block;
  ref_slot_t *align = ref_slot(word + REF_AT_ALIGN);
  memset(grad_re, 0, sizeof(long long) * REF_TAPS);
  memset(grad_im, 0, sizeof(long long) * REF_TAPS);
  for (int r = 0; r < REF_NPOL; r++) {
    int eps_re[REF_BLOCK], eps_im[REF_BLOCK];
    int d = ref_clamp_align(align->align[r]);
    ref_block_errors(word, r, eps_re, eps_im);
    for (int c = 0; c < REF_NPOL; c++) {
      for (int t = 0; t < REF_NTAP; t++) {
        long long sum_re = 0, sum_im = 0;
        for (int l = 0; l < REF_BLOCK; l++) {
          int ur, ui;
          ref_sample(word, c, 32 * b + 2 * l - 3 - 2 * d - t, &ur, &ui);
          sum_re += (long long)eps_re[l] * ur + (long long)eps_im[l] * ui;
          sum_im += (long long)eps_im[l] * ur - (long long)eps_re[l] * ui;
        }
        grad_re[ref_index(r, c, t)] = sum_re;
        grad_im[ref_index(r, c, t)] = sum_im;
      }
    }
  }
}

/* ENERGY CENTRE OF THE SET IN USE */
static void ref_measure(ref_slot_t *slot) {
  slot->d_x = slot->e_x = 0;
  for (int t = 0; t < REF_NTAP; t++) {
    for (int r = 0; r < REF_NPOL; r++) {
      long long energy = 0;
      for (int c = 0; c < REF_NPOL; c++) {
        long long re = ref_tap_re(ref_index(r, c, t)), im = ref_tap_im(ref_index(r, c, t));
        energy += re * re + im * im;
      }
      slot->row_energy[r][t] = energy;
    }
    slot->d_x += (t - REF_CENTRE) * slot->row_energy[0][t];
    slot->e_x += slot->row_energy[0][t];
  }
}

/* residual of one row against its centre, and the centre after the set */
static long long ref_row_residual(const ref_slot_t *slot, int r, int *centre_next) {
  long long residual = 0, energy = 0;
  int centre = slot->centre_used[r];
  for (int t = 0; t < REF_NTAP; t++) {
    residual += (t - REF_CENTRE - centre) * slot->row_energy[r][t];
    energy += slot->row_energy[r][t];
  }
  *centre_next = centre;
  if (2 * residual > energy && centre < REF_CENTRE_LIMIT) *centre_next = centre + 1;
  if (2 * residual < -energy && centre > -REF_CENTRE_LIMIT) *centre_next = centre - 1;
  return residual;
}

static int ref_mirror_centre(long long dx, long long ex) {
  if (ex == 0) return 0;
  if (dx < -5 * ex) return -6;
  if (dx < -3 * ex) return -4;
  if (dx < -ex) return -2;
  if (dx < ex) return 0;
  if (dx < 3 * ex) return 2;
  if (dx < 5 * ex) return 4;
  return 6;
}

/* CLOCK EDGE */
void adapt_ref_clock(int tap_write, int tap_addr, int tap_re, int tap_im, int tap_load) {
  long long c = ref_cycle;
  ref_slot_t *now = ref_slot(c);
  ref_cfg_t cfg;
  int update = 0, reinit = 0, request, load, move, sat = 0, cma_word = 0, mode_now, rate_clear;
  int enable_before = ref_active.adapt_enable;
  long long grad_re[REF_TAPS], grad_im[REF_TAPS];
  int taps_re[REF_TAPS], taps_im[REF_TAPS];

  *now = ref_in;
  now->canceled = 0;
  now->run = 0;
  now->block = (int)(c % ref_nblock);

  /* active configuration, loaded with the commit marker on the MIMO output */
  cfg = now->sym_commit ? now->cfg : ref_active;
  now->cfg = cfg;
  ref_active = cfg;

  /* fate of the word of L = c - 9 */
  mode_now = cfg.force ? cfg.force_mode : now->adapt_mode;
  if (c >= REF_AT_FATE) {
    ref_slot_t *word = ref_slot(c - REF_AT_FATE);
    int mode = mode_now;
    word->mode = mode;
    word->rate = mode == MODE_PILOT || mode == MODE_DD ? cfg.rate_shift : 0;
    word->rate_leak = cfg.rate_leak;
    if (mode == MODE_CMA) {
      int shift = cfg.mu[MODE_CMA] + REF_CMA_RATE_OFFSET;
      word->rate = ref_cma_words >= REF_CMA_GEAR || shift > 15 ? 0 : shift;
      word->rate_leak = REF_CMA_RATE_LEAK;
    }
    word->mode_16qam = cfg.mode_16qam;
    word->mu = cfg.mu[mode];
    if (mode == MODE_CMA && ref_cma_words >= REF_CMA_GEAR) word->mu = cfg.mu_cma_track;
    word->leak = cfg.leak_shift;
    word->run = now->sym_valid && now->sym_clean && cfg.adapt_enable && now->adapt_run &&
                !now->freeze && (mode != MODE_PILOT || now->sym_pos_valid);
    cma_word = word->run && mode == MODE_CMA;
    if (cma_word && ref_cma_words >= REF_CMA_GEAR) ref_geared_words++;
    word->canceled = 0;
  }

  /* a reacquire cancels every word with L + 9 in c - 33 .. c */
  if (now->reacquire) {
    for (long long word = c - REF_AT_FATE - REF_CANCEL_SPAN; word <= c - REF_AT_FATE; word++) {
      if (word >= 0 && ref_slot(word)->run && !ref_slot(word)->canceled) {
        ref_slot(word)->canceled = 1;
        ref_cancelled_words++;
      }
    }
  }

  /* start measure of the word of this cycle */
  ref_start_measure(now);

  /* set in use and its measure */
  for (int index = 0; index < REF_TAPS; index++) {
    taps_re[index] = ref_tap_re(index);
    taps_im[index] = ref_tap_im(index);
  }
  ref_measure(now);

  /* mirror source: the X row taken at the start of a cycle, filtered with the kernel index of the
   * cycle before, is in use from KD_BX_MIRROR_LATENCY clocks later */
  if (c % KD_BX_MIRROR_CYCLE == 0) {
    int angle;
    for (int entry = 0; entry < REF_NPOL; entry++)
      for (int t = 0; t < REF_NTAP; t++) {
        ref_mirror_snapshot[entry][t][0] = taps_re[ref_index(0, entry, t)];
        ref_mirror_snapshot[entry][t][1] = taps_im[ref_index(0, entry, t)];
      }
    ref_mirror_index = ref_mirror_next_index;
    ref_mirror_next_index = kd_bx_mirror_estimate(ref_mirror_snapshot, &angle);
  }
  if (c % KD_BX_MIRROR_CYCLE == KD_BX_MIRROR_LATENCY) {
    kd_bx_mirror_filter(ref_mirror_snapshot, ref_mirror_index, ref_mirror_row);
    ref_mirror_row_index = ref_mirror_index;
  }

  /* read port */
  if (tap_addr < REF_TAPS) {
    ref_rdata_re = taps_re[tap_addr];
    ref_rdata_im = taps_im[tap_addr];
  } else {
    ref_rdata_re = 0;
    ref_rdata_im = 0;
  }

  /* update of the word of L = c - 43 */
  if (c >= REF_AT_UPDATE) {
    long long word = c - REF_AT_UPDATE;
    ref_slot_t *slot = ref_slot(word);
    int phase_ok = 1;
    if (slot->mode == MODE_PILOT || slot->mode == MODE_DD) {
      phase_ok = (ref_slot(word + REF_AT_BLOCK_PHASE)->cpr_valid >> slot->block) & 1;
    }
    if (slot->run && !slot->canceled && phase_ok) {
      update = 1;
      ref_gradient(word, grad_re, grad_im);
    }
  }

  /* singularity request of this cycle */
  request = ref_frame_request || ref_decision_at == c;
  if (ref_frame_request) ref_frame_requests++;
  if (ref_decision_at == c) ref_measure_requests++;
  load = tap_load || now->reacquire;
  move = now->start_load && enable_before && !(now->adapt_run && !now->freeze) && c >= REF_START_LAG &&
         (ref_slot(c - REF_START_LAG)->start_odd_more || ref_slot(c - REF_START_LAG)->start_axis != 0);
  if (now->start_load && enable_before && !(now->adapt_run && !now->freeze) && !move) ref_start_stays++;
  reinit = request && cfg.adapt_enable && now->adapt_run && !now->freeze && !load && !move &&
           ref_hold_off == 0;
  if (request) {
    printf("model: reinit request in cycle %lld from %s, %s\n", c,
           ref_frame_request ? "the frame report" : "the output measure",
           reinit ? "taken" : load || move ? "dropped by a load, reacquire or start move"
           : ref_hold_off ? "dropped in the hold-off" : "dropped, adaptation held");
  }

  /* accumulators, by priority */
  if (load) {
    ref_load_shadow();
    update = 0;
  } else if (move) {
    ref_move_shadow(ref_slot(c - REF_START_LAG)->start_odd_more, ref_slot(c - REF_START_LAG)->start_axis);
    ref_start_moves++;
    ref_axis_moves[ref_slot(c - REF_START_LAG)->start_axis]++;
    update = 0;
  } else {
    if (update) {
      ref_slot_t *slot = ref_slot(c - REF_AT_UPDATE);
      long long low = -(2047LL << REF_FRACTION);
      long long high = (2047LL << REF_FRACTION) + (1LL << REF_FRACTION) - 1;
      int rows = reinit ? REF_NPOL * REF_NTAP : REF_TAPS;
      for (int index = 0; index < rows; index++) {
        long long next_re = ref_acc_re[index] - ref_shift(ref_acc_re[index], slot->leak) +
                            ref_shift(grad_re[index], slot->mu);
        long long next_im = ref_acc_im[index] - ref_shift(ref_acc_im[index], slot->leak) +
                            ref_shift(grad_im[index], slot->mu);
        if (slot->rate && !ref_rate_cleared_before) {
          next_re += ref_shift(ref_rate_before_re[index], REF_RATE_FRACTION);
          next_im += ref_shift(ref_rate_before_im[index], REF_RATE_FRACTION);
        }
        if (next_re < low || next_re > high || next_im < low || next_im > high) {
          if (!sat) {
            ref_clamp_index = index;
            ref_clamp_value = next_re < low || next_re > high ? next_re : next_im;
          }
          sat = 1;
        }
        ref_acc_re[index] = ref_clamp(next_re, low, high);
        ref_acc_im[index] = ref_clamp(next_im, low, high);
      }
      ref_update_count++;
      if (sat) ref_clamped_updates++;
    }
    if (reinit) {
      ref_slot_t *measure = ref_slot(c - REF_MIRROR_MEASURE);
      int n = c >= REF_MIRROR_MEASURE ? ref_mirror_centre(measure->d_x, measure->e_x) : 0;
      for (int t = 0; t < REF_NTAP; t++) {
        int m = 14 + 2 * n - t;
        int yy = ref_index(1, 1, t), yx = ref_index(1, 0, t);
        long long yy_re = 0, yy_im = 0, yx_re = 0, yx_im = 0;
        if (m >= 0 && m < REF_NTAP) {
          yy_re = ref_mirror_row[0][m][0];
          yy_im = -ref_mirror_row[0][m][1];
          yx_re = -ref_mirror_row[1][m][0];
          yx_im = ref_mirror_row[1][m][1];
        }
        ref_acc_re[yy] = yy_re * (1LL << REF_FRACTION);
        ref_acc_im[yy] = yy_im * (1LL << REF_FRACTION);
        ref_acc_re[yx] = yx_re * (1LL << REF_FRACTION);
        ref_acc_im[yx] = yx_im * (1LL << REF_FRACTION);
      }
      ref_reinit_count++;
      if (ref_mirror_row_index != 0) ref_mirror_kernels++;
    }
  }

  /* tap rates: the rate of this cycle is what the update of the next cycle adds */
  memcpy(ref_rate_before_re, ref_rate_re, sizeof ref_rate_re);
  memcpy(ref_rate_before_im, ref_rate_im, sizeof ref_rate_im);
  rate_clear = load || move || reinit || ref_rate_restart;
  if (rate_clear) {
    int moving = 0;
    for (int index = 0; index < REF_TAPS; index++) moving |= ref_rate_re[index] != 0 || ref_rate_im[index] != 0;
    ref_rate_clears += moving;
    ref_rate_restarts += moving && ref_rate_restart && !load && !move && !reinit;
    memset(ref_rate_re, 0, sizeof ref_rate_re);
    memset(ref_rate_im, 0, sizeof ref_rate_im);
  } else if (update && ref_slot(c - REF_AT_UPDATE)->rate) {
    int shift = ref_slot(c - REF_AT_UPDATE)->rate;
    int leak = ref_slot(c - REF_AT_UPDATE)->rate_leak;
    int clamped = 0;
    for (int index = 0; index < REF_TAPS; index++) {
      long long next_re = ref_rate_re[index] - ref_shift(ref_rate_re[index], leak) +
                          ref_shift(grad_re[index] * (1LL << REF_RATE_FRACTION), shift);
      long long next_im = ref_rate_im[index] - ref_shift(ref_rate_im[index], leak) +
                          ref_shift(grad_im[index] * (1LL << REF_RATE_FRACTION), shift);
      ref_rate_re[index] = ref_clamp(next_re, -REF_RATE_LIMIT, REF_RATE_LIMIT);
      ref_rate_im[index] = ref_clamp(next_im, -REF_RATE_LIMIT, REF_RATE_LIMIT);
      clamped |= ref_rate_re[index] != next_re || ref_rate_im[index] != next_im;
    }
    ref_rate_updates++;
    ref_rate_clamps += clamped;
  }
  ref_rate_cleared_before = rate_clear;
  ref_mode_history[c % REF_RING] = mode_now;
  ref_rate_restart = ref_mode_at(c - REF_RESTART_LAG) == MODE_CMA &&
                     ref_mode_at(c - REF_RESTART_LAG + 1) != MODE_CMA;

  /* centre of gravity from the set of c - 5, against the row centres read in c - 3 */
  if (c >= REF_CENTRE_READ) {
    for (int r = 0; r < REF_NPOL; r++) ref_slot(c - REF_CENTRE_READ)->centre_used[r] = ref_centre[r];
  }
  if (c >= REF_COG_READY) {
    ref_slot_t *measured = ref_slot(c - REF_COG_READY);
    long long residual = 0;
    for (int r = 0; r < REF_NPOL; r++) {
      int before = ref_centre[r];
      residual += ref_row_residual(measured, r, &ref_centre[r]);
      if (ref_centre[r] != measured->centre_used[r] && ref_centre[r] != before) ref_centre_steps++;
    }
    if (now->reacquire) {
      ref_cog = 0;
    } else if (ref_from_update[(c - REF_COG_READY) % REF_RING]) {
      long long sum = ref_cog + ref_shift(residual, cfg.cog_shift);
      ref_cog_term = residual;
      ref_cog = ref_clamp(sum, -(1LL << 23), (1LL << 23) - 1);
      if (ref_cog != sum) ref_cog_clamps++;
    }
  } else if (now->reacquire) {
    ref_cog = 0;
  }

  /* output measure of the word on mimo_adapt_data */
  if (reinit || now->reacquire) {
    ref_empty_window();
    ref_decision_at = -1;
  } else if (now->sym_valid && now->sym_clean && !now->freeze && ref_hold_off == 0) {
    int b = (int)((c - REF_AT_FATE) % ref_nblock);
    for (int l = 0; l < REF_BLOCK; l++) {
      int lane = REF_BLOCK * b + l;
      long long xr = ref_shift(now->sym_re[0][lane], 4), xi = ref_shift(now->sym_im[0][lane], 4);
      long long yr = ref_shift(now->sym_re[1][lane], 4), yi = ref_shift(now->sym_im[1][lane], 4);
      ref_corr_re += xr * yr + xi * yi;
      ref_corr_im += xi * yr - xr * yi;
      ref_energy_x += xr * xr + xi * xi;
      ref_energy_y += yr * yr + yi * yi;
    }
    if (++ref_window_count == REF_WINDOW_WORDS) {
      long long cr = ref_shift(ref_corr_re, 9), ci = ref_shift(ref_corr_im, 9);
      long long ex = ref_energy_x >> 9, ey = ref_energy_y >> 9;
      ref_windows++;
      if (2 * (cr * cr + ci * ci) >= ex * ey && ex >= 256 && ey >= 256) {
        ref_decision_at = c + REF_DECISION_DELAY;
        ref_singular_windows++;
      }
      ref_empty_window();
    }
  }

  /* CMA words since the last load, reacquire or reinit */
  if (load || move || reinit) ref_cma_words = 0;
  else if (cma_word && ref_cma_words < REF_CMA_GEAR) ref_cma_words++;

  /* hold-off and the frame edge */
  ref_hold_off = reinit ? REF_HOLD_OFF : now->reacquire ? 0 : ref_hold_off > 0 ? ref_hold_off - 1 : 0;
  ref_frame_request = !now->reacquire && now->same_pol && !ref_same_pol_last;
  ref_same_pol_last = now->reacquire ? 0 : now->same_pol;

  /* shadow write after the load has copied it */
  memcpy(ref_shadow_last_re, ref_shadow_re, sizeof ref_shadow_re);
  memcpy(ref_shadow_last_im, ref_shadow_im, sizeof ref_shadow_im);
  if (tap_write && tap_addr < REF_TAPS) {
    ref_shadow_re[tap_addr] = tap_re;
    ref_shadow_im[tap_addr] = tap_im;
  }

  ref_load_out = load || move || update || reinit;
  ref_reinit_out = reinit;
  ref_sat_out = sat;
  ref_from_update[(c + 1) % REF_RING] = update;
  ref_cycle++;
}

/* OUTPUTS AFTER THE EDGE */
int adapt_ref_tap_re(int index) { return ref_tap_re(index); }
int adapt_ref_tap_im(int index) { return ref_tap_im(index); }
int adapt_ref_taps_load(void) { return ref_load_out; }
int adapt_ref_rdata_re(void) { return ref_rdata_re; }
int adapt_ref_rdata_im(void) { return ref_rdata_im; }
int adapt_ref_cog(void) { return (int)ref_shift(ref_cog, 9); }
int adapt_ref_reinit(void) { return ref_reinit_out; }
int adapt_ref_sat(void) { return ref_sat_out; }
int adapt_ref_cog_term(void) { return (int)ref_cog_term; }
int adapt_ref_clamp_index(void) { return ref_clamp_index; }
int adapt_ref_clamp_value(void) { return (int)ref_clamp_value; }

/* COUNTERS */
int adapt_ref_count(int which) {
  switch (which) {
    case 0: return ref_update_count;
    case 1: return ref_reinit_count;
    case 2: return ref_frame_requests;
    case 3: return ref_measure_requests;
    case 4: return ref_singular_windows;
    case 5: return ref_windows;
    case 6: return ref_clamped_updates;
    case 7: return ref_cancelled_words;
    case 8: return ref_centre_steps;
    case 10: return ref_geared_words;
    case 11: return ref_start_moves;
    case 12: return ref_rate_updates;
    case 13: return ref_rate_clears;
    case 14: return ref_rate_restarts;
    case 15: return ref_rate_clamps;
    case 16: return ref_mirror_kernels;
    case 17: return ref_axis_moves[0];
    case 18: return ref_axis_moves[1];
    case 19: return ref_axis_moves[2];
    case 20: return ref_start_stays;
    default: return ref_cog_clamps;
  }
}

#ifdef __cplusplus
}
#endif
