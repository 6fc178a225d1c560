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

Built and tested:

- Lane deskew of +/-8 samples, DC removal, per-lane AGC, Gram-Schmidt IQ correction,
  fractional I/Q skew, clip counting and loss-of-signal detection.
- Overlap-save CD compensation (N = 2P, fully parallel radix-4 FFT and IFFT, zero-phase keep
  window) with coefficients from the CD register and a hitless bank flip on the commit marker.
- Frequency-domain determinant timing detector, second-order loop driving `clkctl_word`, 8/5
  polyphase resampler and Farrow interpolator.
- 2x2 butterfly equalizer with 15 complex T/2 taps and a +/-2 symbol aligner. Taps are loaded
  over APB and handed over as a whole set.
- 24-bit NCO derotation from the FOE register.
- Two-stage blind phase search (8 + 8 angles, 33-symbol window across word boundaries) with
  a carried quadrant unwrap and early block estimates.
- Training detection per output, exact position from a four-reference correlation, superframe
  lock with hysteresis, swap and conjugation, coarse frequency offset and the initial quadrant.
- Gray max-log LLRs for QPSK and 16QAM, 6-bit symmetric saturation, erasures for words that
  are not clean.
- APB4 registers with staging, an atomic COMMIT aligned to the superframe, counters, monitors,
  irq and a 4,096-symbol capture buffer with a one-shot loss-of-lock trigger.

Not built yet: the blind CD scan, equalizer adaptation (CMA, RDE, pilot and DD LMS, leakage,
COG, singularity reinitialization), the fine frequency loop and the use of the coarse offset,
pilot slip correction, the SNR estimate and automatic LLR scale, the same-polarization report,
the DGD monitor and the acquisition sequencer. Until they exist the block runs with static taps
loaded over APB, the NCO increment and LLR scale from registers, and manual mode
(MODE.SEQ_ENABLE has no effect). See the known issues.

## Layout

| Path | Content |
|---|---|
| `rtl/` | RTL, `kd_p128.f` (shipped build) and `kd_p16.f` (reduced build), table generators in `rtl/gen/` |
| `dv/tb/` | top-level testbench |
| `dv/model/` | C model over DPI: transmitter, channel, synthesizer, theory and ideal receiver |
| `dv/unit/` | unit testbenches |
| `dv/bitexact/` | bit-exact comparisons of units against C models written from the unit notes |
| `dv/bind/` | bound checker modules |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | mutant table and scripts |
| `doc/` | interface specification, microarchitecture, unit notes, design review, verification |
| `sw/kd_regs.h` | register header |
| `syn/` | synthesis and layout configuration |

## Running

The test command is `make -j4 JOBS=3 lint elab test coverage formal mutants`, which `.ci/run`
calls after checking that the tools are on PATH. The flow needs Verilator 5.052, slang, Yosys
with `read_slang`, SymbiYosys with bitwuzla and gcc.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the P = 128 and P = 16 builds |
| `make elab` | Yosys `read_slang` of the P = 16 build, no latch, loop, undriven or multiply driven net |
| `make test` | theory check, unit testbenches, bit-exact unit comparisons, top-level tests at P = 16 and four at P = 128 |
| `make coverage` | line, branch and cover-point coverage of the RTL over the unit and P = 16 top-level tests |
| `make formal` | SymbiYosys proofs and their simulation counterparts |
| `make mutants` | the mutant table, each row on its own copy of the tree |
| `make theory` | double-precision model against Gray QPSK and 16QAM theory |
| `make synth`, `make pnr` | synthesis and per-unit layout, outside CI and not yet run |

Tests that fail today are listed in `KNOWN_FAIL` in the Makefile and below. They run, report
XFAIL, and do not fail the target.

## Measured results

Figures from the CI command on an 8-core machine, P = 16 unless stated.

| Figure | Measured | Requirement | Make target |
|---|---|---|---|
| Tag latency, every top-level test at P = 16 and P = 128 | 105 clocks, one constant | at most 120, constant | `make test` |
| Tag and valid path at P = 16 | proved, unbounded | | `make formal` |
| Double-precision model against Gray theory at BER 1e-2 and 1e-3 | QPSK -0.008 and +0.021 dB, 16QAM +0.008 and -0.001 dB | within 0.1 dB | `make theory` |
| QPSK and 16QAM at 30 dB, static taps, two superframes | 0 bit errors, saturation counters 0 | | `make test` (smoke_qpsk, smoke_16qam) |
| Lane skew of +8 and -8 samples, DC, I/Q gain and phase imbalance and I/Q skew | clean link, BER penalty under 0.1 dB at 10.71 dB | | `make test` (lane_skew, iq_impairments) |
| All-zero ADC input for 512 clocks, then the signal back without reset | LOS set and cleared, saturation counters 0, link clean | | `make test` (zero_input) |
| Timing lock from +20 ppm and 0.3 sample | 302 clocks (seed 1) | 512 clocks | `make test` (timing_lock_time) |
| QPSK at 30 dB at P = 128 | 0 bit errors over 127,008 bits | | `make test` (top128 smoke_qpsk) |
| QPSK at 30 dB and +/-1,600 ps/nm at P = 128 | +1,600 fails (BER 0.5), -1,600 error free with SAT_TIMING 10 | clean, no saturation | `make test` (top128 cd_qpsk) |
| 16QAM at 30 dB at P = 128 | 0 bit errors, SAT_CPR 1 | clean, no saturation | `make test` (top128 smoke_16qam) |
| 16QAM BER at 13.90 dB, static MMSE taps, 2^17 symbols per polarization | 1.31e-2 | 1.1e-2 at P = 128 over 2^20 symbols | `make test` (ber_16qam) |
| Bit-exact comparison of each path unit with its C model | 6 of 7 units match | all | `make test` (bitexact) |
| Every LLR of every P = 16 top-level test against the chained bit-exact models | 0 mismatches | 0 | `make test` (top16) |
| Line and branch coverage of the RTL | 98.3 % and 97.7 %, 11 of 11 cover points | 90 % | `make coverage` |
| Mutants | 28 of 30 killed, 2 waived | survivors need a test, at most 2 waived | `make mutants` |
| Formal proofs (tag path, commit atomicity, phase-search selection and unwrap) | all pass, unbounded | | `make formal` |
| Verilator build of the top-level testbench | 4.5 min at P = 16, 4.0 min at P = 128 (C++ at -O0) | | `make test` |
| Simulation speed of the top-level testbench | 2,080 to 2,240 clocks/s at P = 16, 44 to 45 clocks/s at P = 128 | | `make test` |
| Whole CI command | 19 min | about 30 min | `.ci/run` |

## Known issues

Failing tests, kept in the suite:

- `top16:ber_16qam` reads a BER of 1.31e-2 against the 1.1e-2 target at 13.90 dB, at P = 16 with
  static MMSE taps, because adaptation is not built. The requirement itself is set at P = 128
  over 2^20 symbols against the same-algorithm double model, which does not exist yet.
- `top128:cd_qpsk:cd=1600` reads a BER of about 0.5 and `top128:cd_qpsk:cd=-1600` counts 10
  words in SAT_TIMING. Until the CD commit reaches kd_cdcomp (clock 524) the timing detector
  works on uncompensated bins, its angle is noise, and the loop integrates it and hits the
  turn-count limit. After the commit it needs about 860 clocks to pull back, and the frame can
  lock and the measurement start inside that pull-in. The fix to make is a restart of the
  timing acquisition when the marker reaches the detector while the loop is unlocked. The P = 16
  runs up to +/-10,000 ps/nm are clean because their CD has little effect at that symbol rate.
- `top128:smoke_16qam` is error free but SAT_CPR counts one word: while the static taps sit at
  the wrong T/2 position a symbol of magnitude 2069 reaches kd_cpr, and its rotation exceeds
  2047. It is open whether the rule for inputs in range should cover that trial position.
- `bitexact:kd_timing` matches the design for the first 6,000 to 11,000 clocks of every seed and
  then parts where freeze, reacquire or a stop of the loop meet the unwrap and lock state. The
  kd_timing note does not define those interactions yet, so it is open which side is wrong.

Targets not measured, because the features behind them are not built:

- Accuracy at P = 128 over 2^20 symbols against the same-algorithm double-precision receiver.
- Acquisition within 4,096 clocks, tracking at 500 krad/s and 500 kHz, and the corner cases
  (outputs on one polarization, phase-noise slip, wrong-sign CD, +/-2.5 GHz offset, all-zero ADC
  input at the top level).
- Sequencer progress, which has no formal proof because the sequencer is not built.
- Pilot slip correction. A model of the phase search slips the unwrap about once in 360,000
  16QAM blocks at 13.9 dB, which the correction must catch.

Weaknesses and gaps:

- QPSK at 9.18 dB (theory BER 2e-3) with static taps: one seed in three locked the frame with a
  BER of 0.5, a drop from 30 dB to 9.18 dB after lock gave a BER of 0.49 with no loss of lock,
  and SAT_CPR counted one word during acquisition. These look like uncorrected quadrant slips.
  No test in the suite covers them yet.
- The bit-exact chain check compares every LLR at P = 16 only, and it takes the outputs of
  kd_frame, kd_adapt and kd_ctrl from the design, because those units have no bit-exact model.
- The top-level `cd_qpsk` at P = 16 uses 200 ps/nm by default, which spreads the pulse by a
  fraction of a sample.
- `make synth` and `make pnr` have not been run, so there are no timing, area or layout figures.
  kd_frame has about 2,000 adders per output at P = 16 and will likely need a slice for layout.
  The capture read mux in kd_ctrl (256:1 at P = 128) is not timed.
- The netlist test from X in Icarus has not been run. Icarus cannot compile the RTL itself
  (packed struct arrays), and Verilator is two-state, so the X assertions cannot fail in
  simulation.
- The kd_cdcomp coefficient banks are 12 kbit of flip-flops at P = 128, over the 4,096-bit
  wrapper rule, because every entry is read in every clock.
- Two mutants are waived (rows 2 and 19 of the table, reasons there).
- kd_timing: the Godard fading case can only be shown at P = 128 (six bin pairs per block at
  P = 16), the reduced build resets to lower loop gains, and `clkctl_word` moves several hundred
  LSB per clock even at high SNR.
- kd_cpr: a single QPSK phase step above about 0.55 rad can slip. The early block estimates are
  the raw phase modulo pi/2, 15 clocks after the word, and none exist at P = 16.
- kd_ingest: the five-tap I/Q skew interpolator leaves -24.9 dB at 0.25 sample and -21.5 dB at
  0.5 sample.
- MODE.SEQ_ENABLE has no effect, DGD, SNR_X and SNR_Y read 0, and LLR_SCALE_AUTO gives a scale
  of 1.0.
- The testbench is not clean under Verilator `-Wall`. The RTL is.
