#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define REF_MAX_P 128
#define REF_NPOL 2
#define REF_NTAP 15
#define REF_TAPS 60
#define REF_MAX_BLOCK 8

typedef struct {
  int re;
  int im;
} ref_tap_t;

/* inputs of one clock */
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
  /* committed configuration */
  int adapt_enable, mode_16qam, mu[4], leak_shift, cog_shift, force_mode, force;
  /* sequencer */
  int freeze, reacquire, adapt_run, adapt_mode;
} ref_input_t;

static int ref_p = 16;
static ref_input_t ref_in;

/* TAP STORE */
static ref_tap_t ref_shadow[REF_TAPS];
static ref_tap_t ref_active[REF_TAPS];
static ref_tap_t ref_rdata;
static int ref_load_out;

/* OTHER OUTPUTS */
static int ref_cog;
static int ref_reinit;
static int ref_sat;

static void ref_spike(ref_tap_t *set) {
  memset(set, 0, sizeof(ref_tap_t) * REF_TAPS);
  set[REF_NTAP / 2].re = 1024;
  set[3 * REF_NTAP + REF_NTAP / 2].re = 1024;
}

void adapt_ref_reset(int p) {
  ref_p = p;
  memset(&ref_in, 0, sizeof ref_in);
  ref_spike(ref_shadow);
  ref_spike(ref_active);
  ref_rdata.re = 0;
  ref_rdata.im = 0;
  ref_load_out = 0;
  ref_cog = 0;
  ref_reinit = 0;
  ref_sat = 0;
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
                      int mu_dd, int leak_shift, int cog_shift, int force_mode, int force) {
  ref_in.adapt_enable = adapt_enable;
  ref_in.mode_16qam = mode_16qam;
  ref_in.mu[0] = mu_cma;
  ref_in.mu[1] = mu_rde;
  ref_in.mu[2] = mu_pilot;
  ref_in.mu[3] = mu_dd;
  ref_in.leak_shift = leak_shift;
  ref_in.cog_shift = cog_shift;
  ref_in.force_mode = force_mode;
  ref_in.force = force;
}

void adapt_ref_sequencer(int freeze, int reacquire, int adapt_run, int adapt_mode) {
  ref_in.freeze = freeze;
  ref_in.reacquire = reacquire;
  ref_in.adapt_run = adapt_run;
  ref_in.adapt_mode = adapt_mode;
}

/* CLOCK EDGE */
void adapt_ref_clock(int tap_write, int tap_addr, int tap_re, int tap_im, int tap_load) {
  ref_tap_t shadow_before[REF_TAPS];

  /* read returns the set in use before this edge */
  if (tap_addr < REF_TAPS) {
    ref_rdata = ref_active[tap_addr];
  } else {
    ref_rdata.re = 0;
    ref_rdata.im = 0;
  }

  memcpy(shadow_before, ref_shadow, sizeof ref_shadow);
  if (tap_write && tap_addr < REF_TAPS) {
    ref_shadow[tap_addr].re = tap_re;
    ref_shadow[tap_addr].im = tap_im;
  }
  if (tap_load) memcpy(ref_active, shadow_before, sizeof ref_active);
  ref_load_out = tap_load;
}

/* OUTPUTS AFTER THE EDGE */
int adapt_ref_tap_re(int index) { return ref_active[index].re; }
int adapt_ref_tap_im(int index) { return ref_active[index].im; }
int adapt_ref_taps_load(void) { return ref_load_out; }
int adapt_ref_rdata_re(void) { return ref_rdata.re; }
int adapt_ref_rdata_im(void) { return ref_rdata.im; }
int adapt_ref_cog(void) { return ref_cog; }
int adapt_ref_reinit(void) { return ref_reinit; }
int adapt_ref_sat(void) { return ref_sat; }

#ifdef __cplusplus
}
#endif
