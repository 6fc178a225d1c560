Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported only faults they
could show. A second review of the plan later added six cases. The table keeps each failing
case, its severity, the fix the design carries or the reason for none, and the test or run that
covers it. Where no test covers a case yet, the last column says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 6 30 26

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 1
     - Training detection started only in the FOE state, so FOE waited for a detection and
       then for the next training, about 265 clocks against its 256-clock bound. About one
       start in ten timed out and acquisition passed 6,000 clocks.
     - high
     - Detection runs from the CMA state on, because the autocorrelation is blind to offset,
       SOP, swap and conjugation. FOE takes the coarse estimate at the next training and counts
       it as the first confirmation. The bounds are CMA 2,048, FOE 192 and FRAME 192. A missed
       first confirmation gives FOE one more wait of 320 clocks, and a reinitialized row sends the
       sequencer back to CMA once, 6,656 clocks in all (kd_ctrl note).
     - Sequencer progress proof (``make formal``) and kd_ctrl unit test. Top-level test
       acq_time at four superframe phases at P = 128, where DD mode with lock comes in 2,285 to
       2,606 clocks against 4,096.
   * - 2
     - The two equalizer outputs converge one symbol apart (T/2 ambiguity of the determinant
       TED, per-row CMA, 30 ps DGD). With one frame position Y's training correlates to about
       zero, lock fails, or Y's pilots cause false slip corrections.
     - high
     - Training positions are found per output. A symbol aligner of fixed depth (+/-2 symbols)
       sits at the MIMO output, and kd_adapt indexes its gradient with the same offset. The Y
       reinitialization is mirrored about the X row's centroid.
     - kd_frame unit test (Y one symbol ahead and two behind, aligner setting), kd_mimo unit
       test (all 25 aligner pairs), kd_adapt unit test (aligner settings in the gradient
       index). Top-level test adapt_align with the rows one and two symbols apart.
   * - 3
     - The tap-update delay was counted from the MIMO output and left out the MIMO depth. The
       real loop was 49 to 52 clocks against 48.
     - high
     - The delay is the whole loop, from tap set to tap set. DD decisions use kd_cpr's early
       block estimate. The budget is 43 clocks in every mode.
     - The delay is 44 clocks in every mode. The kd_adapt bound checker asserts it, and the
       kd_adapt unit test measures it in all four modes. Top-level test adapt_sop_track (DD at
       500 krad/s, P = 16) and the tracking run at P = 128 with 500 krad/s SOP rotation and
       500 kHz linewidth.
   * - 4
     - A COMMIT is in flight (marker past the MIMO, not yet at the demapper) when software
       writes staging again, so units load different values.
     - high
     - At launch, staging is copied into a frozen pending set, and units load from that set.
       COMMIT_PENDING stays high until the marker leaves the last unit. A COMMIT while it is
       high waits for the next boundary.
     - kd_ctrl unit test, the formal commit proof, top-level test commit_in_flight
   * - 5
     - A CD scan forced by timeout locks at +1,600 ps/nm. A later commit of an unrelated field
       brings back the -1,600 register value and the link drops on every commit.
     - high
     - The CD in use is the scan result whenever the scan is enabled or forced, and the result
       is held in a read-only register. A committed CD waits until the scan ends.
     - kd_cdcomp unit test (enabled and forced scan against the C reference). Top-level test
       acq_wrong_cd at P = 128, in which the forced scan recovers the CD, the later commit
       keeps it and every saturation counter reads 0.
   * - 6
     - With TREADY low the block drops a beat, TDATA changes under TVALID and a tag is lost.
     - high
     - The stream has no TREADY. Backpressure cannot be honoured without an elastic buffer,
       which the requirements exclude.
     - The interface specification states it. Every top-level test checks that every tag
       leaves exactly once.
   * - 7
     - A word with ``adc_valid`` low spoils its neighbours through filter history while they
       are flagged valid, so loops update on garbage. After reset, history registers hold X
       that reaches the loop integrators.
     - medium
     - The sideband carries a reset ``clean`` bit, the AND of the valid bits of every
       contributing word. Loops hold on words that are not clean, and their LLRs leave as
       erasures.
     - Top-level tests invalid_words and random_init, and the unit testbenches
   * - 8
     - The ADC input goes to zero. Until LOS qualifies, the AGC raises its gain to its clamp,
       so the returning signal saturates the ingest.
     - medium
     - The AGC, DC and IQ estimators freeze on the raw per-word low-power flag.
     - kd_ingest unit test (all-zero gap, estimators hold, saturation zero), top-level tests
       zero_input and acq_zero_input.
   * - 9
     - At 2.5 GHz the phase moves 5.1 rad per 16-symbol block, so a fine loop on the CPR block
       phases aliases.
     - medium
     - Fine tracking uses a fourth-power differential-phase estimator with a range of about
       +/-6 GHz.
     - kd_foe unit test (pull-in to 0.3 rad per symbol, coarse load, sweep) and its bit-exact
       comparison. Top-level tests foe_offset at +2.5 and -2.5 GHz and foe_sweep.
   * - 10
     - The Farrow feeds forward the TED residual and cancels the COG steer applied through the
       PLL, so COG integrates until the Farrow pins at T/4.
     - medium
     - The Farrow and the loop filter take the same combined error, TED plus COG.
     - kd_timing unit test with a static TED bias, top-level test adapt_cog (the tap energy
       centre under DGD and PDL, because the COG term cannot be read at the ports)
   * - 11
     - Against an ideal receiver at 13.90 dB, the 33-symbol phase search and the 15-tap
       equalizer use up the 0.148 dB allowance before any fixed-point loss.
     - high
     - None in the design. The accuracy and tracking tests run where the specification sets
       the targets, at the Es/N0 where the double-precision model gives 1.0e-2 (13.903 dB). The
       same-algorithm receiver reaches 1.0e-2 only at 14.098 dB with static taps and 14.323 dB
       with adaptation, and it only splits the loss. Meeting the target needs a change to the
       algorithm.
     - The theory check (``make theory``) keeps ideal synchronization. Top-level tests accuracy
       and accuracy_adapt at 0 and +2.5 GHz, timing_low_snr:qam and tracking at P = 128 and
       ber_16qam at P = 16 run at 13.903 dB and all miss their limits (verification notes,
       Accuracy and tracking, and README known issues). ``make accuracy`` and ``make loss``
       give the split between algorithm and fixed-point path.
   * - 12
     - A flat full-size synthesis is 25 to 30 million cells, beyond a 24 GB machine.
     - medium
     - ``make synth`` synthesizes hierarchically, each unique module once, which is sound
       because every unit and slice boundary is registered. Constant multipliers are shift-add
       and complex products use three multiplies.
     - ``make synth`` keeps the hierarchy and maps each unique module once. At P = 128 the
       eleven units add up to 58,711,307 cells (verification notes, Synthesis at P = 128).
   * - 13
     - A 16-bit multiply and an add in one stage leave 4 ps of slack.
     - low
     - A multiply with an operand over 12 bits gets its own stage. FOE is 6 clocks and timing
       16, for a latency of 105.
     - Per-unit timing from ``make synth`` at P = 128, where every register path meets the
       period, kd_foe at +195 ps and kd_timing at +155 ps (verification notes, Synthesis at
       P = 128).
   * - 14
     - A 16-tap-per-phase resampler that must reject from 31.9 GHz gives only -25 dB with
       8.4 dB of ripple.
     - medium
     - The passband is flat to 24.6 GHz with 40 dB rejection from 36.8 GHz. The equalizer takes
       the image of the roll-off edge.
     - kd_timing unit test of the resampler response against the mask, and top-level test
       accuracy_adapt at +2.5 GHz at P = 128, which misses 1.1e-2 at 13.903 dB (1.3415e-2) but
       reads within 0.2 % of the 0 Hz figure

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 6 30 26

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - S1
     - In QPSK at a BER of 1e-2, a pilot lands in the wrong quadrant about 2 % of the time.
       Correcting the unwrap on a single pilot rotates the next 64 symbols by 90 degrees and
       doubles the BER.
     - high
     - A pilot's quadrant difference is applied only when the following pilot shows the same
       difference, and then from the block after the second pilot. Starting after the first
       pilot instead needs lookahead of one pilot spacing (one word at P = 128, four at P = 16),
       which must stay within the 120-clock limit.
     - kd_cpr unit test (forced slips at QPSK 12 dB with single pilots a quarter turn off) and
       its bit-exact comparison. Top-level test phase_slip.
   * - S2
     - With training at QPSK mean power, the 16QAM phase search inside the training sequence
       finds its minimum 26.6 degrees off the true angle, and the training inflates the noise
       estimate about 3.6 times.
     - high
     - In 16QAM mode every known symbol is a corner point of the constellation, in the
       specification and in the transmitter model.
     - kd_cpr unit test on corner-point windows
   * - S3
     - A COMMIT waits for its launch while software already writes the next configuration, so
       the launch copies a mixture of two configurations.
     - high
     - From a COMMIT until its launch copy, staging writes get PSLVERR and have no effect, and
       STATUS.STAGING_LOCKED shows it. A held COMMIT locks staging the same way.
     - kd_ctrl unit test (A then B, never a mix), top-level test commit_in_flight
   * - S4
     - The marker was launched when the MIMO output showed a boundary, so it took effect about
       68 words into the superframe.
     - medium
     - The launch leads the position at the MIMO output by the input-to-MIMO depth, so the
       marker reaches the MIMO output on the first word of a superframe.
     - kd_ctrl unit test (marker position monitor), top-level test commit_in_flight
   * - S5
     - The training autocorrelation has a flat top. In QPSK one symbol early scores the same
       about one time in four, so the aligner or the reference correlation is set one symbol
       off and acquisition restarts.
     - high
     - The autocorrelation gives a coarse position only. At the next training each output is
       correlated differentially with the four references over +/-8 symbols, and the peak
       gives the exact position, the aligner setting, swap and conjugation.
     - kd_frame unit test (coarse start one and two symbols early)
   * - S6
     - A loss of lock during capture readout starts a new capture, which overwrites the record
       between two software reads without any error.
     - medium
     - The loss-of-lock trigger is one-shot. After any capture completes it is ignored until
       software re-arms it with CMD.CAPTURE_REARM.
     - kd_ctrl unit test (one-shot trigger and re-arm)

Changes from measured misses
----------------------------

The case below was found by measurement, not by a review of the plan. The change has not yet
had the independent review that the plan had.

.. list-table::
   :header-rows: 1
   :widths: 4 34 6 30 26

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - M1
     - Tracking at 500 krad/s and 500 kHz at the SOP orientation whose rotation only mixes the
       two outputs. The first-order tap update lags the rotation by about 0.1 rad, and a larger
       step would make the 44-clock loop ring. ``make seeds`` missed 1.3e-2 on seeds 3 and 4
       (1.404e-2, 1.434e-2), and the same-algorithm receiver read 1.534e-2 at the worst
       orientation.
     - high
     - The pilot and DD updates carry a saturating, leaking rate per tap component that
       integrates the gradient (ADAPT_RATE, RATE_SHIFT 13 and RATE_LEAK 11 at reset,
       RATE_SHIFT 0 for the first-order update). It is cleared by loads, reacquires, start
       moves, reinits and the end of CMA. The update delay stays 44 clocks. It halves the lag
       rather than removing it, and the same-algorithm receiver reads at most 1.251e-2 at the
       worst orientation at 14.11 dB.
     - ``accuracy_check`` at the worst orientation and the five seed orientations
       (verification notes, section "Tracking and the SOP draw"), the kd_adapt unit test
       (the taps, which carry the rates, compared with the model every cycle), top16
       adapt_dgd for the tap motion under DD, top128 tracking, which misses 1.3e-2 at
       13.903 dB on seeds 1 to 3 (worst 1.4082e-2, verification notes, Accuracy and tracking)
