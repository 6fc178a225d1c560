# Kiama-DSP

Kiama-DSP is the receive equalizer and carrier-recovery block of a 400G-class coherent-lite
optical receiver, written in SystemVerilog. It takes four 8-bit ADC lanes at 5/4 samples per
symbol and delivers max-log soft bits to the FEC over AXI4-Stream, at 128 symbols per
polarization per clock on one 384 MHz clock, with a fixed latency of 105 clocks.

```
 ADC XI XQ YI YQ (4 x 160 x 8 bit)                                   AXI4-Stream, no TREADY
      |                                                              (2 x 128 x 4 LLRs)
      v                                                                       ^
 +-----------+   +-----------+   +-----------+   +---------+   +--------+   +--------+   +----------+
 | kd_ingest |-->| kd_cdcomp |-->| kd_timing |-->| kd_mimo |-->| kd_foe |-->| kd_cpr |-->| kd_demap |
 | deskew DC |   | overlap-  |   | TED, loop |   | 2x2x15  |   | NCO    |   | blind  |   | LLRs     |
 | AGC IQ    |   | save CD   |   | resampler |   | aligner |   |        |   | phase  |   |          |
 +-----------+   +-----------+   +-----------+   +---------+   +--------+   +--------+   +----------+
   12 clk          30 clk          16 clk    |     9 clk   ^     6 clk        26 clk        5 + 1 clk
                                             v             |
                                       clkctl_word    +----------+  +----------+  +----------+
                                       (synthesizer)  | kd_adapt |  | kd_frame |  | kd_ctrl  |<-- APB4
                                                      | taps     |  | lock     |  | regs     |--> irq
                                                      +----------+  +----------+  +----------+
```

## Features

Built and tested at the top level at P = 16, and at P = 128 in the tests that the results name:

- Lane deskew of +/-8 samples, DC removal, per-lane AGC, Gram-Schmidt IQ correction,
  fractional I/Q skew, clip counting and loss-of-signal detection.
- Overlap-save CD compensation (N = 2P, fully parallel radix-4 FFT and IFFT, zero-phase keep
  window) with coefficients from the CD register or the blind scan and a hitless bank flip on
  the commit marker.
- Blind CD scan: 33 hypotheses 128 ps/nm apart, then 7 at 32 and 7 at 8 ps/nm around the best,
  done 878 clocks after its start. The scan result is in use whenever the scan is enabled or
  forced.
- Frequency-domain determinant timing detector (with a tapered partner bin in the reduced
  build), second-order loop driving `clkctl_word`, 8/5
  polyphase resampler and Farrow interpolator. Turns of the unwrap are counted only in
  acquisition, and the timing acquisition restarts on a reacquire and when a new CD set reaches
  the detector while the loop is unlocked.
- 2x2 butterfly equalizer with 15 complex T/2 taps and a +/-2 symbol aligner. Taps are loaded
  over APB and handed over as a whole set. The output is clamped at +/-2,880 in a 13-bit word, so
  no rotation after it can saturate.
- Adaptive equalizer: CMA, radius-directed, pilot-aided and decision-directed LMS on one
  16-symbol block per polarization per clock, per-mode step sizes set from the signal scale,
  leakage, a centre-of-gravity steer to the timing loop measured per row, and singularity
  detection with a Y-row reinit mirrored about the X row's centroid. Blind CMA from the centre
  spike converges with a random SOP, 2 dB PDL and 30 ps DGD, and DD tracks 500 krad/s of SOP
  rotation. After 4,096 CMA words the CMA step drops to ADAPT.MU_CMA_TRACK, so a long CMA run
  holds its taps still. CMA starts from the centre spike, or from the spike on tap 6 where the timing loop has settled
  with tap 7 between symbols, chosen by the power of the two T/2 parities in the first 64 clocks
  of CMA. The tap-update delay is 44 clocks in every mode.
- 24-bit NCO derotation, loaded with the coarse offset from the training and then tracked by a
  third-order fine loop on a fourth-power differential-phase estimator, at +2.5 and -2.5 GHz
  and through a sweep across the range.
- Two-stage blind phase search (8 + 8 angles, 33-symbol window across word boundaries) with
  a carried quadrant unwrap, early estimates of every block 16 clocks after the word, and slip
  correction on two agreeing pilots, counted in SLIPS.
- Training detection per output, exact position from a four-reference correlation, superframe
  lock with hysteresis and a pilot-agreement check that refuses or drops a link whose pilots
  turn at random, swap and conjugation, coarse frequency offset and the initial quadrant.
- Noise variance and SNR per polarization from the pilots, and the LLR scale from the noise
  variance by a Newton reciprocal when LLR_SCALE_AUTO is set. The noise is the spread of the
  pilots about their quadrant corners, held to at most 1/8 above the spread of the pilot
  magnitude, so the phase search's own error is not counted as noise.
- Acquisition sequencer (CD scan, timing, CMA, FOE, frame, then RDE, pilot-aided and DD) with
  its bounds, a convergence test on the equalizer output before training detection opens in
  CMA, reacquisition on timeout, loss of lock or LOS, and the time of every state in registers.
- DGD monitor from the taps in use and the aligner settings, a weighted mean of the differential phase of the 2x2
  response over six segments across +/-0.45/T, in 0.1 ps.
- Gray max-log LLRs for QPSK and 16QAM, 6-bit symmetric saturation, erasures for words that
  are not clean.
- APB4 registers with staging, an atomic COMMIT aligned to the superframe, counters, monitors,
  irq and a 4,096-symbol capture buffer with a one-shot loss-of-lock trigger.

A double-precision receiver in C runs the same algorithms as the RTL and gives the accuracy
baseline (`make accuracy`). `make synth` synthesizes each unit hierarchically at P = 128 and
times it before placement (see its section). `make pnr` lays out one module of the P = 16 build
through the stock OpenROAD flow and reads back its routing and corner timing.

## Layout

| Path | Content |
|---|---|
| `rtl/` | RTL, `kd_p128.f` (shipped build) and `kd_p16.f` (reduced build), table generators in `rtl/gen/` |
| `dv/tb/` | top-level testbench |
| `dv/model/` | C model over DPI: transmitter, channel, synthesizer, theory, ideal and same-algorithm receivers, bit-exact unit models |
| `dv/unit/` | unit testbenches |
| `dv/bitexact/` | bit-exact comparisons of units against C models written from the unit notes |
| `dv/bind/` | bound checker modules |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | mutant table and scripts |
| `doc/` | interface specification, microarchitecture, unit notes, design review, verification |
| `sw/kd_regs.h` | register header |
| `syn/` | synthesis and layout configuration |

## Running

The test command is `make -j$(nproc) formal mutants test lint elab coverage`, which `.ci/run`
calls after checking that the tools are on PATH. The flow needs Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys with bitwuzla, eqy and gcc. Formal and the mutants come first in the command so
that they start at once. Lint, elaboration, the unit builds and the mutants run at a lower priority,
and the top-level builds and runs take the cores they need. The P = 128 top-level build, the P = 128
lint and slang and the P = 16 elaboration take 6 to 9 GB each, so they hold a lock and run one
at a time. The tests come ahead
of lint in the command, so the P = 128 build takes the lock first.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the P = 128 and P = 16 builds, and Verilator `-Wall` on each testbench top in a run of its own, with the waivers of `dv/tb_lint.vlt` |
| `make elab` | Yosys `read_slang` of the P = 16 build, no latch, loop, undriven or multiply driven net |
| `make test` | theory check, unit testbenches at P = 16 and P = 128, bit-exact unit comparisons, top-level tests at P = 16 and P = 128 |
| `make unit128` | the unit tests of `UNIT_TESTS_P128`, on testbenches built from the P = 128 file list |
| `make coverage` | line, branch and cover-point coverage of the RTL over the unit tests and the P = 16 top-level list |
| `make formal` | SymbiYosys proofs and their simulation counterparts |
| `make mutants` | the mutant table, each row on its own copy of the tree |
| `make theory` | double-precision model against Gray QPSK and 16QAM theory |
| `make accuracy` | Es/N0 at which the same-algorithm double-precision receiver gives a DP-16QAM BER of 1.0e-2 |
| `make loss` | the same-algorithm receiver and the bit-exact data path at 14.11 dB, at P = 128 and P = 16, with static taps |
| `make snr_model` | the pilot noise estimates and pilot turn counts of the double-precision receiver at P = 16, QPSK at 8 and 11 dB and 16QAM at 8 to 20 dB |
| `make tolerance` | the FOE_INC_MON tolerance figures of the interface specification |
| `make dgd_cases` | the kd_dgd unit-test tap sets of the monitors test (channel model) and of the double-precision receiver adapted on the adapt_dgd channel |
| `make seeds` | the P = 128 acquisition, adaptive accuracy, tracking and corner tests over seeds 1 to 5, with the worst figure of each test, outside CI |
| `make netlist UNIT=name` | the unit at P = 16 through the flow's yosys step, started from X in Icarus with the PDK's cell models, then its own unit tests in Verilator on the netlist, and the same on its routed netlist when `make pnr` has left one, outside CI |
| `make synth` | hierarchical synthesis with pre-placement timing of every unit at P = 128, outside CI |
| `make pnr MODULE=name [PARAMS="NAME VALUE"] [SLICES="slice ..."]` | one module of the P = 16 build through the stock OpenROAD flow on ASAP7, with the RAM wrappers on ASAP7 RAM macros and the named slices as the abstract views of their own runs, then its routed nets, DRC count and worst setup and hold slack at WC and BC, failing on any miss, then its own abstract views, outside CI |

Tests that fail today are listed in `KNOWN_FAIL` in the Makefile and below. They run, report
XFAIL, and do not fail the target.

## Measured results

Figures from the make targets on an 8-core machine, P = 16 unless stated, seed 1.

| Figure | Measured | Requirement | Make target |
|---|---|---|---|
| Tag latency, every top-level test at P = 16 and P = 128 | 105 clocks, one constant | at most 120, constant | `make test` |
| Tag and valid path at P = 16 | proved, unbounded | | `make formal` |
| Sequencer progress to lock or reacquisition | proved, unbounded, at reduced bounds | within its bound | `make formal` |
| Double-precision model against Gray theory at BER 1e-2 and 1e-3 | QPSK -0.008 and +0.021 dB, 16QAM +0.008 and -0.001 dB | within 0.1 dB | `make theory` |
| Es/N0 at which the same-algorithm receiver gives a DP-16QAM BER of 1.0e-2 at P = 128, 2^20 symbols per polarization | 14.11 dB with static MMSE taps (theory 13.90 dB), 14.34 dB adapting from the start spike with the sequencer | | `make accuracy` |
| Loss split at 14.11 dB, P = 128, 2^20 symbols per polarization, seeds 1 to 5 | ideal 0.870e-2, same algorithm with known phase 0.917e-2, with the phase search 0.995e-2, bit-exact data path 1.009e-2 (1.013e-2 with frequency tracking) | 1.1e-2 | `make loss` |
| RTL BER at P = 128 at the static figure, 2^20 symbols per polarization, static MMSE taps | 1.005e-2 at 0 Hz, 1.45e-2 at +2.5 GHz (known issues) | 1.1e-2 | `make test` (top128 accuracy) |
| RTL BER at P = 128 at the adaptive figure (14.34 dB), sequencer from reset, 2^20 symbols per polarization | 1.019e-2 at 0 Hz, 1.017e-2 at +2.5 GHz, DD with lock in 1,229 clocks with no reacquisition | 1.1e-2 | `make test` (top128 accuracy_adapt) |
| Acquisition at P = 128 with the scan on at the adaptive accuracy Es/N0, 16QAM, +/-1,600 ps/nm, +/-2.5 GHz, 30 ps DGD, random SOP, four corners | DD mode with lock in 2,186 to 2,635 clocks, no reacquisition | 4,096 | `make test` (top128 acq_accuracy) |
| Tracking at P = 128 with 500 krad/s SOP rotation and 500 kHz linewidth under DD at 14.11 dB, 2^20 symbols per polarization | BER 1.18e-2, no slip | 1.3e-2, no uncorrected slip | `make test` (top128 tracking) |
| QPSK and 16QAM at 30 dB, static taps | 0 bit errors, saturation counters 0, at P = 16 and P = 128 | | `make test` (smoke_qpsk, smoke_16qam) |
| Lane skew of +8 and -8 samples, DC, I/Q gain and phase imbalance and I/Q skew | clean link, IQ penalty 0.105 dB | 0.5 dB | `make test` (lane_skew, iq_impairments) |
| All-zero ADC input for 512 clocks, then the signal back without reset | LOS set and cleared, saturation counters 0, link clean | | `make test` (zero_input) |
| Blind CMA from the centre spike, random SOP, 2 dB PDL, 30 ps DGD | clean link after RDE and DD | | `make test` (adapt_blind) |
| Both equalizer outputs on one polarization, P = 16 and P = 128 | reinit counted (one at P = 128), lock, clean link | | `make test` (adapt_same_pol, top128 adapt_same_pol) |
| X and Y one and two symbols apart | clean link under DD | | `make test` (adapt_align) |
| DD tracking of 500 krad/s SOP rotation | clean link, 3.33 rad turned | | `make test` (adapt_sop_track) |
| COG steer under DGD and PDL | tap centre 7.002 (spread 0.006), steer -104 (spread 19), Farrow phase peak 21 of 512 | settles, no clamp | `make test` (adapt_cog) |
| Tap-update delay | 44 clocks in every mode | at most 48, constant | `make test` (unit kd_adapt, bound checker) |
| Frequency offset of +2.5 and -2.5 GHz | clean link, increment within 0.00115 rad per symbol of the channel at lock at P = 16, and within 0.00025 and 0.00193 rad per symbol at P = 128 | 0.003 rad per symbol | `make test` (foe_offset, top128 foe_offset) |
| Acquisition at P = 128 with the sequencer, cases 0 to 3, seeds 1 to 5 | DD mode with lock in 1,899 to 3,371 clocks, no reacquisition in 20 runs | 4,096 | `make seeds` |
| Acquisition at P = 128 with the scan on at the accuracy Es/N0 (16QAM, 14.34 dB), +/-1,600 ps/nm, +/-2.5 GHz, 30 ps DGD, random SOP, four corners, seeds 1 to 5 | DD mode with lock in at most 3,434 clocks, one reacquisition in 20 runs (seed 4) | 4,096 | `make seeds` (acq_accuracy) |
| CD register of the wrong sign at P = 128, seeds 1 to 5 | DD with lock in 2,636 to 3,020 clocks, one reacquisition each | | `make seeds` |
| Adaptive accuracy at P = 128 at 0, +2.5 and -2.5 GHz, sequencer from reset, seeds 1 to 5 | worst BER 1.0349e-2 (+2.5 GHz, seed 4), DD with lock in 1,229 clocks and no reacquisition in 15 runs | 1.1e-2 | `make seeds` |
| Tracking at P = 128, seeds 1 to 5 | BER 1.179e-2 to 1.434e-2, above the target on seeds 3 and 4 (known issues), no uncorrected slip | 1.3e-2, no uncorrected slip | `make seeds` |
| Frequency offset of +2.5 and -2.5 GHz at P = 128, seeds 1 to 5 | worst increment error at lock 0.00205 rad per symbol, clean link | 0.003 rad per symbol | `make seeds` |
| All-zero gap without reset, phase slips and both outputs on one polarization at P = 128, seeds 1 to 5 | relock in at most 2,606 clocks, every phase-slip and same-polarization run passes | | `make seeds` |
| Frequency sweep of 5 GHz | worst error 0.0130 rad per symbol, 0 bit errors | 0.0155 | `make test` (foe_sweep) |
| Phase slips of one and two quarter turns, 1, 24 and 47 symbols after a pilot and at the end of a superframe | errors end exactly at the due point, two slips counted per burst, 0 chain mismatches | within the kd_cpr note's bound | `make test` (phase_slip) |
| QPSK at 9.18 dB, three seeds and a drop from 30 dB | BER 2.7e-3 to 2.8e-3, no wrong window on a locked link | | `make test` (qpsk_low_snr) |
| SNR estimate, QPSK and 16QAM at 8 to 20 dB, seeds 1 to 5 | lock held at every point, QPSK 7.78 to 19.07 dB, 16QAM 6.89 to 19.12 dB; at 8 dB QPSK 7.78 to 8.78 dB and 16QAM 6.89 to 8.52 dB | -2.0 to +0.8 dB | `make top16 SEED=1` to `SEED=5` (snr_estimate) |
| Pilot noise estimates of the double-precision receiver, P = 16, static taps, 2^22 symbols per polarization | 16QAM at 8 dB: corner 6.55, radial 8.05, design 7.49 dB; elsewhere the design within 0.01 dB of the corner estimate | | `make snr_model` |
| Pilot turns of the double-precision receiver at 8 dB, P = 16, per group of 64 pilots | 16QAM: 9.22 and 9.56 changes and 1.35 and 1.40 lone pilots (largest 23 and 9); QPSK: 1.75 and 1.81 changes, 0.88 and 0.91 lone pilots (largest 12 and 7) | | `make snr_model` |
| LLR statistics under the automatic scale, QPSK at 8 dB | calibration 0.839 | 0.8 to 1.25 | `make test` (llr_auto) |
| Saturation invariant at P = 128: inputs at 15 and 32 LSB RMS per lane, 1,600 ps/nm, 30 ps DGD and a random SOP, through acquisition | every saturation counter 0, clip rate 8.05e-5 at 32 LSB | 0 | `make test` (top128 sat_invariant) |
| Acquisition at P = 128 with the sequencer, +/-1,600 ps/nm, 30 ps DGD, +/-2.5 GHz, random SOP, four superframe phases | DD mode with lock in 2,155 to 2,475 clocks, DD complete at 2,285 to 2,603, no reacquisition | 4,096 | `make test` (top128 acq_time) |
| Acquisition at P = 128 at the worst superframe phase of case 0 (1,600 ps/nm, +2.5 GHz), found by eight probe acquisitions | CMA exit at 1,972 to 2,227 clocks over the probes, DD mode with lock in 2,617 clocks at the worst phase (2,176), no reacquisition | 4,096 | `make test` (top128 acq_time:case=0:worst_phase) |
| CD register of the wrong sign at P = 128, then an unrelated commit | scan result 1,592 ps/nm, DD with lock in 3,020 clocks, CD_IN_USE kept, saturation counters 0 | | `make test` (top128 acq_wrong_cd) |
| Acquisition with the sequencer at P = 16, all-zero gap and forced loss | relock in 4,535 and 3,707 clocks | | `make test` (acq_zero_input, acq_lock_loss) |
| All-zero gap without reset at P = 128 | relock in 2,606 clocks | | `make test` (top128 acq_zero_input) |
| Phase slips at P = 128, the same four bursts | errors end exactly at the due point, two slips counted per burst, 0 chain mismatches | within the kd_cpr note's bound | `make test` (top128 phase_slip:chain) |
| kd_cpr unit test at P = 128, every scenario including forced pilot slips under the four reference maps and corner training | bit for bit against the model, 8 corrections per slip scenario, no block a quarter turn off outside the correction time, 84 training windows per run within limit | | `make unit128` (kd_cpr default) |
| DGD engine against 300 random tap sets built from a known DGD, rows moved by whole symbols and undone by the aligner settings | worst error 0.0050 T | 0.025 T | `make test` (unit kd_dgd) |
| DGD engine on the double-precision receiver's taps adapted on 1.475 T, under CMA and DD | 1.4936 T and 1.4875 T | 0.025 T | `make test` (unit kd_dgd) |
| DGD monitor at P = 16 on the taps of blind CMA and then DD, 1.475 T (240 ps), random SOP | 241.5 to 241.9 ps under CMA, 240.8 to 241.0 ps under DD, settle check met on seeds 1 to 4 | 0.025 T (4.1 ps) | `make test` (adapt_dgd) |
| DGD monitor on the static taps of a one-symbol DGD | 162.5 ps against 162.8 ps | 0.025 T (4.1 ps) | `make test` (monitors) |
| DGD monitor at P = 128 on the taps of blind CMA and then DD, 30 ps DGD, random SOP | 29.7 to 29.8 ps under CMA and under DD, settle check met at the 12th read (1.95 %) | 0.025 T (0.51 ps) | `make test` (top128 adapt_dgd) |
| FOE_INC_MON at +1 GHz, KI_SHIFT 10 | 0.00001 rad per symbol off | 0.00294 (interface specification) | `make test` (monitors) |
| Wrong link in lock (polarizations swapped), QPSK and 16QAM | lock lost 627 clocks after the swap, relock 2,447 clocks later | 921 clocks | `make test` (frame_wrong_link, frame_wrong_link:qam) |
| kd_cdcomp twiddle slices against the twiddle table, all 256 indices in both directions | 10,239,488 outputs, 0 errors | | `make test` (unit kd_cdcomp_twiddle) |
| Blind CD scan time | 878 clocks | 1,024 clocks | `make test` (unit kd_cdcomp) |
| Noise estimate arithmetic, 200 superframes of pilots (half with up to 20 degrees RMS phase error), 400 random and 36 limit cases, and kd_frame_pilot at the symbol clamp over 252 and 444 pilots | every scale and SNR within 0.1 % plus one LSB below the formula, sums exact over a superframe, saturated and not clean over 444 pilots | | `make test` (unit kd_frame_noise) |
| Timing lock from reset | 326 clocks | 512 (sequencer bound) | `make test` (timing_lock_time) |
| Timing loop at P = 16, QPSK at 9 dB from +20 ppm, 2^20 symbols per polarization, kd_timing unit bench | lock at clock 379, no loss of lock, sampling phase within 0.091 T/2 | lock within 512, no loss | `make test` (unit kd_timing low_snr) |
| Timing loop at P = 128, QPSK at 9 dB from +20 ppm, 12,000 clocks, kd_timing unit bench | lock at clock 378, no loss of lock, sampling phase within 0.151 T/2 | | `make unit128` (kd_timing low_snr) |
| Timing at P = 128 on static taps over 2^20 symbols per polarization, QPSK at 7.33 dB | TIMING_LOCKED in 122 of 122 polls, no loss of lock, sampling phase -0.041 to +0.017 symbols, BER 1.24e-2 | phase within +/-0.5 symbol, BER at most 2.0e-2 (twice theory) | `make test` (top128 timing_low_snr) |
| The same with 16QAM at 14.11 dB, counted from two superframes after lock | TIMING_LOCKED in 122 of 122 polls, no loss of lock, sampling phase -0.005 to +0.017 symbols, BER 1.004e-2 | BER at most 1.1e-2 | `make test` (top128 timing_low_snr:qam) |
| Every LLR of the passing P = 16 top-level tests against the chained bit-exact models | 0 mismatches | 0 | `make test` (top16) |
| Every LLR of smoke_qpsk, smoke_16qam, acq_time case 1 and phase_slip at P = 128 against the chained bit-exact models | 0 mismatches | 0 | `make test` (top128 entries with `chain`) |
| Line and branch coverage of the RTL, passing unit tests and the passing P = 16 top-level tests | 98.0 % of 4,694 lines and 97.3 % of 5,325 branches, 56 of 56 cover points | 90 %, every cover point | `make coverage` |
| Mutants (deliberate test bugs on copies of the tree), the 53 enabled rows of 55 | 49 killed, 4 proved equivalent with eqy (rows 32, 49, 53, 54), rows 19 and 42 waived and not run | every enabled row killed or proved equivalent, at most two waived | `make mutants` |
| Synthesized netlist of kd_dgd at P = 16 (53,515 cells), from X through reset and one estimate, then its unit test | control output known in 895 checks, `kd_dgd:default` passes with the RTL's figures | every control output known after reset from X | `make netlist UNIT=kd_dgd` |
| Synthesized netlist of kd_ctrl at P = 16 (30,129 cells and the capture RAM model), from X, a read of every register, then its unit test | every control output and register read known in 248 checks, `kd_ctrl:default` passes (38,932 checked transfers) | every control output known after reset from X | `make netlist UNIT=kd_ctrl` |
| CI command on a clean clone, 8 cores | 33 minutes 5 s, largest process 6.7 GB | 30 minutes aimed, 120 at most | `.ci/run` |

The `make test` rows at P = 128 were read from the CI command's run of the present tree.

## Synthesis and timing at P = 128

`make synth` synthesizes every unit at P = 128 on ASAP7 and times it before placement at the slow
corner and 2,604 ps. The hierarchy is kept, copies of a module with the same body are merged so
each unique module is mapped once, and the cell count adds up every instance. Each unique module
is timed on its own, with 30 % of the period outside a unit port, 50 % on each side of a cut
between two modules and 10 % at a RAM pin. A module without a clock is timed inside its parent.
A path from a module input straight to a module output gets only what its two budgets leave, so
it is listed apart and is neither a pass nor a fail. The modules are timed in openroad runs of
about `TIMING_BATCH` cells and port flops each, so the peak memory follows the batch and not the
unit.

| Unit | Cells | Worst register path slack | Worst port-to-port path slack | Run time, peak memory | Make target |
|---|---|---|---|---|---|
| kd_ingest | 3,602,809 | +217 ps (kd_ingest_sample) | -142 ps (kd_ingest_lane, one buffer from a deskew sample) | 318 s, 2.1 GB | `make synth UNITS=kd_ingest` |
| kd_cdcomp | 8,618,742 | +394 ps (a twiddle product slice) | -205 ps (kd_cdcomp, the scan's bank select to the bin slices through three buffers) | 841 s, 3.5 GB | `make synth UNITS=kd_cdcomp` |
| kd_timing | 6,543,337 | +155 ps (kd_timing_loop) | -131 ps (kd_timing_farrow, one buffer to the sample slices) | 384 s, 2.7 GB | `make synth UNITS=kd_timing` |
| kd_mimo | 17,513,012 | +242 ps (kd_mimo_symbol) | -167 ps (kd_mimo, two buffers from a sample slice to a symbol slice) | 328 s, 6.1 GB | `make synth UNITS=kd_mimo` |
| kd_adapt | 2,993,839 | +105 ps (kd_adapt_cog_tap) | -236 ps (kd_adapt_gradient, the aligner setting to the sample slices through four buffers) | 320 s, 2.4 GB | `make synth UNITS=kd_adapt` |
| kd_foe | 1,244,987 | +195 ps (kd_foe) | -100 ps (kd_foe, a wire with a fanout of two) | 116 s, 0.8 GB | `make synth UNITS=kd_foe` |
| kd_cpr | 10,054,439 | +392 ps (kd_cpr_rotate_lane) | -238 ps (kd_cpr_coarse and kd_cpr_fine, four buffers on a broadcast) | 552 s, 6.3 GB | `make synth UNITS=kd_cpr` |
| kd_frame | 7,018,589 | +70 ps (kd_frame_detect_lane) | -168 ps (kd_frame_fine, two buffers from the rotation to the candidate slices) | 1,284 s, 2.9 GB | `make synth UNITS=kd_frame` |
| kd_demap | 951,563 | +202 ps (kd_demap_symbol) | none | 345 s, 2.8 GB | `make synth UNITS=kd_demap` |
| kd_dgd | 45,047 | +272 ps (kd_dgd_cordic) | -95 ps (kd_dgd, a wire) | 66 s, 0.5 GB | `make synth UNITS=kd_dgd` |
| kd_ctrl | 52,587 | +551 ps (kd_ctrl_seq) | -164 ps (kd_ctrl_counters, two buffers on the counter clear) | 54 s, 0.9 GB | `make synth UNITS=kd_ctrl` |

The units ran one at a time from the present RTL. Other builds shared the machine at times, which
changes the run times and not the figures. In kd_cpr, kd_mimo, kd_frame, kd_adapt and kd_ctrl the timing copy gives
every assign a buffer, because openroad's link walks every name of a net once for each of its
names and did not get through kd_cpr's top (thousands of port-to-port assigns) in two tries of 13
and 16 minutes. Those buffers sit on feedthroughs and constants only, are left out of the cell
figures, and add one buffer to a port-to-port path. The other rows are from runs before that
change. kd_frame registers the fine search's cancel, kd_frame_quadrant its lane inputs and
kd_frame_fine_energy its lane select, so every port-to-port path of kd_frame is now a wire or
buffers. The eleven units add up to 58,638,951 cells at P = 128, each unit counted once as kd_top
instantiates it.

Every search rotation of kd_cpr starts from a register in its own module. kd_cpr_search_symbol,
the coarse lane slice, registers its symbol, and the fine rotations sit in kd_cpr_fine_select
behind its select register. The last coarse argmin level leaves without a register and the fine
select takes it in the same clock, so kd_cpr stays 26 clocks deep, the early estimates stay at 16
clocks and every output is unchanged. That path crosses the wiring modules kd_cpr_coarse and
kd_cpr_fine and is timed in three parts, not in one piece: +693 ps in kd_cpr_argmin against half
the period, four buffers, and +920 ps into kd_cpr_fine_select against the other half (read from
`make synth UNITS=kd_cpr_coarse` and `UNITS=kd_cpr_fine`).

Every register path of the eleven units meets the period. The port-to-port paths left are wires or one to
four buffers that the timing run places on a wire with a large fanout.

The paths that the design review named read as follows. The timing loop's worst path is
+155 ps, from `loop_ki_shift` through 24 cells, and the report does not show whether it runs
through the loop sums. The MIMO adder tree sits in kd_mimo_symbol at +242 ps. The capture read
mux is a through path of +667 ps from the RAM read data to the APB read data, and kd_ctrl_capture's
register paths have +720 ps. kd_frame's four-input adds sit in kd_frame_detect_lane, the worst
module of the kd_frame run at +70 ps. The CD coefficient generator (kd_cdcomp_coef) passes inside
the kd_cdcomp run, whose worst module is a twiddle product slice at +394 ps. The figures have no
wires or placement.

## Layout at P = 16

`make pnr MODULE=<module> [PARAMS="..."]` takes one module of the P = 16 build through the stock
OpenROAD flow on ASAP7 at 2,604 ps (384 MHz), with separate minimum and maximum delays on every
port (verification notes, Layout). No unit is laid out whole yet, so the runs so far are slice
bodies of kd_ingest, kd_cdcomp, kd_timing, kd_foe and kd_demap. Every row below has every net
routed, no net open and no router DRC violation. Cells and die area are from the flow's final
report, the time is the sum of its stage times and the memory is that of its largest stage. The
machine was loaded by other runs.

| Module | PARAMS | Cells | Die area (um^2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Time, peak |
|---|---|---|---|---|---|---|
| kd_ingest_deskew | | 441 | 86 | +887.6 / +1,117.4 | +5.6 / +11.9 | 103 s, 1.1 GB |
| kd_ingest_sum | COUNT 20 IN_W 20 OUT_W 25 STAGES 5 | 3,183 | 849 | +448.4 / +906.7 | +6.2 / +7.4 | 233 s, 1.7 GB |
| kd_ingest_sample | | 4,982 | 1,273 | +320.9 / +852.8 | +7.0 / +11.5 | 359 s, 1.9 GB |
| kd_cdcomp_keep | | 429 | 104 | +978.5 / +1,150.8 | +4.4 / +15.0 | 87 s, 1.0 GB |
| kd_cdcomp_twiddle_rotate | TURNS 0 | 315 | 78 | +1,073.3 / +1,198.4 | +8.7 / +14.7 | 102 s, 1.0 GB |
| kd_cdcomp_bfly2 | INVERSE 0 | 654 | 179 | +861.4 / +1,103.7 | +11.3 / +12.7 | 110 s, 1.1 GB |
| kd_cdcomp_twiddle_sum | SWAP 0 COSINE_NEGATIVE 0 SINE_NEGATIVE 0 | 925 | 226 | +795.9 / +1,072.4 | +16.6 / +15.6 | 166 s, 2.9 GB |
| kd_cdcomp_twiddle_product | ANGLE 8 | 2,381 | 630 | +312.2 / +849.8 | +15.3 / +11.8 | 254 s, 1.6 GB |
| kd_cdcomp_bfly4 | INVERSE 0 | 2,062 | 548 | +484.3 / +924.5 | +8.5 / +13.9 | 183 s, 1.4 GB |
| kd_cdcomp_scan | | 2,253 | 565 | +581.5 / +993.3 | +1.5 / +3.8 | 237 s, 1.6 GB |
| kd_sb_pipe | DEPTH 2 | 264 | 66 | +1,084.5 / +1,203.1 | +18.7 / +17.4 | 86 s, 1.0 GB |
| kd_timing_farrow_sample | | 8,386 | 2,093 | +103.0 / +745.7 | +32.7 / +18.8 | 591 s, 2.6 GB |
| kd_timing_loop | | 8,059 | 1,938 | +135.0 / +765.7 | +18.3 / +12.1 | 679 s, 3.5 GB |
| kd_foe_phase | | 1,484 | 395 | +993.9 / +1,161.2 | +5.9 / +10.5 | 366 s, 1.5 GB |
| kd_foe_detect_sum | | 3,995 | 995 | +549.5 / +961.1 | +3.5 / +5.3 | 275 s, 1.8 GB |
| kd_foe_rotate | | 4,921 | 1,261 | +46.6 / +719.5 | +6.0 / +7.8 | 358 s, 1.9 GB |
| kd_demap_symbol | | 4,241 | 1,054 | +205.4 / +788.7 | +10.1 / +10.0 | 340 s, 1.8 GB |

Three runs stop in clock tree synthesis on hold at their ports and are not in the table:
kd_ctrl_capture and kd_adapt_window, the smallest modules with RAM macros, at -225 and -293 ps
after repair, and kd_timing_ted_tree at -75 ps (known issues).

## Known issues

Failing tests, kept in the suite:

- `top128:accuracy:fo_ghz=2.5` reads a BER of 1.45e-2 against 1.1e-2 with static MMSE taps.
  The same-algorithm receiver with the same static taps also misses at +2.5 GHz (1.38e-2 to
  1.64e-2 over seeds), because the static taps do not take up the image of the roll-off edge.
  With adaptation, `top128:accuracy_adapt:fo_ghz=2.5` passes.

Targets not measured or not met:

- `make seeds`: tracking on seeds 3 and 4 reads 1.404e-2 and 1.434e-2 against 1.3e-2, with no
  uncorrected slip. The BER rises with the part of the SOP rotation that mixes the two outputs
  (0.84 and 0.89 of it there, against 0.28 to 0.51 on the passing seeds), and without rotation the
  same seeds read 1.16e-2. The same-algorithm receiver misses in the same order and reads
  1.615e-2 when the whole rotation mixes the outputs (`accuracy_check --linewidth 500e3 --sop-rate
  5e5 --sop 45,180`, verification notes). So the tracking target is not met at the worst SOP
  orientation, which the test's random SOP reaches only on some seeds. No test runs the worst
  orientation.
- Accuracy: the static and adaptive tests pass at 0 Hz on the suite's seed, and the adaptive test
  passes at +2.5 GHz, with little margin. With FOE_LOOP.KI_SHIFT 12, the former reset value,
  seed 2 of the static test read 1.31e-2 because the fine frequency loop wandered. At the reset
  of 14 that seed reads 1.03e-2 at 14.12 dB. Other seeds have not been run at 14.
- The worst superframe phase is searched at the conditions of acq_time case 0 only. Cases 1 to 3
  run at their fixed phases.
- The `make seeds` rows come from a run on the tree before the last change to the start move of
  kd_adapt, which made its verdict meet the taps only inside the tap store (for timing, with the
  same start). The top-level tests of `make test` ran on the present tree. On the tree before the
  start move, accuracy_adapt at -2.5 GHz on seed 2 read 1.298e-2, because kd_frame's coarse offset
  load was about 1.05e-2 rad per symbol off after CMA ended at 1,938 clocks, and the frequency
  loop takes out only a quarter of that within the count (kd_foe note). With the start move it
  reads 1.006e-2. The origin of such a load in the design has not been traced, and the
  same-algorithm receiver also loads 1.3e-2 to 1.8e-2 rad per symbol off on some SOP draws.
- At P = 16, acq_accuracy reacquires once in one or two of its four corners per seed after FOE
  runs into its bound following an early CMA exit, also on the tree before the start move (not
  traced). At P = 128 one of its 20 runs reacquired once.
- The CI command takes about 33 minutes, past its 30-minute aim. The P = 128 top-level build
  alone takes about 20 minutes, and the P = 128 lint, slang, the elaboration and the P = 128 unit
  builds wait for it on the memory lock. No entry was moved to `make seeds`.

Weaknesses and gaps:

- `adapt_dgd` meets its CMA settle check (2 % per 1,024 clocks) only since the CMA gear shift,
  and only at the 9th to 12th of its 16 reads, at 1.83 to 1.99 % at P = 16 and 1.95 % at P = 128. What is left is the
  slow settling of taps that only the leakage holds (kd_adapt note). After the gear, MU_CMA_TRACK 8
  gives a time constant of about 1,250 clocks in 16QAM, too slow to follow fast SOP changes in a
  long CMA run, and after about 20,000 clocks of 16QAM CMA the COG steer walks to its clamp in the
  same-algorithm receiver.
- The bit-exact chain check compares every LLR in the P = 16 tests and in four P = 128 tests.
  It takes the outputs of kd_frame, kd_adapt and kd_ctrl from the design. The CD scan is
  modelled in the chain from the kd_cdcomp note and is checked against the design in acq_time
  case 1 at P = 128.
- The CD scan has an RMS error of about 70 ps/nm at P = 128 in a floating-point model of its
  metric, and its results in the acquisition runs were 1,568, 1,592, 1,616, -1,464, -1,536 and
  -1,584 ps/nm against +/-1,600. At P = 16 the metric is flat and the result is noise.
- At P = 128 the timing loop was seen to lose lock near clock 9,000 to 10,000 at 9 dB in probe
  runs. The cause was the kd_timing unit bench's transmitter, which ran out of symbols after 2^20
  of them; with the transmitter continued, seeds 21 (the one `make unit128` runs) and 1 held lock
  over 12,000 clocks at 9 dB. At the Es/N0 of a 1.0e-2 BER (QPSK at 7.33 dB, 16QAM at 14.11 dB)
  `timing_low_snr` held TIMING_LOCKED at every poll over 2^20 symbols per polarization at
  P = 128 on the suite's seed. Other seeds have not been run. At 7.33 dB and P = 128, closed
  loops around the bit-exact models held lock in every run, but the first lock came after the
  512-clock TIMING bound in three of nine runs (kd_timing note).
- The kd_frame pilot check counts turn changes in QPSK (limit 16 per 64 pilots, from reasoning
  about error rates) and lone pilots, whose turn differs from both neighbours, in 16QAM (limit 15,
  from a binomial model at twice the double-precision receiver's lone-pilot rate at 8 dB, kd_frame
  note). Lone pilots cluster more than the model assumes (up to 8 in a group on the design's own
  pilots, against means of 1.2 to 2.6). A conjugated 16QAM link gives 17 to 20 lone pilots per
  group in the kd_frame unit test, so it is refused by a small margin. At P = 128 a
  confirmation counts only one pilot group. The kd_frame unit test's `qpsk_20db` case at P = 128
  read an output scale 0.01 LSB above the note's formula, because the mantissa of the noise
  estimate is truncated. The second Newton step now takes a margin for it (kd_frame note), and the
  kd_frame_noise unit test checks the bound. The P = 128 kd_frame unit test, built by hand
  (`make build/unit128/kd_frame/Vtb`) and not part of `make test`, passes after the pilot sums
  were made to close together (SNR 19.74 to 20.11 dB at 20 dB). It was not run on the tree before
  that fix, where the corner and energy sums of the next window overwrote the finished ones at
  P = 64 and above before the estimate read them.
- The start spike follows the power ripple of the two T/2 parities. Near 1.5 symbols of DGD the
  ripple fades and the choice is arbitrary, and CMA then ran up to 1,622 clocks in acq_accuracy
  (case 3, seed 3). The spike only ever moves towards tap 0, and no top-level test checks the
  verdict directly.
- The convergence test's 16QAM limit (0.53 of the mean) comes from a model of the test on
  random symbols with Gaussian noise. Below about 11 dB a converged 16QAM output rarely passes
  it and CMA waits for the hold. The same-algorithm receiver has no convergence test and runs a
  2,048-clock CMA hold, so its acquisition differs from the design's.
- In 16QAM at 8 dB the phase search slips about 16 times per superframe and output, and kd_cpr
  turns each back on the second agreeing pilot. The design's pilots change turn 10.3 to 13.1 times
  per group of 64 against 9.2 and 9.6 in the double-precision receiver (`make snr_model`), which
  used to drop lock on seeds 2 to 5 and is why the 16QAM check counts lone pilots. The cause of
  the higher rate in the design has not been traced.
- `ber_16qam` passes at P = 16 on the suite's seed (1.055e-2 at 14.11 dB, the P = 128
  same-algorithm figure). Before the reduced build's detector took its tapered partner bin, it
  read 1.117e-2 to 1.172e-2 on every seed whose timing loop locked at the root of tap shift 0
  (seeds 1 and 4 to 8) and 1.052e-2 and 1.097e-2 at the other root (seeds 2 and 3), with no
  chain mismatch. Other seeds have not been run since. The P = 16 same-algorithm receiver reads
  about 1.09e-2 at 14.11 dB (`make loss`, verification notes), so the margin at P = 16 is small.
  The requirement is set at P = 128, which the accuracy tests measure.
- At P = 16 and 9 dB the kd_timing `low_snr` case passes on its seed, but in closed loops around
  the bit-exact model three of 60 seeds failed one of its checks. Seeds 19 and 57 dropped the lock
  indicator once while the detector error stayed near +0.25 T/2 for about 80 clocks, and seed 47
  first locked at clock 801 (kd_timing note). The tapered partner bin of the reduced build is not
  used at P = 32, where plain pairing gives 0.064 and 0.098 T/2 of detector noise at the two lock
  points, because that build has never run.
- `timing_low_snr:qam` at P = 128 read 1.114e-2 while its count began on the superframe that
  carries the lock, against 1.006e-2 for `accuracy:fo_ghz=0` with the same stimulus in the same
  run. The static BER tests now count from two superframes after lock, as the models do, and it
  reads 1.004e-2. The lock transient is outside every BER figure (see the next bullet).
- `phase_slip` took the span of wrong bits per output beat, which at P = 128 holds 128 symbols
  and two pilots, so it failed there on the test's own accounting, and every burst landed on a
  pilot. It now takes the span per symbol and places its bursts 1, 24 and 47 symbols after a
  pilot, and at P = 128 it runs with the chain check on kd_cpr's corrections.
- LOCKED is set before kd_frame's initial quadrant has reached the output, so one polarization
  can stay turned by half a turn for about 34 clocks after lock (seen as extra errors in
  `timing_low_snr:qam` at P = 128, not traced). The interface specification does not say when,
  after LOCKED, the LLRs become meaningful.
- The register read returns every hardware-set register (STATUS, IRQ_STATUS, monitors,
  counters and acquisition times) as it was in the clock before the access (register map).
- `make synth` times each module on its own, so a chain of logic through two modules shows as two
  port-to-port paths and is not proven either way. Every such path left is a wire or buffers on
  a wire (see the synthesis section).
- kd_ctrl decodes a register write and a command in the setup phase of the APB transfer and
  applies it from flops in the access clock, so a requester must follow every setup phase with its
  access, as APB4 requires. The write strobe and command flops are not reset, so that a transfer
  held through reset acts in the first clock after it. With the bus idle through reset, the kd_ctrl netlist
  leaves reset with every control output and register read known (`make netlist UNIT=kd_ctrl`).
- Parameters that only name a position keep modules of the same size from merging in synthesis:
  the lane of kd_adapt_error_phase and kd_adapt_known_lane (16 bodies each). The two RAM widths
  of kd_adapt share one black box, so the narrower RAM is timed with extra constant or open port
  flops.
- The kd_dgd note's bound for near-singular tap sets (within 0.4 T at 5/3 T) is not a bound. A
  random draw read 2.34 T at 0.448 T. The aligner settings are paired with the taps up to four
  clocks early after a first confirmation.
- foe_offset samples FOE_INC_MON every 256 clocks, so its 256 measured beats at P = 128 give one
  sample of the tracking error.
- adapt_cog uses a DGD and PDL channel as a stand-in for a
  static detector bias, which gives a weak steer. Most top-level results are from one seed.
- The mutant table holds 55 rows, 28 in control and 27 in data logic. Rows 2, 8 and 17 left it
  because their lines are gone, and rows 18, 22 to 25 and 30 follow their statements into the
  kd_cdcomp and kd_frame slice modules (verification notes). Rows 32, 49, 53 and 54 are proved
  equivalent with eqy at P = 16. Rows 19 and 42 are waived, which is the most allowed, and
  neither is proved (reasons in the table).
- `make mutants` fails before building anything if a row's line no longer holds its old text.
- Coverage leaves out the unit tests of KNOWN_FAIL, because a failing test stops before it writes
  its data. The P = 16 top-level tests of KNOWN_FAIL are left out for the same reason.
- The testbench lint step of `make lint` elaborates each of the 23 testbench tops in a Verilator
  run of its own. It took 6 min 41 s and at most 1.55 GB (`tb_top`, 3 min 56 s) on a lightly
  loaded 8-core machine (`make lint`, third command).
- Layout (`make pnr`) has run on 17 slice bodies of kd_ingest, kd_cdcomp, kd_timing, kd_foe and
  kd_demap at P = 16, and all of them pass (layout section). No unit has been laid out whole, the
  other parameter sets of the parameterised slices have not been run, and kd_adapt, kd_cpr,
  kd_frame, kd_mimo, kd_dgd and kd_ctrl have no layout run at all. The run plan is in the
  verification notes.
- kd_ctrl_capture, kd_adapt_window and kd_timing_ted_tree stop in clock tree synthesis on hold at
  their ports (-225, -293 and -75 ps after the flow's repair reaches its buffer limit). The SDC's
  20 ps minimum input delay is taken from an ideal clock at the port, while their clock trees are
  190 to 275 ps deep, so the check loses the whole tree delay. The fix is in the SDC's port model
  (delays taken against the clock tree's latency), which moves every port budget and has not been
  made.
- The RAM wrappers build from the ASAP7 RAM macros (`fakeram7_256x256`, `fakeregfile_64x64`,
  tiled) in `make pnr` only. Every other build and every test uses their behavioural models,
  because the macros have no usable simulation models, so the macro body is never simulated. The
  macro libraries have one corner and are timed as they are at WC and BC.
- `make pnr SLICES=` lays out the rest of a split unit with its slices as abstract views. kd_demap's
  rest synthesizes that way (9,884 cells and 32 kd_demap_symbol abstracts) but has not been laid
  out. A slice with several parameter sets cannot be taken as an abstract yet. kd_mimo_symbol is
  estimated at about 68,400 cells at P = 16, past what one run on this machine takes.
- No netlist has run a top-level test, because the whole design is far past what Verilator and
  Icarus take as a netlist. The kd_dgd and kd_ctrl netlists at P = 16 pass the X test and their
  own unit tests (`make netlist`). The other units have not been tried, and neither of the two
  has a routed netlist. The X test sees only what reaches an output or a kd_ctrl register read,
  so a register without a reset whose X stays inside passes. In Verilator the netlists run on
  our own models of the two flop cells that synthesis uses, because the PDK's table models do not
  act as registers there (verification notes). The kd_ctrl unit test checked 38,932 transfers on
  the netlist and 39,461 on the RTL with the same seed, which has not been traced.
- The testbench lint waives rules on named files only, each with its reason in `dv/tb_lint.vlt`.
  Width changes are still waived per file for the top-level testbench and four of its test
  includes and for the kd_cpr, kd_ctrl, kd_frame and kd_timing unit testbenches. Partly read
  variables are waived only as 'Bits of' messages, so a variable that is never read is reported.
- Verilator 5.052, elaborating several tops in one run, gives a module that one top uses with
  default parameters and another with its own the default parameters below it in both. The
  testbench lint therefore runs once per top, and `kd_cpr_unwrap_props_checker` fails if its
  BLOCKS differs from that of the instance it is bound to. The simulation builds elaborate one top
  each and check every block (a scratch fault in block 2 was caught). SymbiYosys reads the bind
  through slang with the BLOCKS of each task.
- Some unit testbenches leave outputs unchecked: kd_frame's `frame_cpr_ref_map`, kd_cdcomp's
  `cdcomp_timing_bins_new`, and kd_adapt's COG, reinit and saturation outputs in the kd_mimo
  testbench. `adapt_blind` does not judge its CMA and RDE error counts, and under RDE it checks
  about four beats.