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

Every feature is built and tested at the top level at P = 16, and at P = 128 in the tests that the
results name.

- Lane deskew of +/-8 samples, DC removal, per-lane AGC, IQ correction, I/Q skew, clip counting and LOS.
- Overlap-save CD compensation (N = 2P radix-4 FFT) with a hitless coefficient bank flip on commit.
- Blind CD scan of 33 coarse and two rounds of 7 finer hypotheses, done in 878 clocks.
- Frequency-domain timing detector and second-order loop on `clkctl_word`, 8/5 resampler and Farrow.
- 2x2 butterfly equalizer with 15 complex T/2 taps and a +/-2 symbol aligner.
- CMA, RDE, pilot-aided and DD adaptation with a per-tap rate term, leakage, COG steer and singularity reinit.
- 24-bit NCO loaded from the training and tracked by a third-order fine frequency loop.
- Two-stage blind phase search (8 + 8 angles) with slip correction on agreeing pilots.
- Training detection and superframe lock with hysteresis and a pilot-agreement check, and a coarse offset from the two training halves.
- LOCKED at the port and in STATUS rises once a run of pilots after the initial quadrant agrees on both polarizations, counted under the sequencer from ACQUIRED.
- Noise variance and SNR per polarization from the pilots, and an automatic LLR scale.
- Acquisition sequencer with bounds, reacquisition, a return to CMA after a reinitialized row, and the time of every state in registers.
- DGD monitor from the taps in use, in 0.1 ps.
- Gray max-log LLRs for QPSK and 16QAM with 6-bit saturation and erasures.
- APB4 registers with an atomic COMMIT, counters, irq and a 4,096-symbol capture buffer.

The unit notes hold the detail of each feature. A double-precision receiver in C runs the same
algorithms as the RTL and gives the accuracy baseline (`make accuracy`).

## Repository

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

The test command is `make -k -j$(nproc) formal mutants test lint elab coverage`, which `.ci/run`
calls after checking that the tools are on PATH. The flow needs Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys with bitwuzla, eqy and gcc. The largest builds run at most two at a time
under two memory locks (verification notes, CI command).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the P = 128 and P = 16 builds (`lint-p128`, `lint-p16`, `slang-p128`, `slang-p16`), and Verilator `-Wall` on each testbench top in a target of its own (`lint-<top>`), with the waivers of `dv/tb_lint.vlt` |
| `make elab` | Yosys `read_slang` of the P = 16 build, no latch, loop, undriven or multiply driven net |
| `make test` | theory check, unit testbenches at P = 16 and P = 128, bit-exact unit comparisons, top-level tests at P = 16 and P = 128 |
| `make unit128` | the unit tests of `UNIT_TESTS_P128`, on testbenches built from the P = 128 file list |
| `make coverage` | line, branch and cover-point coverage of the RTL over the unit tests and the P = 16 top-level list |
| `make formal` | SymbiYosys proofs and their simulation counterparts |
| `make mutants` | the mutant table, each row on its own copy of the tree |
| `make theory` | double-precision model against Gray QPSK and 16QAM theory |
| `make accuracy` | Es/N0 at which the same-algorithm double-precision receiver gives a DP-16QAM BER of 1.0e-2 |
| `make loss` | the same-algorithm receiver and the bit-exact data path at 14.098 dB, at P = 128 and P = 16, with static taps |
| `make snr_model` | the pilot noise estimates and pilot turn counts of the double-precision receiver at P = 16, QPSK at 8 and 11 dB and 16QAM at 8 to 20 dB |
| `make tolerance` | the FOE_INC_MON tolerance figures of the interface specification |
| `make dgd_cases` | the kd_dgd unit-test tap sets of the monitors test (channel model) and of the double-precision receiver adapted on the adapt_dgd channel |
| `make cma_converge` | the CMA time of the same-algorithm receiver to the first pass of its model of the convergence test, on the listed links and 48 random draws of the target's conditions, outside CI |
| `make loss_tracking` | the same-algorithm receiver and the P = 128 design at 14.11 dB under tracking at the worst SOP orientation: linewidth alone, rotation alone and both, outside CI |
| `make seeds` | the P = 128 acquisition, adaptive accuracy, tracking and corner tests over seeds 1 to 5, with the worst figure of each test, outside CI |
| `make netlist UNIT=name` | the unit at P = 16 through the flow's yosys step, started from X in Icarus with the PDK's cell models, then its own unit tests in Verilator on the netlist, compared line by line with the RTL run of the same seed, and the same on its routed netlist when `make pnr` has left one, outside CI |
| `make synth` | hierarchical synthesis with pre-placement timing of every unit at P = 128, outside CI |
| `make pnr MODULE=name [PARAMS="NAME VALUE"] [SLICES="slice ..."]` | one module of the P = 16 build through the stock OpenROAD flow on ASAP7, with the RAM wrappers on ASAP7 RAM macros and the named slices as the abstract views of their own runs, then its routed nets, DRC count and worst setup and hold slack at WC and BC, failing on any miss, then its own abstract views, outside CI |

Tests that fail today are listed in `KNOWN_FAIL` in the Makefile and below. They run, report
XFAIL, and do not fail the target.


## Measured results

Figures from the make targets on an 8-core machine, P = 16 unless stated, seed 1. The other
figures are in the verification notes (Results in detail). Every BER counts a zero LLR as half an
error and is taken with LLR.SCALE written for 4 steps per nat from the channel noise
(MODE.LLR_SCALE_AUTO at 0), so the share of zero LLRs, and the BER, depend on that scale
(verification notes, Tests).

| Figure | Measured | Requirement | Make target |
|---|---|---|---|
| Tag latency, every top-level test at P = 16 and P = 128 | 105 clocks, one constant | at most 120, constant | `make test` |
| RTL BER at P = 128 at the accuracy Es/N0 (13.903 dB, where the double-precision model gives 1.0e-2), 2^20 symbols per polarization, static MMSE taps | 1.154e-2 at 0 Hz, 1.610e-2 at +2.5 GHz (not met, known issues) | 1.1e-2 | `make test` (top128 accuracy) |
| The same with the sequencer from reset and adaptation | 1.336e-2 at 0 Hz and 1.333e-2 at +2.5 GHz, acquisition in 1,367 clocks as the test counts it, with no reacquisition (not met) | 1.1e-2 | `make test` (top128 accuracy_adapt) |
| The same at 0, +2.5 and -2.5 GHz, seeds 2 and 3 | 1.323e-2 to 1.342e-2, DD with lock in 1,229 to 1,355 clocks with no reacquisition, on an earlier tree (not met) | 1.1e-2 | `make seeds` (accuracy_adapt, run with SEEDS and SEED_TESTS narrowed) |
| RTL BER at P = 16 at 13.903 dB, 2^17 symbols per polarization | 1.215e-2 with the P = 16 timing gains KP_SHIFT 6 and KI_SHIFT 9, 1.197e-2 with 7 and 10 (not met) | 1.1e-2 | `make test` (top16 ber_16qam) |
| Acquisition at P = 128 with the sequencer, +/-1,600 ps/nm, 30 ps DGD, +/-2.5 GHz, random SOP, four superframe phases | DD mode with lock in 1,899 to 2,251 clocks, DD complete at 2,027 to 2,379, LOCKED at the port at 2,164 to 2,516 (393 to 396 clocks after the entry to DD), no reacquisition; at the worst superframe phase found for case 0, 2,299 (LOCKED at 2,564) | 4,096 | `make test` (top128 acq_time, acq_time:case=0:worst_phase) |
| Acquisition at P = 128 at the accuracy Es/N0 with the CD scan on, four corners of CD and offset, 30 ps DGD, random SOP | DD mode with lock in 2,155 to 2,379 clocks and LOCKED at the port at 2,420 to 2,644 with no reacquisition on seed 1, worst lock burst 25 of 512 | 4,096 | `make test` (top128 acq_accuracy) |
| Acquisition on random draws of the target's conditions (CD and offset signs, SOP pair around 30 ps DGD, sampling phase in [0, 1)), 16QAM at 16 dB | seeds 1 to 48 all meet the target with no reacquisition: 45 draws reach DD mode with lock at 1,995 to 2,635 clocks and LOCKED at 2,260 to 2,900, and draws 8, 10 and 12, which reinitialize the Y row, reach LOCKED at 3,540, 3,668 and 3,412; worst lock burst 19 of 512 | 4,096 | `make seeds SEEDS="1 ... 48" SEED_TESTS=acq_random`, `make test` (top128 acq_random draws 8, 10 and 36) |
| Acquisition after CMA puts both outputs on one polarization (16QAM, 16 dB, +/-1,600 ps/nm, +/-2.5 GHz, 30 ps DGD between fixed SOPs, four links, two with fixed noise draws) | DD mode with lock in 3,531 (draw 1, one reinitialization), 2,379 (draw 2), 2,251 and 2,251 (draw 3, noise 12 and 9) clocks, LOCKED at the port 265 clocks later, no reacquisition | 4,096 | `make test` (top128 acq_same_pol and its draws) |
| Words after LOCKED without a reinitialization: P = 128 tracking channel from reset at 14.098 dB with the automatic LLR scale, P = 16 30 ps DGD at 20 dB | worst 17 of 512 bits in a beat of the 64 clocks after the rise, and 20 of 512 at 13.903 dB with LLR.SCALE written, 0 of 64 at P = 16 | below the burst limit | `make test` (top128 lock_tracking:draw=10 and draw=2, top16 lock_dgd:draw=75 and draw=16) |
| Tracking at P = 128 with 500 krad/s SOP rotation and 500 kHz linewidth under DD at 13.903 dB, 2^20 symbols per polarization | BER 1.340e-2, no uncorrected slip (not met) | 1.3e-2, no uncorrected slip | `make test` (top128 tracking) |
| The same on seeds 2 and 3 | BER 1.408e-2 and 1.364e-2, no uncorrected slip (not met) | 1.3e-2, no uncorrected slip | `make seeds` (tracking, run with SEEDS and SEED_TESTS narrowed) |
| Tracking at the worst SOP orientation (rotation about S2 of the outputs), P = 128, seeds 1 to 3 | BER 1.383e-2 (seed 1), and 1.375e-2 and 1.377e-2 on seeds 2 and 3 of an earlier tree, no uncorrected slip (not met) | 1.3e-2, no uncorrected slip | `make test` (top128 tracking:worst), `make seeds` (tracking:worst, run with SEEDS and SEED_TESTS narrowed) |
| The same with the rotation reversed halfway | lock held, no uncorrected slip, BER 1.438e-2 (not judged) | no uncorrected slip | `make test` (top128 tracking:worst:reverse) |
| Conjugated 16QAM link in lock, P = 128, 30 and 14.11 dB, seeds 1 to 5 | refused in every run, lock lost at most 176 clocks after the conjugation | within the test's bound of 235 clocks | `make seeds` (frame_wrong_link:qam:conj, run with SEEDS and SEED_TESTS narrowed) |
| All-zero ADC input for 512 clocks, then the signal back without reset | LOS set and cleared, saturation counters 0, link clean | | `make test` (zero_input) |
| Valid all-zero ADC words after noise, with adaptation started on them before LOS, P = 16 and P = 128 | no training detected, no lock, REINITS 0 and REACQS 0 | | `make test` (frame_zero_energy, top128 frame_zero_energy) |
| P = 16 QPSK link stepped from 12 dB to 7.33 dB after lock, 2^18 symbols per polarization | TIMING_LOCKED and the locked bit held (lost on 3 of 10 draws before the longer lock filter), BER 1.296e-2 with the P = 16 timing gains, 1.232e-2 before (not judged) | a locked link stays locked | `make test` (top16 timing_step_low_snr:draw=1) |
| Both equalizer outputs on one polarization, P = 16 and P = 128 | reinit counted (one at P = 128), lock, clean link | | `make test` (adapt_same_pol, top128 adapt_same_pol) |
| Phase slips of one and two quarter turns, 1, 24 and 47 symbols after a pilot and at the end of a superframe | errors end exactly at the due point, two slips counted per burst, 0 chain mismatches | within the kd_cpr note's bound | `make test` (phase_slip) |
| CD register of the wrong sign at P = 128, then an unrelated commit | DD with lock in 3,029 clocks after one reacquisition, CD_IN_USE kept, saturation counters 0 | | `make test` (top128 acq_wrong_cd) |
| Frequency offset of +2.5 and -2.5 GHz | clean link, increment within 0.00115 rad per symbol of the channel at lock at P = 16, and within 0.00003 and 0.00004 rad per symbol at P = 128 | 0.003 rad per symbol | `make test` (foe_offset, top128 foe_offset) |
| Saturation invariant at P = 128: inputs at 15 and 32 LSB RMS per lane, 1,600 ps/nm, 30 ps DGD and a random SOP, through acquisition | every saturation counter 0, clip rate 8.64e-5 at 32 LSB | 0 | `make test` (top128 sat_invariant) |
| Saturation through the CD scan at P = 128 (-1,600 ps/nm, -2.5 GHz, 30 LSB RMS, sequencer from reset) | every saturation counter 0; over the scan the kd_cdcomp, kd_timing and kd_mimo outputs have an RMS of 60.4, 60.0 and 479 with largest values 4.75, 5.22 and 4.65 times the RMS, and no symbol leaves the MIMO's clamp region | 0 | `make test` (top128 sat_scan) |
| Acquisition on the fixed links of the acquisition draws (16QAM at 16 dB, +/-1,600 ps/nm, +/-2.5 GHz, 30 ps DGD between fixed SOPs, each with its noise seed) | LOCKED at the port at 2,388 to 2,772 clocks on draws E to H, K, L and M with every saturation counter 0, first CMA visit 507 to 693 clocks on G, H, K and L; draws D and J miss (known issues); draw N, whose CD register has the wrong sign with the scan off, locks at 3,155 after its forced scan | 4,096 | `make test` (top128 acq_draw) |
| Tap-update delay | 44 clocks in every mode | at most 48, constant | `make test` (unit kd_adapt, bound checker) |
| Tag and valid path at P = 16 | proved, unbounded | | `make formal` |
| Sequencer progress to lock or reacquisition | proved, unbounded, at reduced bounds | within its bound | `make formal` |
| Double-precision model against Gray theory at BER 1e-2 and 1e-3 | QPSK -0.008 and +0.021 dB, 16QAM +0.008 and -0.001 dB | within 0.1 dB | `make theory` |
| Es/N0 at which the same-algorithm receiver gives a DP-16QAM BER of 1.0e-2 at P = 128, 2^20 symbols per polarization | 14.098 dB with static MMSE taps, 14.323 dB adapting from the start spike with the sequencer and the tap rate, against 13.903 dB for the double-precision model, a split of the loss | | `make accuracy` |
| Every LLR of the passing P = 16 top-level tests against the chained bit-exact models | 0 mismatches | 0 | `make test` (top16) |
| Line and branch coverage of the RTL, passing unit tests and the passing P = 16 top-level tests | 98.1 % of 5,334 lines and 97.4 % of 6,062 branches, 68 of 68 cover points | 90 %, every cover point | `make coverage` |
| Mutants (deliberate test bugs on copies of the tree), the 53 enabled rows of 55 | 49 killed, 4 proved equivalent with eqy (rows 32, 49, 53, 54), rows 19 and 42 waived and not run | every enabled row killed or proved equivalent, at most two waived | `make mutants` |
| Synthesis at P = 128 before placement, eleven units, slow corner | 58,644,286 cells on the RTL before the present start set, convergence exit, clamp region and mirror source, every register path met, worst +70 ps (kd_frame_detect_lane), port-to-port paths (wires and buffers) down to -238 ps; on the present RTL kd_adapt again (3,447,344 cells with the mirror source, worst +105 ps, port-to-port -371 ps in kd_adapt_tap_store), kd_adapt_tap_store (484,339 cells, +235 ps, port-to-port -167 ps) and kd_adapt_mirror_source (64,464, +1,130 ps) on their own, kd_mimo_symbol with its tree and clamp slices (70,266, +275 ps, port-to-port -129 ps), kd_ctrl_seq (971, +1,013 ps) and kd_ctrl_converge (19,546, +1,341 ps) on their own | 2,604 ps (384 MHz) | `make synth`, `make synth UNITS="kd_adapt kd_adapt_tap_store kd_adapt_mirror_source kd_mimo_symbol kd_ctrl_seq kd_ctrl_converge"` |
| Synthesized netlist of kd_dgd at P = 16 (53,608 cells), from X through reset and one estimate, then its unit test | every flop but the excepted CORDIC angle register and every control output known (897 output and 5,120 flop checks), `kd_dgd:default` transcript identical to the RTL run | every control output known after reset from X | `make netlist UNIT=kd_dgd` |
| Synthesized netlist of kd_ctrl at P = 16 (29,807 cells and the capture RAM model), from X, a read of every register, then its unit test | every control output, register read and flop but the excepted convergence registers known (254 output and 4,947 flop checks), `kd_ctrl:default` passes with 39,630 checked transfers and a transcript identical to the RTL run of the same seed | every control output known after reset from X | `make netlist UNIT=kd_ctrl` |
| Synthesized netlist of kd_demap at P = 16 (121,326 cells), and the routed kd_demap_symbol inside kd_demap's testbench | X test passes (136 output and 5,882 flop checks, 86 in the routed slice), `kd_demap:default` passes with 512,000 LLRs on both, transcripts identical to the RTL run | every control output known after reset from X | `make netlist UNIT=kd_demap`, with `SLICE=kd_demap_symbol NETLIST=<routed netlist>` |
| CI command on a clean clone, 8 cores, with no other run on the machine | 21 min 6 s, every target passed, ten tests XFAIL as listed | 30 minutes aimed, 120 at most | `.ci/run` |

The `make test` rows were read from a run of the whole `make top128` and `make top16` lists on the present RTL, and the CI command's run of the present tree gave the same verdicts. The
per-unit synthesis figures are in the verification notes (Synthesis at P = 128).

## Layout at P = 16

The full-width design is far past what one layout run takes, so `make pnr` lays out one module of
the P = 16 build at a time, unit by unit or slice by slice, through the stock OpenROAD flow on
ASAP7 at 2,604 ps (384 MHz), with separate minimum and maximum delays on every port (verification
notes, Layout). Only kd_lock is laid out whole. Every row below has every net routed, no net open
and no router DRC violation. Cells and die area are from the flow's final report, the time is the
sum of its stage times and the memory is that of its largest stage. The machine was loaded by
other runs.

| Module | PARAMS | Cells | Die area (um^2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Time, peak |
|---|---|---|---|---|---|---|
| kd_ingest_deskew | | 441 | 86 | +828.3 / +1,089.9 | +56.7 / +22.6 | 120 s, 1.0 GB |
| kd_ingest_sum | COUNT 20 IN_W 20 OUT_W 25 STAGES 5 | 3,135 | 849 | +327.9 / +847.9 | +52.7 / +22.5 | 420 s, 1.6 GB |
| kd_ingest_sample | | 4,961 | 1,273 | +204.4 / +798.0 | +42.8 / +21.9 | 691 s, 1.8 GB |
| kd_cdcomp_keep | | 429 | 104 | +978.5 / +1,150.8 | +4.4 / +15.0 | 87 s, 1.0 GB |
| kd_cdcomp_twiddle_rotate | TURNS 0 | 315 | 78 | +1,073.3 / +1,198.4 | +8.7 / +14.7 | 102 s, 1.0 GB |
| kd_cdcomp_bfly2 | INVERSE 0 | 654 | 179 | +861.4 / +1,103.7 | +11.3 / +12.7 | 110 s, 1.1 GB |
| kd_cdcomp_twiddle_sum | SWAP 0 COSINE_NEGATIVE 0 SINE_NEGATIVE 0 | 925 | 226 | +795.9 / +1,072.4 | +16.6 / +15.6 | 166 s, 2.9 GB |
| kd_cdcomp_twiddle_product | ANGLE 8 | 2,381 | 630 | +312.2 / +849.8 | +15.3 / +11.8 | 254 s, 1.6 GB |
| kd_cdcomp_bfly4 | INVERSE 0 | 2,062 | 548 | +484.3 / +924.5 | +8.5 / +13.9 | 183 s, 1.4 GB |
| kd_cdcomp_scan | | 2,253 | 565 | +581.5 / +993.3 | +1.5 / +3.8 | 237 s, 1.6 GB |
| kd_sb_pipe | DEPTH 2 | 204 | 66 | +1,157.4 / +1,237.4 | +5.1 / +13.1 | 129 s, 0.9 GB |
| kd_timing_farrow_sample | | 8,386 | 2,093 | +103.0 / +745.7 | +32.7 / +18.8 | 591 s, 2.6 GB |
| kd_foe_phase | | 1,483 | 395 | +904.3 / +1,116.6 | +70.6 / +23.8 | 895 s, 1.5 GB |
| kd_foe_detect_sum | | 3,903 | 995 | +446.1 / +910.6 | +50.7 / +22.8 | 1,406 s, 1.7 GB |
| kd_foe_rotate | | 4,778 | 1,261 | +131.7 / +764.7 | +6.7 / +12.3 | 401 s, 1.8 GB |
| kd_demap_symbol | | 4,229 | 1,054 | +120.1 / +744.1 | +12.1 / +16.1 | 700 s, 2.1 GB |
| kd_timing_ted_tree | | 4,114 | 1,153 | +503.0 / +935.1 | +17.4 / +14.0 | 688 s, 2.1 GB |
| kd_mimo_product | | 3,186 | 805 | +169.0 / +782.1 | +87.1 / +23.3 | 282 s, 1.9 GB |
| kd_mimo_sample | | 226 | 75 | +918.4 / +1,124.6 | +16.2 / +19.4 | 117 s, 1.0 GB |
| kd_mimo_align | | 443 | 111 | +849.2 / +1,107.8 | +53.4 / +25.6 | 122 s, 1.0 GB |
| kd_adapt_gradient_sample | | 537 | 129 | +612.9 / +980.6 | +54.7 / +23.6 | 129 s, 1.1 GB |
| kd_adapt_error_pilot | | 2,900 | 730 | +366.1 / +870.9 | +6.2 / +15.3 | 231 s, 1.7 GB |
| kd_frame_quantize | | 133 | 44 | +1,067.1 / +1,190.7 | +45.4 / +23.6 | 104 s, 0.9 GB |
| kd_frame_agree | | 338 | 104 | +888.8 / +1,115.1 | +19.7 / +20.1 | 112 s, 1.0 GB |
| kd_frame_fine_metric | | 1,396 | 391 | +580.6 / +951.4 | +53.8 / +23.8 | 244 s, 1.2 GB |
| kd_frame_fine_lane | | 1,891 | 538 | +280.1 / +839.8 | +34.0 / +21.1 | 320 s, 1.5 GB |
| kd_frame_fine_energy | | 2,443 | 714 | +1,139.5 / +1,228.2 | +10.1 / +13.9 | 322 s, 1.5 GB |
| kd_frame_rotate | | 9,565 | 2,261 | +618.8 / +919.3 | +7.5 / +13.1 | 1,862 s, 3.2 GB |
| kd_dgd_sqrt | | 612 | 183 | +857.0 / +1,104.5 | +42.6 / +25.3 | 178 s, 1.2 GB |
| kd_dgd_cordic | | 2,062 | 536 | +80.1 / +719.3 | +49.8 / +23.1 | 352 s, 1.6 GB |
| kd_ctrl_seq | | 1,471 | 354 | +536.8 / +953.8 | +3.9 / +11.4 | 332 s, 1.2 GB |
| kd_ctrl_commit | | 1,852 | 374 | +693.8 / +1,021.2 | +13.6 / +17.0 | 416 s, 1.5 GB |
| kd_ctrl_counters | | 3,390 | 786 | +568.3 / +971.1 | +13.0 / +15.0 | 460 s, 1.8 GB |
| kd_cpr_unwrap | | 202 | 78 | +984.0 / +1,154.7 | +2.5 / +12.2 | 181 s, 1.0 GB |
| kd_cpr_argmin | | 1,151 | 274 | +278.8 / +834.7 | +48.2 / +33.8 | 243 s, 1.4 GB |
| kd_timing_loop | | 7,865 | 1,935 | +31.9 / +720.2 | +19.4 / +16.6 | 679 s, 3.4 GB |
| kd_frame_detect_test | | 5,105 | 1,328 | +334.2 / +855.9 | +10.1 / +14.0 | 397 s, 2.6 GB |
| kd_cpr_slip | POL 0 | 8,827 | 2,203 | +802.0 / +1,079.7 | +5.4 / +8.8 | 785 s, 3.5 GB |
| kd_cpr_slip | POL 1 | 8,753 | 2,194 | +791.7 / +1,072.3 | +4.3 / +9.6 | 970 s, 2.7 GB |
| kd_ctrl_converge | | 20,890 | 5,527 | +697.1 / +1,017.7 | +8.4 / +13.1 | 2,039 s, 5.6 GB |
| kd_lock | | 291 | 90 | +857.7 / +954.1 | +7.3 / +14.4 | 175 s, 1.0 GB |
| kd_ctrl_regs | | 3,448 | 778 | +534.1 / +955.0 | +7.5 / +13.6 | 670 s, 1.8 GB |
| kd_adapt_error_symbol | | 11,986 | 3,132 | +76.4 / +740.8 | +5.6 / +11.0 | 1,578 s, 3.6 GB |
| kd_adapt_tap | SPIKE 0 MIRROR 1 | 11,124 | 2,533 | +140.0 / +747.6 | +9.5 / +12.1 | 1,370 s, 3.2 GB |
| kd_mimo_clamp | | 458 | 128 | +730.5 / +1,043.6 | +11.3 / +19.0 | 143 s, 1.0 GB |
| kd_mimo_tree | | 18,861 | 4,666 | +22.7 / +707.3 | +44.8 / +24.4 | 1,623 s, 5.0 GB |

Every port delay is taken from the clock at one of the module's own flops, so the hold checks at
the ports carry the clock tree's latency (verification notes, Layout). The kd_cdcomp rows and
kd_timing_farrow_sample were measured with the earlier port model, which took the delays from the
ideal clock edge, and have not been rerun. The kd_ingest, kd_sb_pipe, kd_foe, kd_demap_symbol,
kd_frame and kd_ctrl_regs rows and the rows from kd_dgd_sqrt on use the
platform's power grid for a block, with every signal at or below M5, so that the rest of a split
unit can take them as abstracts; every other row must be laid out again before a rest can take it.
kd_mimo_symbol is split into its tap products (kd_mimo_product), its adder tree (kd_mimo_tree) and
its clamp (kd_mimo_clamp). Two modules with RAM macros have
no passing layout: kd_adapt_window misses hold by -10.8 ps and kd_ctrl_capture ran out of memory in
detailed routing (known issues). kd_lock, which kd_top instantiates, is the only unit laid out
whole, with the platform's top-level grid, and no rest of a split unit has been laid out.

The kd_ctrl_seq, kd_ctrl_converge, kd_lock, kd_adapt_error_symbol, kd_adapt_tap, kd_mimo_clamp and
kd_mimo_tree rows are from the present RTL. The kd_adapt_tap row is one of its four parameter sets, a Y-row tap
away from the centre, which carries the start set, the tap rate and the mirror input.
kd_adapt_start is too large for one run (285,052 instances in the flow's own synthesis at P = 16,
stopped in clock tree synthesis), and the mirror source (kd_adapt_mirror_source) and the rest of
kd_adapt_tap_store have no layout (known issues). kd_frame_fine, whose decision changed, has no layout, because
its rest takes slices with parameters (known issues).

## Known issues

Tests that fail today are listed in `KNOWN_FAIL` in the Makefile. They run, report XFAIL, and do
not fail the target. Each entry below names the section of the verification notes that explains it.

Failing tests, kept in the suite:

- `top128:accuracy:fo_ghz=0`, `top128:accuracy_adapt:fo_ghz=0`, `top128:accuracy_adapt:fo_ghz=2.5`, `top128:timing_low_snr:qam` and `top16:ber_16qam` read 1.154e-2, 1.334e-2, 1.333e-2, 1.154e-2 and 1.215e-2 against 1.1e-2 at 13.903 dB, the Es/N0 where the double-precision model gives 1.0e-2 (Accuracy and tracking).
- `top128:accuracy:fo_ghz=2.5` reads 1.610e-2 against 1.1e-2 at 13.903 dB, because static MMSE taps do not take up the image of the roll-off edge (Accuracy and tracking).
- `top128:tracking` and `top128:tracking:worst` read 1.340e-2 and 1.383e-2 against 1.3e-2 at 13.903 dB, with no uncorrected slip (Accuracy and tracking).
- `top128:acq_draw:draw=J:cma_bound=1152` (-1,600 ps/nm, -2.5 GHz, 0.415) needs 1,386 clocks in its first CMA visit against the test's 1,152, because the CD scan returns -1,376 ps/nm there, 224 ps/nm off, and with that error the same-algorithm receiver needs 1,023 to 1,791 clocks over its noise seeds 1 to 8. The first training then reinitializes the Y row twice, the mirrored row runs CMA to its bound, and the attempt ends in a reacquisition, with LOCKED at 7,764 clocks (Acquisition).
- `top128:acq_draw:draw=D:noise=4` (-1,600 ps/nm, +2.5 GHz, 0.868) needs 2,247 clocks in its first CMA visit, reaches DD with lock at 3,916 clocks and LOCKED at the port at 4,180 against 4,096, with no reinitialization and no reacquisition. The CD scan returns -1,384 ps/nm there, 216 ps/nm off. With that error the same-algorithm receiver passes the convergence test at 1,023 to 1,535 clocks against the design's 2,096, and the rest of the difference was not traced (Acquisition).

Targets not measured or not met:

- Accuracy is not met: the RTL misses 1.1e-2 at the model's 1.0e-2 point on every seed run (1.154e-2 static, 1.323e-2 to 1.342e-2 adaptive). The same-algorithm receiver itself reads 1.145e-2 there and needs 0.20 dB (static) or 0.42 dB (adaptive) more (`make accuracy`), so meeting the target needs a change of algorithm (Accuracy and tracking).
- Tracking is not met: 1.340e-2 on seed 1 and 1.364e-2 and 1.408e-2 on seeds 2 and 3 of an earlier tree, and 1.375e-2 to 1.383e-2 at the worst orientation, against 1.3e-2, with no uncorrected slip (Accuracy and tracking).
- The worst superframe phase is searched at the conditions of acq_time case 0 only, and cases 1 to 3 run at their fixed phases (Acquisition).
- `make seeds` has been run on the present tree for acq_random only (seeds 1 to 48). accuracy_adapt, tracking and tracking:worst on seeds 2 and 3 were run at 13.903 dB on earlier trees (Acquisition).
- The coarse offset is right only while the training's differential correlation is within 0.0245 rad per symbol of the offset, against a largest error of 1.68e-2 seen in the model (Acquisition).
- CMA is slowest where 30 ps of DGD leaves the two principal states either side of the sampling point, and where the CD scan leaves 200 ps/nm or more. In the same-algorithm receiver 3 of 48 random draws at 16 dB pass the convergence test after more than 1,000 clocks of CMA (worst 1,343), and 4 of 48 (worst 1,279) with a scan error of 76 ps/nm RMS on the CD in use, while the 4,096-clock target leaves the first CMA visit about 1,150 (`make cma_converge`, Acquisition). The scan's error at -1,600 ps/nm reached 216 and 224 ps/nm on draws D and J, above the kd_cdcomp note's estimate of 187, and a more accurate scan has not been built (CD scan and timing loop).
- The mirror source reverses only the curvature of the X row's common phase about zero frequency, from an X row 137 to 284 clocks old. On draw J the mirrored row still runs CMA to its bound, and on F (noise 1 to 3), acq_same_pol draw 1 and acq_random draw 12 the reinitialized acquisitions take as long as with the plain mirror (kd_adapt note, Mirror source).

Weaknesses and gaps:

- `adapt_dgd` meets its CMA settle check only late and narrowly, because some taps are held by the leakage alone (Adaptation and monitors).
- The bit-exact chain takes the kd_frame, kd_adapt and kd_ctrl outputs from the design, and checks every LLR only at P = 16 and in four P = 128 tests (Testbench and flow).
- The CD scan has an RMS error of about 70 ps/nm at P = 128, and at P = 16 its metric is flat and the result is noise (CD scan and timing loop).
- The rate clears of a software load, a start move and a reinit come at once, with words of the old set still in the loop, while the end of CMA waits for them; only the end of CMA was traced (Adaptation and monitors).
- The first timing lock came after the 512-clock TIMING bound in three of nine closed loops at 7.33 dB and P = 128, and `timing_low_snr` has run on one seed (CD scan and timing loop). The timing loop now stands still through the sequencer's CD scan; the bit-exact lock times with it stopped (`make timing_sop`, worst 409 clocks over 1,536 runs) were measured with a flow that set the loop's run input the same way and were not rerun. The TIMING bound and the acquisition target are established only from the initial sampling phases run, +/-0.3 sample at +/-20 ppm for the timing loop and 0.3 for acquisition (Not yet checked).
- The kd_frame pilot-check limits come from models, so a conjugated 16QAM link is refused by a small margin, and with noise its loss in lock has no established bound (595 to 835 clocks in probe runs at P = 16 against the test's 921, lower Es/N0 not run) (Frame and phase search).
- The start spike choice is arbitrary near 1.5 symbols of DGD, where the parity ripple fades, and no top-level test checks the verdict (Acquisition).
- Detection opens in CMA only on a pass of the convergence test, so 16QAM below about 10.5 dB Es/N0 and QPSK below about 7 dB do not acquire under the sequencer; each attempt ends on the CMA bound (kd_ctrl note, CMA convergence test).
- The design's pilots change turn more often than the double-precision receiver's in 16QAM at 8 dB, because snr_estimate keeps its taps for 20 dB (Frame and phase search).
- A conjugated 16QAM link can pass one P = 128 confirmation at 5 to 10 % of pilot-group alignments before it is lost, because a confirmation there counts one group (Frame and phase search).
- The kd_timing `low_snr` case locks within the TIMING bound on all 60 closed-loop seeds at P = 16 and 9 dB (281 to 474 clocks, no loss) with the P = 16 build's loop gains (KP_SHIFT 6, KI_SHIFT 9), whose phase wanders up to 0.33 T/2 there, and the P = 32 build has never run (CD scan and timing loop).
- At P = 16 after the CD scan, TIMING ran into its bound in 2 of 98 visits of acq_zero_input, acq_lock_loss and acq_accuracy on suite seeds 1 to 12 (acq_accuracy corner 1 at 13.903 dB, seeds 5 and 8), and the restart on the scan's final set takes about 40 of its clocks. The faster P = 16 gains raise ber_16qam from 1.197e-2 to 1.215e-2 and timing_step_low_snr at 7.33 dB from 1.232e-2 to 1.296e-2 (one run each); on the tree before the settling wait of LOCKED, acq_accuracy at P = 16 failed the lock burst check on seeds 2, 5 and 8 with one beat of 17 of 64 bits, and that sweep was not run again (Acquisition).
- `timing_low_snr:qam` counted over the lock superframe, so the static BER tests now count from two superframes after lock (Accuracy and tracking).
- `phase_slip` counted wrong bits per output beat and failed at P = 128 on its own accounting, so it now counts per symbol (Frame and phase search).
- Up to six beats already past kd_demap leave with LOCKED high after kd_frame drops lock (Frame and phase search).
- A random slip in lock at 13.903 dB (about 2e-4 per clock once settled) can land in the 64-clock lock burst window, and the check counts it as a burst (Words after lock).
- The lock burst check judges each beat on its own against a limit of at least an eighth of its bits, never counts zero LLRs, and judges only the 64 clocks after a rise, so a beat with 7 of 64 wrong at 20 dB passes; no P = 16 suite entry reaches lock through the sequencer in QPSK (Acquisition).
- kd_lock sits in kd_top, outside the eleven units of `make synth`, and is synthesized only with `make synth UNITS=kd_lock` (264 cells at P = 128, +1,173 ps) (Synthesis at P = 128).
- A register read returns every hardware-set register as it was in the clock before the access (Registers and control).
- `make synth` times each module on its own, so a path through two modules is not proven either way (Synthesis at P = 128).
- A transfer whose setup phase falls in reset, or whose access phase is held across it, gets one wait state, because kd_ctrl now decodes from reset flops (Registers and control).
- Parameters that only name a position keep same-size modules from merging in synthesis, and one RAM black box times both kd_adapt RAM widths (Synthesis at P = 128).
- The kd_dgd note's bound for near-singular tap sets is not a bound, because a random draw exceeded it, and the DGD register has no stated tolerance, while the tests' limit of 0.025 T under DD is checked on the adapt_dgd channel only (Adaptation and monitors, Not yet checked).
- On 30 LSB RMS noise followed by all-zero words, with AGC, DC removal and timing off, SAT_MIMO counts (4 at P = 16, 52 at P = 128, seed 1); noise is outside the specified input range, and the counts were not examined (Tests).
- foe_offset gives one sample of the tracking error at P = 128, because it reads FOE_INC_MON every 256 clocks (Adaptation and monitors).
- adapt_cog uses a DGD and PDL channel as a stand-in for a static detector bias, which gives a weak steer, and most top-level results are from one seed (Adaptation and monitors).
- Mutant rows 19 and 42 are waived, which is the most allowed, and neither is proved (Testbench and flow).
- `make mutants` fails before building anything when a row's line no longer holds its old text, naming the row, its line and both texts, so every RTL change that moves a line needs the table edited (Testbench and flow).
- Coverage leaves out the tests of KNOWN_FAIL, because a failing test stops before it writes its data (Testbench and flow).
- The testbench lint elaborates each of the 26 testbench tops in a run of its own, side by side, which costs CPU time in CI (Testbench and flow).
- Layout has passed on 45 slice bodies and on kd_lock, and no other unit is laid out whole or by all its parts; kd_dgd_dft, the kd_dgd rest, the kd_frame rest, kd_frame_fine's rest, kd_frame_fine_candidate and kd_cpr beyond kd_cpr_unwrap, kd_cpr_argmin and kd_cpr_slip have no layout run, 8 rows predate the present port model, 14 rows predate the block power grid (Layout and netlists).
- kd_adapt_start (285,052 instances at P = 16 in the flow's own synthesis) is too large for one layout run and was stopped in clock tree synthesis, so it must be split into slices; kd_adapt_mirror_source (64,464 cells at P = 128) and the rest of kd_adapt_tap_store have not been laid out, and kd_adapt's own changes (the end-of-CMA rate clear) sit in its rest, which has no layout (Layout and netlists).
- kd_adapt_window misses hold by -10.8 ps after two attempts, on the register files' write-data pins when the hold repair reaches its buffer limit (Layout and netlists).
- kd_ctrl_capture has no routed layout, because detailed routing reached 11.5 GB and was stopped for lack of memory after clock tree synthesis and global routing had passed (Layout and netlists).
- The rest of a split unit no longer reports PDN-0233 with the block grid on its slices, but kd_demap's rest ran in the power grid step for 30 minutes up to 7.5 GB and was stopped after one attempt, so kd_demap's rest has no layout (Layout and netlists).
- kd_ctrl_apb fails layout on its own (-273.6 ps WC setup, -15.0 ps hold), because its APB decode and pwdata pass straight from its inputs to its outputs under the 50 % port budget of a cut, so it can only be laid out inside kd_ctrl's rest (Layout and netlists).
- The RAM macro body is never simulated, because the macros have no usable simulation models, and their libraries have one corner (Layout and netlists).
- A slice with several parameter sets cannot be taken as an abstract yet (Layout and netlists).
- No netlist has run a top-level test, because the P = 16 design is about 6.5 M cells, estimated at about 11 hours of yosys and 120 GB of Verilator, and only kd_dgd, kd_ctrl, kd_demap and the routed kd_demap_symbol have passed as netlists (Layout and netlists).
- The routed kd_cpr_unwrap and kd_ctrl_seq pass the X test but cannot run in their unit testbenches, which pass a parameter override or read an internal flop, and the routed kd_dgd_cordic's data registers stay X in the generated slice X test, which never loads them (Layout and netlists).
- The kd_dgd CORDIC angle register stays X in gate simulation through its loads, where bit 0 feeds back its own value while the RTL clears it; not traced past two gate levels, and excepted from the X test (Layout and netlists).
- The kd_ctrl convergence registers (spread and limit of the last window) have no reset and are excepted from the X test, because they are loaded at the end of a window of clean words and read only a window later (Layout and netlists).
- The testbench lint still waives width changes per file for several testbenches (Testbench and flow).
- Verilator 5.052 mixes up default parameters when several tops elaborate in one run, so the testbench lint runs once per top (Testbench and flow).
- Some unit testbench outputs stay unchecked: kd_frame_pilot's three stage-3 outputs in the kd_frame_noise test (no note specifies them), kd_timing's metric valid bit on windows that are not clean (no such window is driven), and kd_adapt's COG, reinit and saturation outputs in the kd_mimo test, which are checked only at zero there (Testbench and flow).
