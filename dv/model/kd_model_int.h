#ifndef KD_MODEL_INT_H
#define KD_MODEL_INT_H

#include <stdint.h>

/* SIZES */
#define KD_OVERSAMPLE 8          /* channel grid points per symbol */
#define KD_PULSE_HALF 32         /* RRC truncated to +/-32 symbols */
#define KD_PULSE_TAPS (2 * KD_PULSE_HALF + 1)
#define KD_ROLLOFF 0.1
#define KD_SYM_RING (1 << 17)    /* transmitted symbols kept per polarization */
#define KD_GRID_RING (1 << 15)   /* channel grid points kept per polarization */
#define KD_INTERP_POINTS 6       /* Lagrange interpolation on the grid */
#define KD_MAX_S 160
#define KD_SF_SYMBOLS 16384
#define KD_TRAIN_LEN 256
#define KD_TRAIN_HALF 128
#define KD_PILOT_SPACING 64
#define KD_NPILOT 252
#define KD_NTAP 15
#define KD_TAP_CENTRE 7

typedef struct {
  double re;
  double im;
} kd_cplx;

typedef struct {
  uint64_t s[4];
} kd_rng;

typedef struct {
  /* configuration */
  int p;
  int s;
  int mode_16qam;
  uint32_t seed;
  double esn0_db;
  double cd_ps_nm;
  double dgd_ps;
  double sop_theta_deg;
  double sop_phi_deg;
  double sop_rate_rad_s;
  double pdl_db;
  double linewidth_hz;
  double fo_hz;
  double fo_rate_hz_s;      /* frequency sweep */
  double burst_symbols;     /* length of the next phase burst */
  double burst_request;     /* turn of the next phase burst, applied when set */
  double burst_delay;       /* symbols from the last sample to the start of the next burst */
  double phase_rad;
  double clock_ppm;
  double clock_phase;
  double adc_rms;
  double dc[4];
  double iq_gain_db;
  double iq_phase_deg;
  double skew[4];
  long long sf_phase;
  int mimo_shift;
  int tap_shift;
  int tap_design;           /* 0 matched filter, 1 MMSE */
  int blank;
  double sop_jump_deg;
  int sop_axis;             /* 0 (1,1,1) of the channel, 1 to 3 Sk of the outputs */
  int jones_sop;            /* field SOP2 x DGD x SOP1 from the matrices below */
  kd_cplx jones[2][2][2];   /* [0] SOP1, [1] SOP2, by row and column */

  /* derived, in symbol periods T */
  double symbol_rate;
  double sample_period;      /* Ts0 / T = 0.8 */
  double noise_sigma;        /* per real component, signal power 1 per polarization */
  double lane_gain;          /* ADC LSB per unit field */
  double fo_rad;             /* per T, at fo_base_t */
  double fo_rate;            /* per T squared */
  double fo_base_t;
  double fo_base_phase;
  double burst_t;            /* start of the last phase burst */
  double burst_len;
  double burst_rad;
  double burst_done;         /* turn of the bursts before it */
  double pn_var;             /* phase-noise variance per T */
  double dgd_t;
  double sop_rate_t;         /* rad per T on the sphere */
  double sop_angle_base;     /* rotation angle at grid point sop_grid_base */
  long long sop_grid_base;
  int sop_jump_on;
  kd_cplx sop_jump[2][2];    /* extra rotation set while the model runs */
  kd_cplx sop_init[2][2];
  double pdl_gain[2];
  int channel_filtered;

  /* transmitter */
  uint32_t prbs[2];
  uint16_t train_bits[2][KD_TRAIN_HALF];
  uint16_t pilot_bits[2][KD_NPILOT];
  unsigned char *sym_bits[2];
  kd_cplx *sym_value[2];
  long long sym_made;
  double pulse[KD_OVERSAMPLE][KD_PULSE_TAPS];
  double pulse_norm;

  /* transmit grid and channel output grid */
  kd_cplx *tx_grid[2];
  long long tx_made;
  kd_cplx *rx_grid[2];
  long long rx_made;
  int fft_size;
  int fft_keep;
  kd_cplx *fft_twiddle;
  kd_cplx *fft_buf[2];
  kd_cplx (*channel_h)[2][2]; /* per bin */

  /* synthesizer and ADC */
  double t_next;             /* time of the next sample */
  double t_last;
  double clkctl_hist[3];
  long long words;
  double pn_phase;
  double pn_time;
  int adc[4][KD_MAX_S];
  kd_cplx field[2][KD_MAX_S]; /* last word before lane impairments, for the ideal receiver */
  double field_time[KD_MAX_S];

  kd_rng rng_noise;
  kd_rng rng_phase;

  int started;
} kd_model_t;

/* kd_model.c */
void kd_model_defaults(kd_model_t *m);
int kd_model_configure(kd_model_t *m, const char *key, double value);
void kd_model_init(kd_model_t *m);
void kd_model_release(kd_model_t *m);
void kd_model_make_word(kd_model_t *m, int clkctl);
void kd_model_make_word_real(kd_model_t *m, double clkctl);
void kd_rx_field(kd_model_t *m, double t, kd_cplx out[2]);

kd_model_t *kd_model_dpi_instance(void);

/* kd_model_ref.c */
kd_cplx kd_static_tap_value(const kd_model_t *m, int out_pol, int in_pol, int tap);

/* kd_model_tx.c */
void kd_tx_init(kd_model_t *m);
double kd_rrc(double t);
double kd_pulse_at(const kd_model_t *m, double t);
int kd_known_bits(const kd_model_t *m, int pol, int pos);
int kd_pos_is_known(int pos);
void kd_tx_grid_fill(kd_model_t *m, long long upto);
int kd_sf_pos(const kd_model_t *m, long long index);
kd_cplx kd_map_bits(int mode_16qam, int bits);

/* kd_model_channel.c */
void kd_channel_init(kd_model_t *m);
void kd_channel_fill(kd_model_t *m, long long upto);
void kd_channel_sop_rate(kd_model_t *m, double rate_rad_s);
void kd_channel_sop_jump(kd_model_t *m, double angle_deg);
void kd_fft(kd_cplx *data, int size, const kd_cplx *twiddle, int inverse);
void kd_fft_twiddles(kd_cplx *twiddle, int size);
double kd_carrier_phase(const kd_model_t *m, double t);
double kd_carrier_rad_now(const kd_model_t *m);
void kd_carrier_retune(kd_model_t *m);
void kd_carrier_burst(kd_model_t *m);

/* kd_model_rng.c */
void kd_rng_seed(kd_rng *r, uint64_t seed, uint64_t stream);
uint64_t kd_rng_next(kd_rng *r);
double kd_rng_uniform(kd_rng *r);
double kd_rng_gauss(kd_rng *r);

#endif
