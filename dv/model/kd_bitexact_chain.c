#include <string.h>

#include "kd_bitexact.h"
#include "kd_bitexact_scan.h"

/* The simulator compiles this file as C++, so the DPI entry points need C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

void kd_bx_chain_reset(int p);
void kd_bx_chain_step(const int *adc, int adc_sb, const int *cfg, const int *seq, int cog,
                      const int *taps, const int *frame, int *ingest, int *cdcomp, int *bins,
                      int *timing, int *mimo, int *foe, int *cpr, int *llr, int *flags,
                      int *status);
int kd_bx_chain_scan_result(void);
int kd_bx_chain_scan_count(void);
int kd_bx_chain_fine_phase(void);

#ifdef __cplusplus
}
#endif

/* CHAIN STATE */
#define CHAIN_RING 64

enum {
  CHAIN_INGEST,
  CHAIN_CDCOMP,
  CHAIN_BINS,
  CHAIN_TIMING,
  CHAIN_MIMO,
  CHAIN_FOE,
  CHAIN_CPR,
  CHAIN_STAGES
};

static int chain_p;
static long long chain_clock;
static char chain_defined[CHAIN_STAGES][CHAIN_RING];

static kd_bx_ingest_t chain_ingest;
static kd_bx_cdcomp_t chain_cdcomp;
static kd_bx_scan_t chain_scan;
static char chain_marker[CHAIN_RING];  /* commit marker at the kd_cdcomp input, by clock */
static kd_bx_timing_t chain_timing;
static kd_bx_mimo_t chain_mimo;
static kd_bx_foe_t chain_foe;
static kd_bx_cpr_t *chain_cpr;
static kd_bx_demap_t chain_demap;

static kd_bx_ingest_out_t ingest_out;
static kd_bx_cdcomp_out_t cdcomp_out;
static kd_bx_timing_out_t timing_out;
static kd_bx_mimo_in_t mimo_in;
static kd_bx_mimo_out_t mimo_out;
static kd_bx_foe_in_t foe_in;
static kd_bx_foe_out_t foe_out;
static kd_bx_cpr_in_t cpr_in;
static kd_bx_cpr_out_t cpr_out;
static kd_bx_demap_in_t demap_in;
static kd_bx_demap_out_t demap_out;

static int sign_extend(int value, int bits) {
  int shift = 32 - bits;
  return (int)((unsigned)value << shift) >> shift;
}

static kd_bx_cplx_t unpack_cplx(int packed, int width) {
  kd_bx_cplx_t value;
  value.re = sign_extend(packed >> width, width);
  value.im = sign_extend(packed, width);
  return value;
}

/* A word is defined when every input word it was formed from is defined. Words before the
 * last reset are not. */
static int defined_at(int stage, long long clock) {
  if (clock < 0) return 0;
  return chain_defined[stage][clock % CHAIN_RING];
}

static int defined_span(int stage, long long first, long long last) {
  long long clock;
  for (clock = first; clock <= last; clock++)
    if (!defined_at(stage, clock)) return 0;
  return 1;
}

static void copy_samples(int *target, const kd_bx_cplx_t (*source)[KD_BX_MAX_S], int count) {
  int pol, index;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (index = 0; index < count; index++) {
      target[2 * (pol * count + index)] = source[pol][index].re;
      target[2 * (pol * count + index) + 1] = source[pol][index].im;
    }
  }
}

static void copy_wide(int *target, const kd_bx_cplx_t (*source)[KD_BX_MAX_N], int count) {
  int pol, index;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (index = 0; index < count; index++) {
      target[2 * (pol * count + index)] = source[pol][index].re;
      target[2 * (pol * count + index) + 1] = source[pol][index].im;
    }
  }
}

static void copy_symbols(int *target, const kd_bx_cplx_t (*source)[KD_BX_MAX_P], int count) {
  int pol, index;
  for (pol = 0; pol < KD_BX_NPOL; pol++) {
    for (index = 0; index < count; index++) {
      target[2 * (pol * count + index)] = source[pol][index].re;
      target[2 * (pol * count + index) + 1] = source[pol][index].im;
    }
  }
}

static int all_known(const int (*known)[KD_BX_MAX_P], int count) {
  int pol, index;
  for (pol = 0; pol < KD_BX_NPOL; pol++)
    for (index = 0; index < count; index++)
      if (!known[pol][index]) return 0;
  return 1;
}

/* RESET */
void kd_bx_chain_reset(int p) {
  chain_p = p;
  chain_clock = 0;
  memset(chain_defined, 0, sizeof(chain_defined));
  kd_bx_ingest_reset(&chain_ingest, p);
  kd_bx_cdcomp_reset(&chain_cdcomp, p);
  kd_bx_scan_reset(&chain_scan, p);
  memset(chain_marker, 0, sizeof(chain_marker));
  kd_bx_timing_reset(&chain_timing, p);
  kd_bx_mimo_init(&chain_mimo, p);
  kd_bx_foe_init(&chain_foe, p);
  if (!chain_cpr) chain_cpr = kd_bx_cpr_new(p);
  kd_bx_cpr_init(chain_cpr, p);
  kd_bx_demap_init(&chain_demap, p);
}

/* ONE CLOCK
 * cfg: deskew[4], iq_skew[4], dc, agc, iq enables, agc target, agc shift, los threshold, los
 * count, cd, timing enable, kp, ki, foe inc, 16qam, cpr enable, llr scale auto, llr scale, foe
 * track enable, foe kp, foe ki, cd scan enable.
 * seq: freeze, timing_track, reacquire, foe_track, scan_start, scan_forced.
 * frame: taps_load, align x, align y, pos, pos_valid, ref_map, quadrant x, quadrant y,
 * quadrant_valid, swap, conj, scale x, scale y, locked, coarse inc, coarse valid.
 * status: sideband and defined flag of ingest, cdcomp, bins, timing, mimo, foe and cpr, then
 * clkctl, demap reset word, tvalid, locked, tag, foe increment, cpr slips, and a flag for a
 * kd_cdcomp decision less than 12 clocks after the one before, which the chain cannot model
 * because the earlier set would then never reach the multiply. */
void kd_bx_chain_step(const int *adc, int adc_sb, const int *cfg, const int *seq, int cog,
                      const int *taps, const int *frame, int *ingest, int *cdcomp, int *bins,
                      int *timing, int *mimo, int *foe, int *cpr, int *llr, int *flags,
                      int *status) {
  kd_bx_ingest_cfg_t ingest_cfg;
  kd_bx_sb_t sb;
  int pending_timing[3];
  int p = chain_p, s = 5 * p / 4, n = 2 * p, t2 = 2 * p;
  int lane, pol, tap, slot, known;
  int decision, decided_cd = 0, close_before, bins_new;
  kd_bx_sb_t decision_sb;
  long long now = chain_clock;
  int at = (int)(now % CHAIN_RING);

  /* ingest */
  for (lane = 0; lane < KD_BX_NLANE; lane++) {
    ingest_cfg.deskew[lane] = sign_extend(cfg[lane], 5);
    ingest_cfg.iq_skew[lane] = sign_extend(cfg[4 + lane], 7);
  }
  ingest_cfg.dc_enable = cfg[8] & 1;
  ingest_cfg.agc_enable = cfg[9] & 1;
  ingest_cfg.iq_enable = cfg[10] & 1;
  ingest_cfg.agc_target = cfg[11] & 0xFFFF;
  ingest_cfg.agc_shift = cfg[12] & 0xF;
  ingest_cfg.los_threshold = cfg[13] & 0xFFFF;
  ingest_cfg.los_count = cfg[14] & 0xFFFF;
  kd_bx_sb_unpack(adc_sb, &sb);
  kd_bx_ingest_step(&chain_ingest, adc, &sb, &ingest_cfg, seq[0] & 1, &ingest_out);
  copy_samples(ingest, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])ingest_out.data, s);
  chain_defined[CHAIN_INGEST][at] = (char)ingest_out.known;

  /* cdcomp, whose block spans the word and the one before it. The cdcomp model switches its
   * set on a marker, so every decision of the scan model is handed to it as a marker, and the
   * real markers are put back on the two sidebands that leave. */
  chain_marker[at] = (char)ingest_out.sb.commit;
  decision = kd_bx_scan_decide(&chain_scan, seq[4] & 1, seq[5] & 1, ingest_out.sb.commit,
                               sign_extend(cfg[15], 16), cfg[27] & 1, &decided_cd);
  close_before = chain_scan.close_decisions;
  decision_sb = ingest_out.sb;
  decision_sb.commit = decision;
  kd_bx_cdcomp_step(&chain_cdcomp, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])ingest_out.data,
                    &decision_sb, decided_cd, &cdcomp_out);
  bins_new = cdcomp_out.bins_sb.commit;
  cdcomp_out.bins_sb.commit = now >= 15 && chain_marker[(now - 15) % CHAIN_RING];
  cdcomp_out.sb.commit = now >= 30 && chain_marker[(now - 30) % CHAIN_RING];
  copy_samples(cdcomp, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])cdcomp_out.data, s);
  copy_wide(bins, (const kd_bx_cplx_t(*)[KD_BX_MAX_N])cdcomp_out.bins, n);
  chain_defined[CHAIN_CDCOMP][at] =
      (char)(cdcomp_out.known && defined_span(CHAIN_INGEST, now - 31, now - 30));
  chain_defined[CHAIN_BINS][at] =
      (char)(cdcomp_out.bins_known && defined_span(CHAIN_INGEST, now - 16, now - 15));

  /* timing, interpolating across the previous word */
  pending_timing[0] = cfg[16] & 1;
  pending_timing[1] = cfg[17] & 15;
  pending_timing[2] = cfg[18] & 15;
  kd_bx_timing_step(&chain_timing, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])cdcomp_out.data,
                    &cdcomp_out.sb, (const kd_bx_cplx_t(*)[KD_BX_MAX_N])cdcomp_out.bins,
                    &cdcomp_out.bins_sb, bins_new, pending_timing, seq[0] & 1, seq[1] & 1,
                    seq[2] & 1, sign_extend(cog, 16), &timing_out);
  kd_bx_scan_metric(&chain_scan, timing_out.metric, timing_out.metric_valid);
  copy_wide(timing, (const kd_bx_cplx_t(*)[KD_BX_MAX_N])timing_out.data, t2);
  chain_defined[CHAIN_TIMING][at] =
      (char)(timing_out.known && defined_span(CHAIN_CDCOMP, now - 17, now - 16));

  /* mimo, 15 taps over the word and the one before, then the aligner */
  memcpy(mimo_in.data, timing_out.data, sizeof(mimo_in.data));
  mimo_in.sb = timing_out.sb;
  for (pol = 0; pol < KD_BX_NPOL; pol++)
    for (lane = 0; lane < KD_BX_NPOL; lane++)
      for (tap = 0; tap < KD_BX_NTAP; tap++)
        mimo_in.taps[pol][lane][tap] =
            unpack_cplx(taps[(pol * KD_BX_NPOL + lane) * KD_BX_NTAP + tap], 12);
  mimo_in.taps_load = frame[0] & 1;
  mimo_in.align[0] = frame[1] & 7;
  mimo_in.align[1] = frame[2] & 7;
  mimo_in.pos = frame[3] & 0x3FFF;
  mimo_in.pos_valid = frame[4] & 1;
  kd_bx_mimo_step(&chain_mimo, &mimo_in, &mimo_out);
  copy_symbols(mimo, (const kd_bx_cplx_t(*)[KD_BX_MAX_P])mimo_out.data, p);
  known = !mimo_out.reset_word &&
          all_known((const int(*)[KD_BX_MAX_P])mimo_out.data_known, p);
  chain_defined[CHAIN_MIMO][at] = (char)(known && defined_span(CHAIN_TIMING, now - 11, now - 9));

  /* foe */
  memcpy(foe_in.data, mimo_out.data, sizeof(foe_in.data));
  foe_in.sb = mimo_out.sb;
  foe_in.cfg_foe_inc = sign_extend(cfg[19], 24);
  foe_in.cfg_track_enable = cfg[24] & 1;
  foe_in.cfg_kp_shift = cfg[25] & 15;
  foe_in.cfg_ki_shift = cfg[26] & 15;
  foe_in.track = seq[3] & 1;
  foe_in.freeze = seq[0] & 1;
  foe_in.reacquire = seq[2] & 1;
  foe_in.coarse_inc = sign_extend(frame[14], 24);
  foe_in.coarse_valid = frame[15] & 1;
  kd_bx_foe_step(&chain_foe, &foe_in, &foe_out);
  copy_symbols(foe, (const kd_bx_cplx_t(*)[KD_BX_MAX_P])foe_out.data, p);
  chain_defined[CHAIN_FOE][at] = (char)(!foe_out.reset_word && defined_at(CHAIN_MIMO, now - 6));

  /* cpr, whose windows reach two words back and one word ahead */
  memcpy(cpr_in.data, foe_out.data, sizeof(cpr_in.data));
  cpr_in.sb = foe_out.sb;
  cpr_in.cfg_mode_16qam = cfg[20] & 1;
  cpr_in.cfg_cpr_enable = cfg[21] & 1;
  cpr_in.freeze = seq[0] & 1;
  cpr_in.ref_map = frame[5] & 3;
  cpr_in.quadrant[0] = frame[6] & 3;
  cpr_in.quadrant[1] = frame[7] & 3;
  cpr_in.quadrant_valid = frame[8] & 1;
  cpr_in.reacquire = seq[2] & 1;
  kd_bx_cpr_step(chain_cpr, &cpr_in, &cpr_out);
  copy_symbols(cpr, (const kd_bx_cplx_t(*)[KD_BX_MAX_P])cpr_out.data, p);
  known = !cpr_out.reset_word && all_known((const int(*)[KD_BX_MAX_P])cpr_out.data_known, p);
  chain_defined[CHAIN_CPR][at] = (char)(known && defined_span(CHAIN_FOE, now - 28, now - 25));

  /* demap */
  memcpy(demap_in.data, cpr_out.data, sizeof(demap_in.data));
  demap_in.sb = cpr_out.sb;
  demap_in.cfg.mode_16qam = cfg[20] & 1;
  demap_in.cfg.llr_scale_auto = cfg[22] & 1;
  demap_in.cfg.llr_scale = cfg[23] & 0xFFFF;
  demap_in.swap = frame[9] & 1;
  demap_in.conj = frame[10] & 1;
  demap_in.scale[0] = frame[11] & 0xFFFF;
  demap_in.scale[1] = frame[12] & 0xFFFF;
  demap_in.locked = frame[13] & 1;
  kd_bx_demap_step(&chain_demap, &demap_in, &demap_out);
  for (pol = 0; pol < KD_BX_NPOL; pol++)
    for (lane = 0; lane < p; lane++)
      for (slot = 0; slot < 4; slot++)
        llr[(pol * p + lane) * 4 + slot] = demap_out.llr[pol][lane][slot];
  for (lane = 0; lane < p; lane++) {
    flags[lane] = demap_out.sf_start[lane];
    flags[p + lane] = demap_out.known_symbol[lane];
  }

  /* status */
  status[0] = kd_bx_sb_pack(&ingest_out.sb);
  status[1] = chain_defined[CHAIN_INGEST][at];
  status[2] = kd_bx_sb_pack(&cdcomp_out.sb);
  status[3] = chain_defined[CHAIN_CDCOMP][at];
  status[4] = kd_bx_sb_pack(&cdcomp_out.bins_sb);
  status[5] = chain_defined[CHAIN_BINS][at];
  status[6] = kd_bx_sb_pack(&timing_out.sb);
  status[7] = chain_defined[CHAIN_TIMING][at];
  status[8] = kd_bx_sb_pack(&mimo_out.sb);
  status[9] = chain_defined[CHAIN_MIMO][at];
  status[10] = kd_bx_sb_pack(&foe_out.sb);
  status[11] = chain_defined[CHAIN_FOE][at];
  status[12] = kd_bx_sb_pack(&cpr_out.sb);
  status[13] = chain_defined[CHAIN_CPR][at];
  status[14] = timing_out.clkctl;
  status[15] = demap_out.reset_word;
  status[16] = demap_out.tvalid;
  status[17] = demap_out.locked;
  status[18] = demap_out.tag;
  status[19] = foe_out.reset_word ? 0 : foe_out.inc;
  status[20] = cpr_out.slips;
  status[21] = chain_scan.close_decisions != close_before;

  chain_clock++;
}

/* REPORTS */
int kd_bx_chain_scan_result(void) { return chain_scan.result; }
int kd_bx_chain_scan_count(void) { return chain_scan.scans; }
int kd_bx_chain_fine_phase(void) { return timing_out.mu; }
