#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_bitexact.h"
#include "kd_bitexact_scan.h"
#include "kd_model.h"

#define PI 3.14159265358979323846
#define COMMIT_CLOCK 4
#define MAX_PHASES 64
#define MAX_RUNS 4096

enum { FLOW_OPEN, FLOW_CLOSED, FLOW_SCAN };

/* SETTINGS */
static int flow = FLOW_OPEN;
static int p = 128;
static int s;
static int mode_16qam = 1;
static int seed = 1;
static int seeds;  /* runs over seeds 1 to seeds when set */
static int kp_shift = 6;
static int ki_shift = 8;
static double esn0_db = 16.0;
static double cd_ps_nm = -1600.0;
static double cd_comp = 1e9;  /* committed CD, the channel's unless given */
static double fo_ghz = -2.5;
static double dgd_ps = 30.0;
static double ppm = 20.0;
static double sf_phase;
static int jones;
static double quaternion[2][4];
static double theta_deg;
static double phi_deg;
static int warm = 400;
static int clocks = 1200;
static char sop_label[160];

/* MODELS */
static kd_bx_ingest_t ingest;
static kd_bx_cdcomp_t cdcomp;
static kd_bx_timing_t timing;
static kd_bx_scan_t scan;
static kd_bx_ingest_cfg_t ingest_cfg;
static int scan_on;
static int track = 1;  /* timing_track, low in CD_SCAN only */
static int adc[4 * 160];
static int clkctl;

static void usage(void) {
  fprintf(stderr,
          "usage: timing_sop [--open | --closed | --scan] [--p P] [--qpsk]\n"
          "                  [--esn0 DB] [--seed N | --seeds N] [--cd PS_NM] [--cd-comp PS_NM]\n"
          "                  [--fo-ghz GHZ] [--dgd PS] [--ppm PPM]\n"
          "                  [--sop THETA,PHI | --jones A,B,C,D,E,F,G,H] [--phases LIST | --sweep N]\n"
          "                  [--sf-phase N] [--warm CLOCKS] [--clocks CLOCKS] [--timing KP,KI]\n"
          "--sop gives the polar angle and azimuth of the initial SOP as the acquisition tests set\n"
          "it, and --jones the first rows (re, im, re, im) of SOP1 and SOP2 as acq_random prints\n"
          "them. --open holds the sampling clock at each initial phase with no frequency error\n"
          "and reports the detector. --closed restarts the loop with a reacquire after --warm\n"
          "clocks of a free-running clock, and --scan starts the blind CD scan after --warm\n"
          "clocks with the loop stopped until TIMING. Both report the first lock of each run.\n");
}

/* Model as the top-level testbench configures it, units in reset */
static void start(double phase, double clock_ppm) {
  kd_model_set("p", p);
  kd_model_set("mode_16qam", mode_16qam);
  kd_model_set("seed", seed);
  kd_model_set("esn0_db", esn0_db);
  kd_model_set("cd_ps_nm", cd_ps_nm);
  kd_model_set("clock_ppm", clock_ppm);
  kd_model_set("clock_phase", phase);
  kd_model_set("fo_hz", fo_ghz * 1e9);
  kd_model_set("dgd_ps", dgd_ps);
  kd_model_set("sf_phase", sf_phase);
  kd_model_set("jones_sop", jones);
  if (jones) {
    static const char *const names[2] = {"sop1", "sop2"};
    static const char *const entries[8] = {"00_re", "00_im", "01_re", "01_im",
                                           "10_re", "10_im", "11_re", "11_im"};
    int matrix, entry;
    for (matrix = 0; matrix < 2; matrix++) {
      const double *q = quaternion[matrix];
      const double value[8] = {q[0], q[1], q[2], q[3], -q[2], q[3], q[0], -q[1]};
      for (entry = 0; entry < 8; entry++) {
        char key[16];
        snprintf(key, sizeof(key), "%s_%s", names[matrix], entries[entry]);
        kd_model_set(key, value[entry]);
      }
    }
  } else {
    kd_model_set("sop_theta_deg", theta_deg);
    kd_model_set("sop_phi_deg", phi_deg);
  }
  kd_model_start();

  /* register reset values of the ingest */
  memset(&ingest_cfg, 0, sizeof(ingest_cfg));
  ingest_cfg.dc_enable = 1;
  ingest_cfg.agc_enable = 1;
  ingest_cfg.iq_enable = 1;
  ingest_cfg.agc_target = 4096;
  ingest_cfg.agc_shift = 10;
  ingest_cfg.los_threshold = 64;
  ingest_cfg.los_count = 256;
  kd_bx_ingest_reset(&ingest, p);
  kd_bx_cdcomp_reset(&cdcomp, p);
  kd_bx_timing_reset(&timing, p);
  kd_bx_scan_reset(&scan, p);
  clkctl = 0;
}

/* One clock of kd_ingest, kd_cdcomp and kd_timing, with the configuration committed in
 * COMMIT_CLOCK. With the scan on, every scan decision is handed to kd_cdcomp as a set change,
 * as the chain model does. The detector block of this clock is left at
 * timing.blocks[(timing.cycle - 1) % KD_BX_TIMING_RING]. */
static void step(long long now, int drive, int reacquire, int scan_start,
                 kd_bx_timing_out_t *out) {
  kd_bx_sb_t sb;
  kd_bx_ingest_out_t ingest_out;
  kd_bx_cdcomp_out_t cdcomp_out;
  int pending[3];
  int lane, i;
  int decided_cd = (int)lround(cd_comp);

  kd_model_step(drive);
  for (lane = 0; lane < 4; lane++)
    for (i = 0; i < s; i++) adc[lane * s + i] = kd_model_adc(lane, i);
  memset(&sb, 0, sizeof(sb));
  sb.valid = 1;
  sb.clean = 1;
  sb.commit = now == COMMIT_CLOCK;
  kd_bx_ingest_step(&ingest, adc, &sb, &ingest_cfg, 0, &ingest_out);

  if (scan_on) {
    kd_bx_sb_t decision_sb = ingest_out.sb;
    decision_sb.commit = kd_bx_scan_decide(&scan, scan_start, 0, ingest_out.sb.commit,
                                           (int)lround(cd_comp), 1, &decided_cd);
    kd_bx_cdcomp_step(&cdcomp, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])ingest_out.data, &decision_sb,
                      decided_cd, &cdcomp_out);
  } else {
    kd_bx_cdcomp_step(&cdcomp, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])ingest_out.data,
                      &ingest_out.sb, decided_cd, &cdcomp_out);
  }

  pending[0] = 1;
  pending[1] = kp_shift;
  pending[2] = ki_shift;
  kd_bx_timing_step(&timing, (const kd_bx_cplx_t(*)[KD_BX_MAX_S])cdcomp_out.data, &cdcomp_out.sb,
                    (const kd_bx_cplx_t(*)[KD_BX_MAX_N])cdcomp_out.bins, &cdcomp_out.bins_sb,
                    cdcomp_out.bins_sb.commit, pending, 0, track, reacquire, 0, out);
  if (scan_on) kd_bx_scan_metric(&scan, out->metric, out->metric_valid);
  clkctl = out->clkctl;
}

/* OPEN LOOP
 * Detector words at one fixed sampling phase. Besides the design's error and metric, the four
 * window correlations are combined in double precision into the determinant and the plain
 * Godard sum (trace), so that both detectors are judged on the same bins. */
typedef struct {
  long long words, withheld;
  double err_re, err_im;  /* unit phasors of the error, one turn per T/2 */
  double metric;
  double det_abs, det_re, det_im;
  double trace_abs, trace_re, trace_im;
} open_result_t;

static void open_loop(double phase, open_result_t *r) {
  kd_bx_timing_out_t out;
  long long now;
  long long mean_sum = 0;
  memset(r, 0, sizeof(*r));
  start(phase, 0.0);
  for (now = 0; now < warm + clocks; now++) {
    const kd_bx_timing_block_t *block;
    double c[4][2];
    double det_re, det_im, trace_re, trace_im, error;
    int back, item;
    long long mean;
    step(now, 0, 0, 0, &out);
    block = &timing.blocks[(timing.cycle - 1) % KD_BX_TIMING_RING];
    if (!block->window_clean) continue;

    /* confidence test of the loop */
    mean = mean_sum >> 4;
    mean_sum += (long long)block->metric - (mean_sum >> 4);
    if (now < warm) continue;
    r->words++;
    if ((long long)block->metric < mean >> 1) r->withheld++;

    error = block->error / 65536.0;
    r->err_re += cos(2.0 * PI * error);
    r->err_im += sin(2.0 * PI * error);
    r->metric += (double)block->metric;

    /* window sums of the correlations XX, XY, YX, YY */
    memset(c, 0, sizeof(c));
    for (back = 0; back < timing.window; back++) {
      const kd_bx_timing_block_t *old =
          &timing.blocks[(timing.cycle - 1 - back + KD_BX_TIMING_RING) % KD_BX_TIMING_RING];
      for (item = 0; item < 4; item++) {
        c[item][0] += (double)old->corr[item][0];
        c[item][1] += (double)old->corr[item][1];
      }
    }
    det_re = c[0][0] * c[3][0] - c[0][1] * c[3][1] - (c[1][0] * c[2][0] - c[1][1] * c[2][1]);
    det_im = c[0][0] * c[3][1] + c[0][1] * c[3][0] - (c[1][0] * c[2][1] + c[1][1] * c[2][0]);
    trace_re = c[0][0] + c[3][0];
    trace_im = c[0][1] + c[3][1];
    r->det_abs += hypot(det_re, det_im);
    r->det_re += det_re;
    r->det_im += det_im;
    r->trace_abs += hypot(trace_re, trace_im);
    r->trace_re += trace_re;
    r->trace_im += trace_im;
  }
}

static double wrap_half(double value) { return value - floor(value + 0.5); }

/* The tones are the coherent means, the square root of the determinant's so that both are in
 * bin products. The slope is that of the mean error against the sampling phase at the lock
 * point, with one T/2 being 0.625 sample, so a detector of full gain reads 1. */
static void run_open(const double *phases, int count) {
  static open_result_t result[MAX_PHASES];
  double mean_err[MAX_PHASES];
  double det_tone = 0.0, trace_tone = 0.0, coherence = 0.0, metric = 0.0, withheld = 0.0;
  double slope = 0.0, slope_at = -1.0, slope_offset = 0.0;
  int i;

  for (i = 0; i < count; i++) {
    open_result_t *r = &result[i];
    double words;
    open_loop(phases[i], r);
    words = (double)r->words;
    mean_err[i] = atan2(r->err_im, r->err_re) / (2.0 * PI);
    printf("phase %.4f sample: words %lld, error %+.4f T/2, coherence %.3f, withheld %.3f, "
           "metric %.4g, |det|^0.5 %.4g (coherent %.4g), |trace| %.4g (coherent %.4g)\n",
           phases[i], r->words, mean_err[i], hypot(r->err_re, r->err_im) / words,
           r->withheld / words, r->metric / words, sqrt(r->det_abs / words),
           sqrt(hypot(r->det_re, r->det_im) / words), r->trace_abs / words,
           hypot(r->trace_re, r->trace_im) / words);
    det_tone += sqrt(hypot(r->det_re, r->det_im) / words);
    trace_tone += hypot(r->trace_re, r->trace_im) / words;
    coherence += hypot(r->err_re, r->err_im) / words;
    metric += r->metric / words;
    withheld += r->withheld / words;
  }

  for (i = 0; i + 1 < count; i++) {
    double offset = fabs(mean_err[i]) + fabs(mean_err[i + 1]);
    int crossing = fabs(mean_err[i]) < 0.25 && fabs(mean_err[i + 1]) < 0.25 &&
                   (mean_err[i] >= 0.0) != (mean_err[i + 1] >= 0.0);
    if (crossing && (slope_at < 0.0 || offset < slope_offset)) {
      slope = wrap_half(mean_err[i + 1] - mean_err[i]) / ((phases[i + 1] - phases[i]) / 0.625);
      slope_at = 0.5 * (phases[i] + phases[i + 1]);
      slope_offset = offset;
    }
  }
  printf("RESULT timing_sop open %s seed=%d esn0=%.3f cd=%.0f cd_comp=%.0f fo_ghz=%.2f "
         "dgd_ps=%.2f det_tone=%.4g trace_tone=%.4g trace_to_det=%.3f coherence=%.3f "
         "metric=%.4g withheld=%.3f slope=%.3f at %.4f\n",
         sop_label, seed, esn0_db, cd_ps_nm, cd_comp, fo_ghz, dgd_ps, det_tone / count,
         trace_tone / count, trace_tone / det_tone, coherence / count, metric / count,
         withheld / count, slope, slope_at);
}

/* LOCK TIMES
 * A run without lock counts as its whole length. */
static int lock_times[MAX_RUNS];
static int runs;

static void record_lock(int first_lock) {
  if (runs < MAX_RUNS) lock_times[runs++] = first_lock < 0 ? clocks : first_lock;
}

static int compare_int(const void *a, const void *b) {
  return *(const int *)a - *(const int *)b;
}

static void summarize(void) {
  static int sorted[MAX_RUNS];
  double sum = 0.0;
  int over_512 = 0, over_640 = 0, i;
  if (runs == 0) return;
  memcpy(sorted, lock_times, sizeof(int) * (size_t)runs);
  qsort(sorted, (size_t)runs, sizeof(int), compare_int);
  for (i = 0; i < runs; i++) {
    sum += sorted[i];
    if (sorted[i] > 512) over_512++;
    if (sorted[i] > 640) over_640++;
  }
  printf("RESULT timing_sop %s %s seeds=%d esn0=%.3f cd=%.0f fo_ghz=%.2f "
         "dgd_ps=%.2f runs=%d mean_lock=%.0f median=%d p95=%d worst_lock=%d over_512=%d "
         "over_640=%d\n",
         flow == FLOW_SCAN ? "scan" : "closed", sop_label, seeds > 0 ? seeds : 1,
         esn0_db, cd_ps_nm, fo_ghz, dgd_ps, runs, sum / runs, sorted[runs / 2],
         sorted[(runs * 95) / 100], sorted[runs - 1], over_512, over_640);
}

/* CLOSED LOOP
 * The loop is restarted by a reacquire pulse after warm clocks, during which the sampling clock
 * runs free at its initial error, and it is then closed. */
static void run_closed(const double *phases, int count) {
  int i;
  for (i = 0; i < count; i++) {
    kd_bx_timing_out_t out;
    long long now;
    int first_lock = -1, losses = 0, locked_before = 0;
    start(phases[i], ppm);
    for (now = 0; now < warm + clocks; now++) {
      step(now, now > warm ? clkctl : 0, now == warm, 0, &out);
      if (now <= warm) continue;
      if (out.locked && first_lock < 0) first_lock = (int)(now - warm);
      if (locked_before && !out.locked) losses++;
      locked_before = out.locked;
    }
    printf("seed %d, phase %.4f sample: first lock %d clocks after the restart, %d losses\n", seed,
           phases[i], first_lock, losses);
    record_lock(first_lock);
  }
}

/* SCAN, THEN THE LOOP
 * The blind scan starts after warm clocks, as the sequencer runs CD_SCAN and then TIMING, and
 * timing_track holds the loop stopped until TIMING. TIMING is shown in the clock after the final
 * set flips, and its timing_track reaches the loop one clock later. The lock is counted from the
 * first clock of TIMING. */
static void run_scan(const double *phases, int count) {
  int i;
  scan_on = 1;
  for (i = 0; i < count; i++) {
    kd_bx_timing_out_t out;
    long long now, done = -1;
    int first_lock = -1, entry_word = 0;
    start(phases[i], ppm);
    track = 0;
    for (now = 0; now < warm + 1024 + clocks; now++) {
      track = done >= 0 && now > done + 1;
      step(now, clkctl, 0, now == warm, &out);
      if (done < 0 && scan.scans > 0) done = scan.done_at;
      if (done >= 0 && now == done + 1) entry_word = out.clkctl;
      if (done >= 0 && now > done && out.locked && first_lock < 0)
        first_lock = (int)(now - done - 1);
      if (done >= 0 && now > done + clocks) break;
    }
    printf("seed %d, phase %.4f sample: scan result %d ps/nm, control word %d as TIMING starts, "
           "first lock %d clocks after it\n",
           seed, phases[i], scan.result, entry_word, first_lock);
    record_lock(first_lock);
  }
}

/* MAIN */
static int parse_list(const char *text, double *values, int limit) {
  int count = 0;
  while (*text && count < limit) {
    char *end;
    values[count++] = strtod(text, &end);
    if (end == text) return -1;
    text = *end == ',' ? end + 1 : end;
  }
  return count;
}

int main(int argc, char **argv) {
  double phases[MAX_PHASES];
  int count = 0;
  int arg, i;

  /* one write per line, so that runs in parallel can share a pipe */
  setvbuf(stdout, NULL, _IOLBF, 0);

  for (arg = 1; arg < argc; arg++) {
    const char *key = argv[arg];
    const char *value = arg + 1 < argc ? argv[arg + 1] : NULL;
    if (!strcmp(key, "--open")) flow = FLOW_OPEN;
    else if (!strcmp(key, "--closed")) flow = FLOW_CLOSED;
    else if (!strcmp(key, "--scan")) flow = FLOW_SCAN;
    else if (!strcmp(key, "--qpsk")) mode_16qam = 0;
    else if (!value) { usage(); return 2; }
    else {
      arg++;
      if (!strcmp(key, "--p")) p = atoi(value);
      else if (!strcmp(key, "--esn0")) esn0_db = atof(value);
      else if (!strcmp(key, "--seed")) seed = atoi(value);
      else if (!strcmp(key, "--seeds")) seeds = atoi(value);
      else if (!strcmp(key, "--cd")) cd_ps_nm = atof(value);
      else if (!strcmp(key, "--cd-comp")) cd_comp = atof(value);
      else if (!strcmp(key, "--fo-ghz")) fo_ghz = atof(value);
      else if (!strcmp(key, "--dgd")) dgd_ps = atof(value);
      else if (!strcmp(key, "--ppm")) ppm = atof(value);
      else if (!strcmp(key, "--sf-phase")) sf_phase = atof(value);
      else if (!strcmp(key, "--warm")) warm = atoi(value);
      else if (!strcmp(key, "--clocks")) clocks = atoi(value);
      else if (!strcmp(key, "--timing")) {
        if (sscanf(value, "%d,%d", &kp_shift, &ki_shift) != 2) { usage(); return 2; }
      } else if (!strcmp(key, "--sop")) {
        if (sscanf(value, "%lf,%lf", &theta_deg, &phi_deg) != 2) { usage(); return 2; }
        jones = 0;
      } else if (!strcmp(key, "--jones")) {
        if (parse_list(value, &quaternion[0][0], 8) != 8) { usage(); return 2; }
        jones = 1;
      } else if (!strcmp(key, "--phases")) {
        count = parse_list(value, phases, MAX_PHASES);
        if (count < 1) { usage(); return 2; }
      } else if (!strcmp(key, "--sweep")) {
        count = atoi(value);
        if (count < 2 || count > MAX_PHASES) { usage(); return 2; }
        for (i = 0; i < count; i++) phases[i] = (double)i / count;
      } else {
        usage();
        return 2;
      }
    }
  }
  if (count == 0) {
    count = 8;
    for (i = 0; i < count; i++) phases[i] = (double)i / count;
  }
  if (cd_comp > 1e8) cd_comp = flow == FLOW_SCAN ? 0.0 : cd_ps_nm;
  if (jones)
    snprintf(sop_label, sizeof(sop_label), "sop1=%g,%g,%g,%g sop2=%g,%g,%g,%g", quaternion[0][0],
             quaternion[0][1], quaternion[0][2], quaternion[0][3], quaternion[1][0],
             quaternion[1][1], quaternion[1][2], quaternion[1][3]);
  else
    snprintf(sop_label, sizeof(sop_label), "sop=%g,%g", theta_deg, phi_deg);
  s = 5 * p / 4;

  if (flow == FLOW_OPEN) {
    run_open(phases, count);
    return 0;
  }
  if (seeds > 0) seed = 1;
  do {
    if (flow == FLOW_SCAN) run_scan(phases, count);
    else run_closed(phases, count);
  } while (++seed <= seeds);
  summarize();
  return 0;
}
