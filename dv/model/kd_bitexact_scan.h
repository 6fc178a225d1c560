#ifndef KD_BITEXACT_SCAN_H
#define KD_BITEXACT_SCAN_H

#ifdef __cplusplus
extern "C" {
#endif

#define KD_BX_SCAN_MAX_HYP 33

typedef struct {
  int p, window;
  long long cycle;

  /* active copies, loaded with the marker at the kd_cdcomp input */
  int cd_value;
  int scan_enable;

  /* coefficient sets */
  int cd_decided;     /* CD of the newest decision */
  long long decided_at;
  int close_decisions; /* decisions less than 12 clocks apart, which the chain cannot model */

  /* scan */
  int busy;
  long long start;
  long long done_at;
  int pass;
  int count, step, centre;
  int next;           /* next hypothesis of the pass to decide */
  long long first;    /* decision cycle of hypothesis 0 of the pass */
  unsigned long long score[KD_BX_SCAN_MAX_HYP];
  int result;
  int scans;
} kd_bx_scan_t;

void kd_bx_scan_reset(kd_bx_scan_t *scan, int p);

/* Decision of one clock, taken before the word on the kd_cdcomp input is filtered. Returns 1
 * when a new set is decided, with its CD in *cd; that set filters the word of this clock. */
int kd_bx_scan_decide(kd_bx_scan_t *scan, int scan_start, int scan_forced, int marker,
                      int cfg_cd_value, int cfg_scan_enable, int *cd);

/* kd_timing metric of the same clock, after the decision */
void kd_bx_scan_metric(kd_bx_scan_t *scan, unsigned long long metric, int valid);

#ifdef __cplusplus
}
#endif

#endif
