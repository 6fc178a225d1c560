#ifndef KD_MODEL_RX_H
#define KD_MODEL_RX_H

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  int p;                /* symbols per polarization per clock */
  int mode_16qam;
  unsigned seed;
  double esn0_db;       /* Es/N0 per polarization */
  double fo_hz;         /* carrier offset at the model's own symbol rate */
  double cd_ps_nm;      /* channel CD, also the CD in use */
  long long symbols;    /* symbols per polarization in the BER count */
  int static_taps;      /* 1: MMSE taps from the model, adaptation off, manual mode */
  int use_field;        /* 1: take the unquantized field instead of the ADC codes */
  int foe_hold;         /* 1: MODE.FOE_TRACK_ENABLE off, the increment stays at the coarse load */
  int settle_words;     /* words between acquisition and the BER count */
  int mu_shift[4];      /* ADAPT.MU_CMA, MU_RDE, MU_PILOT, MU_DD */
  int leak_shift;       /* ADAPT.LEAK_SHIFT */
  int cog_shift;        /* ADAPT.COG_SHIFT, or above 31 for no steer */
  int cma_hold;         /* clocks of CMA before a training detection may end it */
  int profile_words;    /* words per window of the printed error profile, 0 for none */
  int snr_report;       /* 1: print the noise estimates of every superframe */
  int trace;
} kd_rx_config;

/* Noise estimates on the pilots, in the order of kd_rx_result.snr_db */
enum {
  KD_RX_SNR_COMBINED,
  KD_RX_SNR_CORNER,
  KD_RX_SNR_RADIAL,
  KD_RX_SNR_SPREAD,
  KD_RX_SNR_MOMENT,
  KD_RX_SNR_KNOWN,
  KD_RX_SNR_KINDS
};

typedef struct {
  double ber;
  long long bits;
  long long errors;
  long long acquired_clock;  /* clock at which the count could start, -1 if never */
  long long clocks;
  int reacquisitions;
  long long slips;           /* pilot corrections over both polarizations */
  int swap;
  int conj;
  int tap_shift;
  double foe_rad;            /* increment in use at the end, rad per symbol */
  double drift_symbols;      /* sampling time minus symbol time over the count */
  long long snr_frames;      /* superframes in the noise estimates */
  double snr_db[KD_RX_SNR_KINDS][2];  /* mean reading per phase-search output, data Es/N0 */
} kd_rx_result;

void kd_rx_defaults(kd_rx_config *config);
/* Runs the transmitter and channel of kd_model into the double-precision receiver. Returns 0
 * when the count ran to its end. */
int kd_rx_run(const kd_rx_config *config, kd_rx_result *result);

#ifdef __cplusplus
}
#endif

#endif
