#ifndef KD_MODEL_RX_H
#define KD_MODEL_RX_H

#ifdef __cplusplus
extern "C" {
#endif

#define KD_RX_TAPS 15

typedef struct {
  int p;                /* symbols per polarization per clock */
  int mode_16qam;
  unsigned seed;
  double esn0_db;       /* Es/N0 per polarization */
  double fo_hz;         /* carrier offset at the model's own symbol rate */
  double cd_ps_nm;      /* channel CD */
  double cd_error_ps_nm; /* CD in use minus the channel CD, as a scan result leaves it */
  double dgd_ps;        /* channel DGD */
  double sop_theta_deg; /* channel SOP on the Poincare sphere */
  double sop_phi_deg;
  double sop_rate_rad_s; /* SOP rotation rate from the first word on */
  double linewidth_hz;   /* combined laser linewidth */
  long long symbols;    /* symbols per polarization in the BER count */
  int static_taps;      /* 1: MMSE taps from the model, adaptation off, manual mode */
  int use_field;        /* 1: take the unquantized field instead of the ADC codes */
  int foe_hold;         /* 1: MODE.FOE_TRACK_ENABLE off, the increment stays at the coarse load */
  int settle_words;     /* words between acquisition and the BER count */
  int mu_shift[4];      /* ADAPT.MU_CMA, MU_RDE, MU_PILOT, MU_DD */
  int mu_cma_track;     /* ADAPT.MU_CMA_TRACK, the CMA step after the gear shift */
  int cma_gear;         /* CMA words before the gear shift, 0 for none */
  int leak_shift;       /* ADAPT.LEAK_SHIFT */
  int rate_shift;       /* ADAPT_RATE.RATE_SHIFT, 0 for the first-order update */
  int rate_leak;        /* ADAPT_RATE.RATE_LEAK, the leak of the tap rate as a right shift */
  int cog_shift;        /* ADAPT.COG_SHIFT, or above 31 for no steer */
  int cma_hold;         /* clocks of CMA before a training detection may end it */
  int profile_words;    /* words per window of the printed error profile, 0 for none */
  int timing_kp;        /* TIMING.KP_SHIFT and KI_SHIFT, 0 for the reset values of the build */
  int timing_ki;
  double phase_rad;     /* constant carrier phase of the channel */
  double ted_trim;      /* added to every timing detector word, 2^-16 of a T/2 sample */
  int round_taps;       /* 1: static taps rounded to integers and held in 12 bits, as loaded */
  int known_phase;      /* 1 with static taps, no offset and no phase: the count bypasses FOE and CPR */
  double coarse_error;  /* added to the coarse offset at its load, rad/symbol */
  int snr_report;       /* 1: print the noise estimates of every superframe */
  int tap_change_clocks; /* print the relative change of the rounded taps over every such span, 0 for none */
  int jones_sop;        /* 1: field SOP2 x DGD x SOP1 from jones in place of the SOP angles */
  double jones[2][2][2][2];  /* [SOP1, SOP2][row][column][re, im] */
  double clock_phase;   /* initial sampling phase, negative for the model's default */
  int trace;
} kd_rx_config;

#define KD_RX_AGREE_GROUP 64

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
  /* taps [out][in][tap][re, im] in tap LSB and aligner settings [out], at the last clock that
   * adapted under CMA and at the end of the run */
  double cma_taps[2][2][KD_RX_TAPS][2];
  int cma_align[2];
  double taps[2][2][KD_RX_TAPS][2];
  int align[2];
  long long converge_time;   /* CMA state time of the first pass of the convergence test, -1 if none */
  double mer_db;             /* modulation error ratio of the counted data symbols */
  long long erasure_bits;    /* 16QAM bits that kd_demap would leave as zero LLRs at 4 steps per nat */
  long long erasure_errors;  /* and the hard-decision errors among them */
  double mu_mean;            /* fine phase over the count, 2^-10 of a T/2 sample */
  double mu_rms;
  double word_mean;          /* control word over the count */
  double word_rms;
  long long snr_frames;      /* superframes in the noise estimates */
  double snr_db[KD_RX_SNR_KINDS][2];  /* mean reading per phase-search output, data Es/N0 */
  /* pilot turns at the phase-search output as the kd_frame pilot check counts them */
  long long turn_pilots[2];
  long long turn_wrong[2];   /* pilots off the most common turn of their superframe */
  long long turn_groups[2];  /* groups of KD_RX_AGREE_GROUP pilots */
  long long turn_changes[2][KD_RX_AGREE_GROUP + 1];  /* groups by their count of changes */
  long long turn_lone[2][KD_RX_AGREE_GROUP + 1];     /* groups by their count of lone pilots */
} kd_rx_result;

void kd_rx_defaults(kd_rx_config *config);
/* Runs the transmitter and channel of kd_model into the double-precision receiver. Returns 0
 * when the count ran to its end. */
int kd_rx_run(const kd_rx_config *config, kd_rx_result *result);

#ifdef __cplusplus
}
#endif

#endif
