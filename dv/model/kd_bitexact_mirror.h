#ifndef KD_BITEXACT_MIRROR_H
#define KD_BITEXACT_MIRROR_H

#ifdef __cplusplus
extern "C" {
#endif

#define KD_BX_MIRROR_TAPS 15
#define KD_BX_MIRROR_CYCLE 148  /* clocks from one row snapshot to the next */
#define KD_BX_MIRROR_LATENCY 137 /* clocks from the snapshot to the new source row */

/* Kernel index of the curvature estimate of one X row; *angle gets the curvature angle in
 * 2^-16 turns. Taps are {re, im} in Q1.10. */
int kd_bx_mirror_estimate(const int x[2][KD_BX_MIRROR_TAPS][2], int *angle);

/* The row filtered by the kernel of the given index, rounded and clamped to +/-2047 */
void kd_bx_mirror_filter(const int x[2][KD_BX_MIRROR_TAPS][2], int index,
                         int source[2][KD_BX_MIRROR_TAPS][2]);

/* DPI access: the row that the two calls below read, and the filtered row */
void kd_bx_mirror_set_tap(int entry, int tap, int re, int im);
int kd_bx_mirror_run_estimate(void);
void kd_bx_mirror_run_filter(int index);
int kd_bx_mirror_source_tap(int entry, int tap, int part);

#ifdef __cplusplus
}
#endif

#endif
