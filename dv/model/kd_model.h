#ifndef KD_MODEL_H
#define KD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* CONFIGURATION
 * Keys, all doubles, set before kd_model_start:
 *   p               symbols per polarization per clock (16, 32, 64, 128)
 *   mode_16qam      0 QPSK, 1 16QAM
 *   seed            random seed of data, noise and channel
 *   esn0_db         Es/N0 per polarization, large (99) for no noise
 *   cd_ps_nm        chromatic dispersion
 *   dgd_ps          differential group delay
 *   sop_theta_deg   initial SOP, polar angle on the Poincare sphere
 *   sop_phi_deg     initial SOP, azimuth
 *   sop_rate_rad_s  SOP rotation rate on the Poincare sphere
 *   pdl_db          polarization dependent loss
 *   linewidth_hz    combined laser linewidth (Wiener phase noise)
 *   fo_hz           carrier frequency offset
 *   fo_rate_hz_s    carrier frequency sweep, the offset moves from fo_hz at this rate
 *   burst_symbols   length of the next phase burst in symbol periods
 *   burst_rad       turns the carrier by this much over burst_symbols, from the last sample on
 *   phase_rad       constant carrier phase
 *   clock_ppm       initial sampling-clock frequency error f0
 *   clock_phase     initial sampling phase, fraction of a sample
 *   adc_rms         RMS of each ADC lane in LSB (default 30)
 *   dc_xi, dc_xq, dc_yi, dc_yq          DC offset per lane in LSB
 *   iq_gain_db      Q-lane gain error against I, both polarizations
 *   iq_phase_deg    I/Q phase error, both polarizations
 *   skew_xq, skew_yi, skew_yq           lane delay against XI, in samples (fractional allowed)
 *   sf_phase        superframe position of transmitted symbol 0 (default 0)
 *   mimo_shift      right shift of the MIMO product sum (7 in kd_mimo, a fixed gain of 8)
 *   tap_shift       static taps moved by this many T/2 samples (other root of the timing loop)
 *   tap_design      0 matched filter, 1 MMSE equalizer of 15 taps
 *   blank           1 makes every following ADC word all zero (loss of signal)
 *   sop_jump_deg    extra SOP rotation about the S2 axis (180 swaps X and Y)
 *   sop_axis        axis of the SOP rotation: 0 (1,1,1)/sqrt(3) of the channel frame, 1 to 3
 *                   S1 to S3 of the transmitted polarizations (2 and 3 mix X and Y fully)
 *   jones_sop       1 makes the field SOP2 x DGD x SOP1 from the two Jones matrices below, in
 *                   place of the SOP angles (the static reference taps then do not apply)
 *   sop1_rc_re, sop1_rc_im, sop2_rc_re, sop2_rc_im
 *                   entry of row r and column c (0 or 1) of SOP1 and SOP2
 * esn0_db, fo_hz, fo_rate_hz_s, linewidth_hz, phase_rad, adc_rms, blank, sop_rate_rad_s and
 * sop_jump_deg may also change while the model runs, and burst_rad only acts then. The carrier
 * phase stays continuous when the offset or the sweep changes, and a new SOP rate continues
 * from the angle already reached. */
void kd_model_set(const char *key, double value);
void kd_model_start(void);

/* Derived values: t (time of the last sample in symbols), period_ppm (sample period error in
 * force), clkctl_lock (the word that cancels f0), symbol_rate, esn0_linear, fo_rad (offset at the
 * last sample in rad per symbol), carrier_phase (offset and burst phase at the last sample). */
double kd_model_get(const char *key);

/* SAMPLE STREAM
 * One call per clock n: makes the ADC word of clock n with S = 5p/4 samples per lane. clkctl is
 * the word on the port in clock n - 1 (sampled at the edge that starts clock n). A word driven
 * in clock n - 1 sets the sample period of clock n + 1, two clocks after it was driven. */
void kd_model_step(int clkctl);
/* Sample index (0 = earliest) of lane (0 XI, 1 XQ, 2 YI, 3 YQ) of the last word, -128..127. */
int kd_model_adc(int lane, int index);

/* TRANSMITTED SYMBOLS
 * Global symbol index counts from 0 at the first transmitted symbol, the same on X and Y.
 * Bits c0..c3 of the symbol in bits 0..3, or -1 when the index is no longer kept. */
int kd_model_tx_bits(int pol, long long symbol_index);
long long kd_model_tx_count(void);  /* symbols per polarization sent so far */
/* Superframe position 0..16383 of a transmitted symbol, or -1 for a negative index. */
int kd_model_tx_pos(long long symbol_index);

/* STATIC EQUALIZER
 * Matched-filter taps that bring the design's MIMO output to the decision grid, for the
 * current channel settings. Returns re in bits 11:0 and im in bits 27:16. */
int kd_model_static_tap(int out_pol, int in_pol, int tap);

/* THEORY AND DOUBLE-PRECISION REFERENCES */
double kd_model_theory_ber(int mode_16qam, double esn0_db);
double kd_model_esn0_for_ber(int mode_16qam, double ber);
double kd_model_ideal_ber(int mode_16qam, double esn0_db, long long symbols, int seed);

/* Wall-clock seconds since an arbitrary origin, for simulation speed reports. */
double kd_model_wall_seconds(void);

#ifdef __cplusplus
}
#endif

#endif
