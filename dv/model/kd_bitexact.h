#ifndef KD_BITEXACT_H
#define KD_BITEXACT_H

#ifdef __cplusplus
extern "C" {
#endif

/* COMMON
 * Both halves may use these. Widths follow kd_pkg, every value is a plain int. */
#define KD_BX_MAX_P 128
#define KD_BX_NPOL 2

typedef struct {
  int valid;
  int clean;
  int tag;
  int commit;
  int pos_valid;
  int pos;
} kd_bx_sb_t;

typedef struct {
  int re;
  int im;
} kd_bx_cplx_t;

/* FRONT END (kd_ingest, kd_cdcomp, kd_timing) */
#define KD_BX_MAX_S (5 * KD_BX_MAX_P / 4)
#define KD_BX_MAX_N (2 * KD_BX_MAX_P)
#define KD_BX_NLANE 4

/* Sideband packed as in kd_sb_t: pos [13:0], pos_valid 14, commit 15, tag 16, clean 17, valid 18 */
int kd_bx_sb_pack(const kd_bx_sb_t *sb);
void kd_bx_sb_unpack(int bits, kd_bx_sb_t *sb);

/* kd_ingest configuration, fields sign-extended where the register is signed */
typedef struct {
  int deskew[KD_BX_NLANE];
  int iq_skew[KD_BX_NLANE];
  int dc_enable;
  int agc_enable;
  int iq_enable;
  int agc_target;
  int agc_shift;
  int los_threshold;
  int los_count;
} kd_bx_ingest_cfg_t;

typedef struct {
  int present;  /* a word entered since reset */
  int known;  /* the word before it entered since reset, so the data is defined */
  kd_bx_sb_t sb;  /* output sideband, clean rule applied */
  kd_bx_ingest_cfg_t cfg;
  int adc[KD_BX_NLANE][KD_BX_MAX_S];
  int low_power;
  int low_power_before;
  int clips;
  int los;
  int y[KD_BX_NLANE][KD_BX_MAX_S];  /* interpolator, quarter ADC LSB */
  int z[KD_BX_NLANE][KD_BX_MAX_S];  /* after DC removal */
  int w[KD_BX_NLANE][KD_BX_MAX_S];  /* after AGC */
  int q1[KD_BX_NPOL][KD_BX_MAX_S];
  kd_bx_cplx_t out[KD_BX_NPOL][KD_BX_MAX_S];
  int sat;
  long long dc_sum[KD_BX_NLANE];
  long long gain_error[KD_BX_NLANE];
  long long rho_sum[KD_BX_NPOL];
  long long qgain_sum[KD_BX_NPOL];
} kd_bx_ingest_word_t;

#define KD_BX_INGEST_RING 32

typedef struct {
  int p, s, log2p;
  long long cycle;  /* clocks since reset */
  kd_bx_ingest_cfg_t active;
  int prev_clean;
  int prev_low_power;
  int los;
  int los_count;
  long long acc_dc[KD_BX_NLANE];
  long long acc_gain[KD_BX_NLANE];
  long long acc_rho[KD_BX_NPOL];
  long long acc_qgain[KD_BX_NPOL];
  kd_bx_ingest_word_t ring[KD_BX_INGEST_RING];
} kd_bx_ingest_t;

typedef struct {
  kd_bx_sb_t sb;
  int known;  /* data, clips, low power and sat are defined */
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S];
  int los;
  int low_power;
  int clips;
  int sat;
} kd_bx_ingest_out_t;

extern const int kd_bx_skew_coef[65][5];

void kd_bx_ingest_reset(kd_bx_ingest_t *unit, int p);
/* One clock: adc[lane * S + i] with lanes XI, XQ, YI, YQ, the input sideband, the pending
 * configuration and the freeze bit of this clock. out is the word leaving in this clock. */
void kd_bx_ingest_step(kd_bx_ingest_t *unit, const int *adc, const kd_bx_sb_t *sb,
                       const kd_bx_ingest_cfg_t *pending, int freeze, kd_bx_ingest_out_t *out);
/* Estimator state for reports: dc, gain, rho, qgain accumulators */
long long kd_bx_ingest_state(const kd_bx_ingest_t *unit, int which, int index);

/* kd_cdcomp, with the blind scan not built: the CD in use is the committed value */
typedef struct {
  int present;
  int known;  /* the word before it entered since reset */
  kd_bx_sb_t sb;  /* clean rule applied, the same on both sidebands */
  int cd;
  kd_bx_cplx_t out[KD_BX_NPOL][KD_BX_MAX_S];
  kd_bx_cplx_t bins[KD_BX_NPOL][KD_BX_MAX_N];
  int sat_out;
  int sat_bins;
  int overflow;  /* an internal value left DATA_W bits, which the note rules out */
} kd_bx_cdcomp_word_t;

#define KD_BX_CDCOMP_RING 32

typedef struct {
  int p, s, n, log2n, nstage, data_w;
  long long cycle;
  int cd_active;
  int prev_clean;
  kd_bx_cplx_t prev[KD_BX_NPOL][KD_BX_MAX_S];
  int prev_present;
  int twiddle_cos[256];
  int twiddle_sin[256];
  int quarter_sine[257];
  kd_bx_cdcomp_word_t ring[KD_BX_CDCOMP_RING];
} kd_bx_cdcomp_t;

typedef struct {
  kd_bx_sb_t sb;
  int known;
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S];
  kd_bx_sb_t bins_sb;
  int bins_known;
  kd_bx_cplx_t bins[KD_BX_NPOL][KD_BX_MAX_N];
  int cd_in_use;
  int sat;
  int overflow;
} kd_bx_cdcomp_out_t;

/* 253767 for lambda 1550 nm and 240 MHz bins, from the formula of the note */
long long kd_bx_cd_phase_constant(void);
void kd_bx_cdcomp_reset(kd_bx_cdcomp_t *unit, int p);
/* One clock: data[pol][i] from kd_ingest, its sideband, and the pending CD value */
void kd_bx_cdcomp_step(kd_bx_cdcomp_t *unit, const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S],
                       const kd_bx_sb_t *sb, int cd_pending, kd_bx_cdcomp_out_t *out);

/* kd_timing */
#define KD_BX_MAX_T2 (2 * KD_BX_MAX_P)
#define KD_BX_TIMING_RING 64

typedef struct {
  int present;
  int known;
  kd_bx_sb_t sb;
  kd_bx_cplx_t resampled[KD_BX_NPOL][KD_BX_MAX_T2];
  int sat_resamp;
  int mu;
  kd_bx_cplx_t out[KD_BX_NPOL][KD_BX_MAX_T2];
  int sat_interp;
} kd_bx_timing_word_t;

typedef struct {
  int present;
  int clean;
  long long corr[4][2];  /* XX, XY, YX, YY block correlations, re and im */
  /* detector word of the window that ends with this block */
  int window_clean;
  int error;
  unsigned long long metric;
} kd_bx_timing_block_t;

typedef struct {
  int p, s, n, t2, lag, first, last, window, log2window, bias, pn;
  int taper;  /* partner is bin k - LAG less bin k - LAG + 1 */
  int coef[8][16];
  long long cycle;
  int enable, kp_shift, ki_shift;
  int prev_clean;
  int prev_present;
  kd_bx_cplx_t prev[KD_BX_NPOL][KD_BX_MAX_S];
  kd_bx_timing_word_t words[KD_BX_TIMING_RING];
  kd_bx_timing_block_t blocks[KD_BX_TIMING_RING];
  /* loop registers */
  long long mean_sum;
  int turns;
  int previous_error;
  long long acc, prop;
  int control_word;
  long long lock_filter;
  int lock_run;
  int locked;
  int tracking;  /* lock seen since the last restart or stop, so no turn is counted */
  int update_age[2];  /* an update taken one and two clocks ago */
  int update_err;
  long long smooth;
  int mu;
  int mu_history[KD_BX_TIMING_RING];
  int sat_events[KD_BX_TIMING_RING];  /* by the clock in which they show */
  int new_set_history[KD_BX_TIMING_RING];
} kd_bx_timing_t;

typedef struct {
  kd_bx_sb_t sb;
  int known;
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_T2];
  unsigned long long metric;
  int metric_valid;
  int clkctl;
  int locked;
  int sat;
  int mu;  /* fine phase of the word leaving, for reports */
} kd_bx_timing_out_t;

void kd_bx_timing_reset(kd_bx_timing_t *unit, int p);
int kd_bx_timing_bias(int p, int taper);
/* One clock: the cdcomp word and its sideband, the bins, their sideband and new-set flag, the
 * pending TIMING fields, freeze, timing_track, reacquire and the COG word */
void kd_bx_timing_step(kd_bx_timing_t *unit, const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_S],
                       const kd_bx_sb_t *sb, const kd_bx_cplx_t bins[KD_BX_NPOL][KD_BX_MAX_N],
                       const kd_bx_sb_t *bins_sb, int bins_new, const int pending[3],
                       int freeze, int track, int reacquire, int cog, kd_bx_timing_out_t *out);

/* FRONT DPI
 * Arrays as in tb_bx_*: one model instance per simulation. */
void bx_front_seed(int seed);
double bx_front_gauss(void);
int bx_front_uniform(int range);
void bx_ingest_reset(int p);
void bx_ingest_step(const int *adc, int sb_bits, const int *cfg, int freeze, int *data,
                    int *ctrl);
long long bx_ingest_state(int which, int index);
/* commits, frozen updates, dc, gain, rho and qgain clamps, LOS toggles, deskew and skew at the
 * range ends, estimator updates */
long long bx_ingest_cover(int item);
void bx_cdcomp_reset(int p);
/* data and out as [pol][sample][re, im], bins as [pol][bin][re, im]; ctrl holds the output
 * sideband, known, bins sideband, bins known, cd_in_use, sat, internal overflow */
void bx_cdcomp_step(const int *data, int sb_bits, int cd_pending, int *out, int *bins, int *ctrl);
void bx_timing_reset(int p);
/* data as [pol][sample][re, im], bins as [pol][bin][re, im], cfg = enable, KP, KI, seq =
 * freeze, timing_track, reacquire, bins new-set flag; ctrl holds the output sideband, known, metric (low and high
 * halves), metric_valid, clkctl, locked, sat, fine phase */
void bx_timing_step(const int *data, int sb_bits, const int *bins, int bins_sb_bits,
                    const int *cfg, const int *seq, int cog, int *out, int *ctrl);
/* turns, integrator, lock filter, lock run */
long long bx_timing_state(int which);
/* 1 when the BIAS formula of the note gives the value of its table */
int bx_timing_bias_check(void);
/* END OF FRONT END */

/* BACK END (kd_mimo, kd_foe, kd_cpr, kd_demap) */

/* Every step function takes the word on the unit's input ports in one clock and returns the
 * word on its output ports in the same clock, which entered DEPTH clocks earlier. A word that was
 * in the pipeline at reset comes back with reset_word set, a reset sideband and no data. */

#define KD_BX_MIMO_DEPTH 9
#define KD_BX_FOE_DEPTH 6
#define KD_BX_CPR_DEPTH 26
#define KD_BX_DEMAP_DEPTH 5
#define KD_BX_NTAP 15
#define KD_BX_MAX_BLOCK (KD_BX_MAX_P / 16)

/* kd_mimo */
typedef struct {
  kd_bx_cplx_t data[KD_BX_NPOL][2 * KD_BX_MAX_P];  /* T/2 samples, 10 bit */
  kd_bx_sb_t sb;
  kd_bx_cplx_t taps[KD_BX_NPOL][KD_BX_NPOL][KD_BX_NTAP];  /* [out][in][tap], Q1.10 */
  int taps_load;
  int align[KD_BX_NPOL];  /* 3-bit two's complement as driven */
  int pos;
  int pos_valid;
} kd_bx_mimo_in_t;

typedef struct {
  int reset_word;
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P];
  int data_known[KD_BX_NPOL][KD_BX_MAX_P];  /* 0 where a lane uses samples from before reset */
  kd_bx_sb_t sb;
  int sat;
} kd_bx_mimo_out_t;

typedef struct {
  kd_bx_cplx_t filter[KD_BX_NPOL][KD_BX_MAX_P];
  int filter_known[KD_BX_NPOL][KD_BX_MAX_P];
  int clamped;
  int clean_now;    /* c_k */
  int clean_prev;   /* c_(k-1) */
  int clean_prev2;  /* c_(k-2) */
  kd_bx_sb_t sb;
  int reset_word;
} kd_bx_mimo_word_t;

typedef struct {
  int p;
  kd_bx_cplx_t taps[KD_BX_NPOL][KD_BX_NPOL][KD_BX_NTAP];
  kd_bx_cplx_t history[KD_BX_NPOL][2 * KD_BX_MAX_P];
  int history_known;
  int clean_prev;
  int clean_prev2;
  kd_bx_mimo_word_t line[KD_BX_MIMO_DEPTH + 2];  /* filter words k .. k-10 */
  int align_line[5][KD_BX_NPOL];  /* settings presented in the last five clocks */
  int pos;
  int pos_valid;
} kd_bx_mimo_t;

void kd_bx_mimo_init(kd_bx_mimo_t *unit, int p);
void kd_bx_mimo_step(kd_bx_mimo_t *unit, const kd_bx_mimo_in_t *in, kd_bx_mimo_out_t *out);

/* kd_foe */
#define KD_BX_FOE_ESTIMATE_DELAY 17
#define KD_BX_FOE_BLANK 24

typedef struct {
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P];
  kd_bx_sb_t sb;
  int cfg_foe_inc;  /* pending FOE.INC, signed 24 bit */
  int cfg_track_enable;  /* pending MODE.FOE_TRACK_ENABLE */
  int cfg_kp_shift;
  int cfg_ki_shift;
  int track;  /* ctrl_all_seq.foe_track */
  int freeze;
  int reacquire;
  int coarse_inc;  /* frame_foe_coarse_inc, signed 24 bit */
  int coarse_valid;
} kd_bx_foe_in_t;

typedef struct {
  int reset_word;
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P];
  kd_bx_sb_t sb;
  int phase;  /* phi0 of the word, 24 bit unsigned */
  int inc;    /* its increment, signed */
  int sat;
} kd_bx_foe_out_t;

typedef struct {
  int eligible;
  int estimate;
} kd_bx_foe_estimate_t;

typedef struct {
  int p;
  int inc;  /* active FOE.INC */
  int track_enable;
  int kp_shift;
  int ki_shift;
  int phase;
  long long freq;  /* 40 bit, 16 fraction bits */
  long long rate;  /* 48 bit, 32 fraction bits */
  int prop;
  int blank;
  long long clock;
  kd_bx_foe_out_t previous;  /* output word of the last clock */
  kd_bx_foe_estimate_t estimates[32];  /* by arrival clock */
  int last_estimate;  /* for reports */
  kd_bx_foe_out_t line[KD_BX_FOE_DEPTH];
  int head;
} kd_bx_foe_t;

void kd_bx_foe_init(kd_bx_foe_t *unit, int p);
void kd_bx_foe_step(kd_bx_foe_t *unit, const kd_bx_foe_in_t *in, kd_bx_foe_out_t *out);
/* Estimate of an output word as the estimator forms it, from lanes 0..15 and the lane before */
int kd_bx_foe_estimate(const kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P],
                       const kd_bx_cplx_t before[KD_BX_NPOL]);

/* kd_cpr */
typedef struct {
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P];
  kd_bx_sb_t sb;
  int cfg_mode_16qam;
  int cfg_cpr_enable;
  int freeze;  /* ctrl_all_seq.freeze */
  int ref_map;
  int quadrant[KD_BX_NPOL];
  int quadrant_valid;
  int reacquire;
} kd_bx_cpr_in_t;

typedef struct {
  int reset_word;
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P];
  int data_known[KD_BX_NPOL][KD_BX_MAX_P];  /* 0 where the phase came from words before reset */
  kd_bx_sb_t sb;
  int sat;
  int sat_known;
  int slips;
  /* early estimates on cpr_adapt_phase, aligned with this clock, not with data */
  int early_phase[KD_BX_NPOL][KD_BX_MAX_BLOCK];
  int early_valid[KD_BX_MAX_BLOCK];
  int early_known;  /* the phases come from words entered since reset */
} kd_bx_cpr_out_t;

/* Pilot bits c0 | c1 << 1 of polarization pol, pilot index 0..251 */
int kd_bx_pilot_bits(int pol, int index);

typedef struct kd_bx_cpr_state kd_bx_cpr_t;

kd_bx_cpr_t *kd_bx_cpr_new(int p);
void kd_bx_cpr_free(kd_bx_cpr_t *unit);
void kd_bx_cpr_init(kd_bx_cpr_t *unit, int p);
void kd_bx_cpr_step(kd_bx_cpr_t *unit, const kd_bx_cpr_in_t *in, kd_bx_cpr_out_t *out);

/* kd_demap */
typedef struct {
  int mode_16qam;
  int llr_scale_auto;
  int llr_scale;
} kd_bx_demap_cfg_t;

typedef struct {
  kd_bx_cplx_t data[KD_BX_NPOL][KD_BX_MAX_P];
  kd_bx_sb_t sb;
  kd_bx_demap_cfg_t cfg;  /* pending set */
  int swap;
  int conj;
  int scale[KD_BX_NPOL];
  int locked;
} kd_bx_demap_in_t;

typedef struct {
  int reset_word;
  int tvalid;
  int llr[KD_BX_NPOL][KD_BX_MAX_P][4];
  int sf_start[KD_BX_MAX_P];
  int known_symbol[KD_BX_MAX_P];
  int locked;
  int tag;
  int commit_done;
  int sat;
} kd_bx_demap_out_t;

typedef struct {
  int p;
  kd_bx_demap_cfg_t active;
  kd_bx_demap_out_t line[KD_BX_DEMAP_DEPTH];
  int head;
} kd_bx_demap_t;

void kd_bx_demap_init(kd_bx_demap_t *unit, int p);
void kd_bx_demap_step(kd_bx_demap_t *unit, const kd_bx_demap_in_t *in, kd_bx_demap_out_t *out);

/* DPI access
 * One instance per handle. Sidebands cross as the packed kd_sb_t (valid in bit 18 down to pos
 * in bits 13:0), complex values as their packed type (real part in the upper half), so the
 * testbench passes struct fields unchanged. Setters fill the next input word, clock steps the
 * model and the getters read the word it returned. */
int kd_bx_demap_open(int p);
void kd_bx_demap_reset(int handle);
void kd_bx_demap_set_symbol(int handle, int pol, int lane, int value);
void kd_bx_demap_set_sideband(int handle, int value);
void kd_bx_demap_set_config(int handle, int mode_16qam, int llr_scale_auto, int llr_scale);
void kd_bx_demap_set_frame(int handle, int swap, int conj, int scale_x, int scale_y, int locked);
void kd_bx_demap_clock(int handle);
int kd_bx_demap_reset_word(int handle);
int kd_bx_demap_tvalid(int handle);
int kd_bx_demap_llr(int handle, int pol, int lane, int slot);
int kd_bx_demap_tuser(int handle, int bit);
int kd_bx_demap_commit_done(int handle);
int kd_bx_demap_sat(int handle);

int kd_bx_foe_open(int p);
void kd_bx_foe_reset(int handle);
void kd_bx_foe_set_symbol(int handle, int pol, int lane, int value);
void kd_bx_foe_set_sideband(int handle, int value);
void kd_bx_foe_set_config(int handle, int foe_inc);
void kd_bx_foe_set_loop(int handle, int track_enable, int kp_shift, int ki_shift);
void kd_bx_foe_set_control(int handle, int track, int freeze, int reacquire, int coarse_inc,
                           int coarse_valid);
long long kd_bx_foe_freq(int handle);
void kd_bx_foe_clock(int handle);
int kd_bx_foe_reset_word(int handle);
int kd_bx_foe_symbol(int handle, int pol, int lane);
int kd_bx_foe_sideband(int handle);
int kd_bx_foe_phase(int handle);
int kd_bx_foe_inc(int handle);
int kd_bx_foe_sat(int handle);

int kd_bx_mimo_open(int p);
void kd_bx_mimo_reset(int handle);
void kd_bx_mimo_set_sample(int handle, int pol, int index, int value);
void kd_bx_mimo_set_sideband(int handle, int value);
void kd_bx_mimo_set_tap(int handle, int out_pol, int in_pol, int tap, int value);
void kd_bx_mimo_set_control(int handle, int taps_load, int align_x, int align_y, int pos,
                            int pos_valid);
void kd_bx_mimo_clock(int handle);
int kd_bx_mimo_reset_word(int handle);
int kd_bx_mimo_symbol(int handle, int pol, int lane);
int kd_bx_mimo_symbol_known(int handle, int pol, int lane);
int kd_bx_mimo_sideband(int handle);
int kd_bx_mimo_sat(int handle);

int kd_bx_cpr_open(int p);
void kd_bx_cpr_reset(int handle);
void kd_bx_cpr_set_symbol(int handle, int pol, int lane, int value);
void kd_bx_cpr_set_sideband(int handle, int value);
void kd_bx_cpr_set_config(int handle, int mode_16qam, int cpr_enable);
void kd_bx_cpr_set_control(int handle, int freeze, int ref_map, int quadrant_x, int quadrant_y,
                           int quadrant_valid);
void kd_bx_cpr_set_reacquire(int handle, int reacquire);
void kd_bx_cpr_clock(int handle);
int kd_bx_cpr_reset_word(int handle);
int kd_bx_cpr_symbol(int handle, int pol, int lane);
int kd_bx_cpr_sideband(int handle);
int kd_bx_cpr_sat(int handle);
int kd_bx_cpr_sat_known(int handle);
int kd_bx_cpr_symbol_known(int handle, int pol, int lane);
int kd_bx_cpr_slips(int handle);
int kd_bx_cpr_early_known(int handle);
int kd_bx_cpr_early_phase(int handle, int pol, int block);
int kd_bx_cpr_early_valid(int handle, int block);
int kd_bx_cpr_armed(int handle);
/* END OF BACK END */

#ifdef __cplusplus
}
#endif

#endif
