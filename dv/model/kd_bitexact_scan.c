#include <string.h>

#include "kd_bitexact_scan.h"

#define SCAN_DWELL 16
#define SCAN_INPUT_TO_MULTIPLY 12  /* a decision reaches the bin multiply with its own word */
#define SCAN_MULTIPLY_TO_METRIC 25
#define SCAN_PASS_GAP 54
#define SCAN_FINAL_PASS 2

static const int scan_count[3] = {33, 7, 7};
static const int scan_step[3] = {128, 32, 8};

static int hypothesis(const kd_bx_scan_t *scan, int index) {
  return scan->centre + (index - (scan->count - 1) / 2) * scan->step;
}

static void begin_pass(kd_bx_scan_t *scan, int pass, int centre) {
  scan->pass = pass;
  scan->count = scan_count[pass];
  scan->step = scan_step[pass];
  scan->centre = centre;
  scan->first = scan->cycle;
  scan->next = 0;
  memset(scan->score, 0, sizeof(scan->score));
}

/* The first hypothesis sets the best and only a strictly larger score replaces it. */
static int best_of_pass(const kd_bx_scan_t *scan) {
  int index, best = 0;
  for (index = 1; index < scan->count; index++)
    if (scan->score[index] > scan->score[best]) best = index;
  return hypothesis(scan, best);
}

static int decide(kd_bx_scan_t *scan, int value, int *cd) {
  if (scan->cycle - scan->decided_at < SCAN_INPUT_TO_MULTIPLY) scan->close_decisions++;
  scan->cd_decided = value;
  scan->decided_at = scan->cycle;
  *cd = value;
  return 1;
}

void kd_bx_scan_reset(kd_bx_scan_t *scan, int p) {
  memset(scan, 0, sizeof(*scan));
  scan->p = p;
  scan->window = 256 / p;
  scan->decided_at = -1000;
  scan->done_at = -1;
}

int kd_bx_scan_decide(kd_bx_scan_t *scan, int scan_start, int scan_forced, int marker,
                      int cfg_cd_value, int cfg_scan_enable, int *cd) {
  long long now = scan->cycle;
  int use_scan, target;

  /* active copies */
  if (marker) {
    scan->cd_value = cfg_cd_value;
    scan->scan_enable = cfg_scan_enable;
  }
  use_scan = scan->scan_enable || scan_forced;

  /* end of a scan: busy up to the flip of its final set */
  if (scan->busy && scan->done_at >= 0 && now > scan->done_at) scan->busy = 0;

  /* scan steps */
  if (scan->busy) {
    if (scan->done_at >= 0) return 0;
    if (scan->next < scan->count) {
      if (now != scan->first + (long long)SCAN_DWELL * scan->next) return 0;
      return decide(scan, hypothesis(scan, scan->next++), cd);
    }
    if (now != scan->first + (long long)SCAN_DWELL * (scan->count - 1) + SCAN_PASS_GAP) return 0;
    if (scan->pass < SCAN_FINAL_PASS) {
      begin_pass(scan, scan->pass + 1, best_of_pass(scan));
      return decide(scan, hypothesis(scan, scan->next++), cd);
    }
    scan->result = best_of_pass(scan);
    scan->done_at = now + SCAN_INPUT_TO_MULTIPLY;
    scan->scans++;
    return decide(scan, use_scan ? scan->result : scan->cd_value, cd);
  }

  /* idle: scan start, commit, source change */
  if (scan_start) {
    scan->busy = 1;
    scan->start = now;
    scan->done_at = -1;
    begin_pass(scan, 0, 0);
    return decide(scan, hypothesis(scan, scan->next++), cd);
  }
  if (marker) return decide(scan, cfg_scan_enable || scan_forced ? scan->result : cfg_cd_value, cd);
  target = use_scan ? scan->result : scan->cd_value;
  if (target != scan->cd_decided && now - scan->decided_at >= SCAN_INPUT_TO_MULTIPLY)
    return decide(scan, target, cd);
  return 0;
}

void kd_bx_scan_metric(kd_bx_scan_t *scan, unsigned long long metric, int valid) {
  int index;
  if (scan->busy && scan->done_at < 0) {
    for (index = 0; index < scan->next; index++) {
      long long block = scan->cycle - (scan->first + (long long)SCAN_DWELL * index) -
                        SCAN_INPUT_TO_MULTIPLY - SCAN_MULTIPLY_TO_METRIC;
      if (block < 0 || block >= SCAN_DWELL || block % scan->window != scan->window - 1) continue;
      if (valid) scan->score[index] += metric;
    }
  }
  scan->cycle++;
}
