Verification
============

The block is verified at the top level by one SystemVerilog testbench that drives ``kd_top``
from a C model of the transmitter, the fibre channel and the sampling-clock synthesizer. The
model is called over DPI on every clock, so the design's own ``clkctl_word`` closes the timing
loop through the synthesizer exactly as it would through the analog PLL. The model and the
tests are written from the interface specification and the unit notes, never from the RTL.

Testbench
---------

``tb_top`` holds the design, a 384 MHz clock, the traffic process, the output monitor and the
tests. A bound checker (``kd_top_checker``) watches the same ports with concurrent assertions.

.. code-block:: text

   kd_model (C)  <-- clkctl_word ---------------------------+
      |  ADC word per clock                                  |
      v                                                      |
   traffic process --> adc_* , adc_valid, adc_tag --> kd_top --> m_axis_*  --> monitor, scoreboard
   APB tasks ---------------------------------------> APB  <--            kd_top_checker (bound)

Clock n is the clock that starts at rising edge n. Inputs are driven with nonblocking
assignments at the edge, so the word of clock n is taken by the design at edge n + 1. Outputs
are sampled at the edge, so the values sampled at edge n belong to clock n - 1. The tag latency
is the output clock minus the input clock and must equal ``kd_pkg::LATENCY`` (105), which must
itself be at most 120.

On every clock the traffic process:

- passes ``clkctl_word`` of the clock that just ended to ``kd_model_step`` and drives the four
  lanes of the new word from ``kd_model_adc``,
- drives ``adc_valid`` high unless a test asks for invalid words,
- drives ``adc_tag`` on about one word in seven from a seeded LFSR, on both clocks around every
  reset release, and on demand (a tag on an invalid word, for example).

An input clock is accepted when ``rst_n`` has been high in that clock and the two before it,
which is the release on the second edge after ``rst_n`` rises. The monitor keeps a queue of the
accepted tag clocks and clears it when ``rst_n`` falls, because tags in flight are destroyed by
reset. On every output clock it checks:

- a tag comes out exactly LATENCY clocks after an accepted tag went in, never without one, and
  no accepted tag stays behind,
- TVALID equals the accepted valid bit of LATENCY clocks earlier, with no reset in between,
- in reset, TVALID is low, TUSER, ``clkctl_word`` and PREADY are zero,
- no X on TVALID, TUSER, ``clkctl_word``, ``irq``, PREADY and PSLVERR after reset,
- no LLR is -32, and the QPSK slots 2 and 3 are zero.

The beat width (2 x P x 24 bits of TDATA) is checked once at elaboration, which is what fixes
the P symbols per polarization per beat.

Scoreboard
~~~~~~~~~~

Once TUSER ``locked`` is high and a beat with a superframe start is seen, the scoreboard aligns
the output with the transmitted stream. The start flag marks symbol 0 of the newest superframe
that began at least LATENCY x P / 2 symbols before ``kd_model_tx_count``. This holds because
the real delay is about LATENCY x P symbols, which is under one superframe at every P. After
alignment, lane j of output clock c is transmitted symbol ``base + (c - c0) P + j``, and every
beat with TVALID high is checked against the model:

- the ``sf_start`` and ``known`` flags of every lane against the transmitted position,
- the hard decision of every LLR slot (positive means bit 0) against ``kd_model_tx_bits``, with
  zero LLRs counted as erasures and known symbols counted apart from data,
- the sampling drift over the measurement, which is the time the model's samples covered minus
  P symbols per measured clock. It must stay within half a symbol, which shows that the sampling
  clock is locked to the symbol clock. The mean ``clkctl_word`` is printed beside the word that
  cancels the +20 ppm clock error (335.5).

A loss of ``locked`` after alignment is counted and ends the alignment.

Words after lock
~~~~~~~~~~~~~~~~

The scoreboard only counts beats that a test measures, and it starts at a superframe start, so
the words between the rise of ``locked`` and the next start are never seen by it. At P = 16 that
can be a whole superframe (1,024 clocks). A second check therefore runs in every test, whether
the scoreboard is enabled or not:

- Every rise of ``locked`` opens a window of 64 clocks. Its beats with TVALID high are held
  until the first superframe start after the rise gives the alignment, as for the scoreboard,
  and are then checked. A start that does not come within SF_WORDS + LATENCY clocks of the rise
  fails the test.
- For each beat and polarization the wrong hard decisions of all LLR slots in use are counted
  against ``kd_model_tx_bits``, known symbols included. Zero LLRs are erasures and never count.
- The beat is a burst when the count reaches the limit of the window. The limit is the larger of
  an eighth of the bits (P x 2 in QPSK, P x 4 in 16QAM) and the smallest count that a binomial
  over those bits reaches with a probability of 1e-9 or less, at four times the theoretical BER
  of the channel Es/N0 at the rise. The factor covers the implementation loss and taps that are
  still settling.
- A window whose limit exceeds half the bits is not judged and is counted as blind, because a
  half turn of a 16QAM polarization leaves about half of the bits wrong. A window whose lock
  falls before the first superframe start cannot be aligned and is counted as unchecked.
- A test that saw ``locked`` rise fails if no window was checked. Before its verdict the test
  waits up to SF_WORDS + LATENCY + 72 clocks for an open window to close.

The window is short on purpose. Tests that turn the link after lock (phase_slip, frame_wrong_link,
acq_lock_loss) do so after a measurement of at least a quarter superframe plus a wait for the
next superframe start, so their planned bursts fall outside it, and a relock after them opens a
window of its own. A slip of the phase search at a low Es/N0 is not a lock-time burst either,
and a 64-clock window makes one unlikely to fall inside.

.. list-table:: Burst limits
   :header-rows: 1

   * - Es/N0 and modulation
     - Limit at P = 16
     - Limit at P = 128
   * - 20 dB and above, either modulation
     - 4 of 32 (QPSK), 8 of 64 (16QAM)
     - 32 of 256, 64 of 512
   * - QPSK at 9.18 dB
     - 8 of 32
     - 32 of 256
   * - QPSK at 7.3 dB (BER 1e-2)
     - 13 of 32
     - 35 of 256
   * - 16QAM at 14.11 dB
     - 16 of 64
     - 64 of 512

Every test prints ``RESULT lock_burst`` with the windows, the checked ones and the largest count
of wrong bits seen in any polarization of a beat, with its polarization, its distance from the
rise in clocks and its limit. A window with bursts also prints how many polarization beats had
one and over which clocks after the rise.

LOCKED waits for the initial quadrant (interface specification, Lock indication), because the
output quadrant of a polarization at lock need not be the one kd_frame resolves. In a build
whose LOCKED rose without that wait, the check failed wherever the two differed. The burst covers the first 27 clocks after the rise at P = 16 and
the first 26 at P = 128, in one or both polarizations (acq_foe_load run at P = 16 had bursts in
59 of the 128 polarization beats of its window, up to its last clock), with a quarter turn (16 of 32 bits in
QPSK) or a half turn (32 of 32 in QPSK, about half of the bits in 16QAM). The words after it are
clean. The runs were seed 1, ``make top16`` and ``make top128`` with the lists narrowed to these
tests, and ``make seeds`` on seed 1 for the conjugated links:

.. list-table:: Largest wrong bits per polarization and beat after the rise of locked
   :header-rows: 1

   * - Test
     - P
     - Largest (limit, bits)
     - Verdict
   * - smoke_qpsk, smoke_16qam, phase_slip, frame_wrong_link (QPSK, ``:qam``, ``:qam:conj``)
     - 16
     - 0 (4 of 32 or 8 of 64)
     - pass
   * - qpsk_low_snr (9.18 dB), llr_auto (8 dB)
     - 16
     - 1 (8 of 32), 2 (11 of 32)
     - pass
   * - cd_qpsk, reset_mid_traffic, random_init, invalid_words, commit_in_flight, lane_skew,
       iq_impairments, zero_input, snr_estimate, adapt_same_pol
     - 16
     - 0
     - pass
   * - foe_offset at +/-2.5 GHz, monitors, adapt_cog (QPSK)
     - 16
     - 16 (4 of 32)
     - burst
   * - foe_sweep (QPSK)
     - 16
     - 32 (4 of 32)
     - burst
   * - adapt_blind, adapt_align, adapt_sop_track, adapt_dgd, acq_zero_input, acq_lock_loss
       (16QAM, 30 dB)
     - 16
     - 32 to 42 (8 of 64)
     - burst
   * - ber_16qam, frame_wrong_link:qam:conj at 14.11 dB
     - 16
     - 38 (16 of 64)
     - burst
   * - frame_wrong_link:qam:conj
     - 128
     - 0 (64 of 512)
     - pass
   * - smoke_16qam:chain, acq_time:case=1:chain, timing_low_snr:qam, acq_foe_load,
       frame_wrong_link:qam:conj at 14.11 dB
     - 128
     - 272 to 279 (64 of 512)
     - burst

Two P = 128 runs failed the check while LOCKED rose on the quadrant alone: ``top128:adapt_dgd`` on seed 1
and ``accuracy_adapt:fo_ghz=-2.5`` on seed 2 at 14.323 dB (at 13.903 dB that seed passes the
check, Accuracy and tracking). We traced both on a P = 128 model of the RTL before the FOE
retry, with a monitor bound into kd_top and a per-block comparison of the output words against the
transmitted symbols under every quarter turn, conjugation, polarization and a shift of up to two
symbols, in a build outside the suite. In the beats of both bursts every block matched its own
polarization at zero shift and without conjugation, so swap, conjugation and the aligner were
right. The wrong beats were quarter turns of part of a word.

The mechanism is the same in both runs. kd_frame measures the initial quadrant on a training at
the kd_cpr output and pulses it about 10 clocks after that training has left kd_cpr. The pulse is
added to kd_cpr's quadrant state, so a quarter-turn slip of the unwrap in between is kept, and the
words that carry the initial quadrant leave a quarter turn off. The pulse also arms kd_cpr's
pilot correction, which turns the polarization back on the second pilot after it. At P = 128 that
was inside the first word with ``locked`` high, so about half of that word was turned.

.. list-table:: Traced lock bursts at P = 128 (clocks of kd_top, output clocks for the beats)
   :header-rows: 1

   * - Event
     - adapt_dgd, seed 1, 30 dB
     - accuracy_adapt at -2.5 GHz, seed 2, 14.32 dB
   * - kd_frame lock (second confirmation)
     - 478
     - 1,118
   * - initial quadrant measured, pulse
     - 2 and 2 at 493, pulse 494
     - 2 and 0 at 1,133, pulse 1,134
   * - unwrap slip after the measured training
     - 490, kd_cpr polarization 1 (output X, swap set)
     - 1,122, output X
   * - pilot correction
     - 498
     - 1,138
   * - beat with ``locked`` rising
     - 509, X blocks 0 to 3 a quarter turn off (146 of 512 bits)
     - 1,149, X blocks 0 to 3 a quarter turn off (127 of 512 bits)
   * - later bursts in the window
     - Y slipped at 518, corrected at 521, beats 531 and 532
     - none

adapt_dgd adds a second cause. It runs CMA in manual mode from the centre spike with frame search
on from reset, and at P = 128 a superframe is 128 clocks, so kd_frame locked 478 clocks after
reset, long before the equalizer settled. At 30 dB the share of symbols wrong under the best
rotation was 30 % over the 20 beats before the rise, 21 % over the 32 after it, then 10 % and
3.6 % over the next 40 and 36 beats. kd_cpr's quadrant state changed in 25 of the 128 clocks of
CONFIRM. kd_frame still confirmed, because the trainings correlate on any mix of the
polarizations and its 16QAM pilot check counts lone pilots, while a slipping unwrap turns runs of
pilots. The P = 16
test passes because there a superframe is 1,024 clocks and lock comes after 3,177 clocks, when
CMA has settled. Manual mode with ADAPT_ENABLE and CMA forced is a setting a user can make, so
we count this as a weakness of the design and not of the test.

Both causes are closed by the pilot run of kd_lock (interface specification, Lock indication).
The slip before the quadrant is corrected at the pilots, and the correction starts the run
again. Under manual CMA the corrections and wrong pilots keep the run from completing until the
equalizer has settled. On seed 1 at P = 128 adapt_dgd corrected Y at clock 498 and X at 521, and
``locked`` rose at the kd_demap input at clock 652, with 1 wrong bit as the worst beat of its
window.

A run that starts with the initial quadrant is not enough under the sequencer.
``top128:acq_foe_load`` (16QAM at 13.903 dB, -2.5 GHz) then saw X slip 13 clocks after the rise
(264 of 512 bits wrong). We took the clock of every correction in the DD state, with the
adaptation mode and the increment error, from a monitor bound into kd_top in a build outside the
suite, on acq_foe_load draws 1 to 10 and on accuracy_adapt at 0 Hz on seeds 1 to 3 and at
+2.5 GHz on seed 1 (draw 2 is the suite's draw). The increment was within 7.2e-4 rad per
symbol of the channel at every correction of the first 320 clocks, well inside the kd_foe
bound, so the fine frequency loop had settled.

.. list-table:: Corrections by DD state time, P = 128, 13.903 dB
   :header-rows: 1

   * - DD state time (clocks)
     - Clocks watched, both polarizations
     - Corrections
     - Per clock
   * - 0 to 127 (RDE and pilot mode)
     - 1,792 (14 runs)
     - 3 (at 52, 52 and 68)
     - 1.7e-3
   * - 128 to 319 (DD mode, first 192 clocks)
     - 2,688
     - 5 (at 142, 143, 163, 168 and 299)
     - 1.9e-3
   * - 320 to the end
     - about 36,400
     - 6 (at 551, 739, 1,819, 2,820, 9,026 and 9,125)
     - 1.6e-4

The clocks are those of the correction, which follows its slip by at most about 21 clocks. The
first 320 clocks of the DD state slip about ten times as often as the rest, and four of the ten
draws of acq_foe_load slipped there. These are transients of the acquisition (the steps from
RDE through pilot mode to DD, with the equalizer still converging), not the random slips of a
settled link. At the settled rate a 64-clock window of the burst check meets a slip with a
probability of about 1 %, which no rule at lock can remove.

A run that starts with STATUS.ACQUIRED (DD state time 256) needs the equalizer to be close to
its settled error by then. The steps from RDE through the pilot step to DD are where it catches
up with a turning SOP. RDE is a first-order loop, so it lags the rotation of lock_tracking (the
Jones matrix turns by about 6.5e-4 rad per clock), and the lag mixes the two outputs and spoils
the metric of the phase search. The pilot step therefore adapts on every symbol of its block,
the known symbols against their sequence and the others on their DD decisions, with twice the
DD step (kd_adapt note, Step sizes). On the known symbols alone the taps almost stood still
through the 64 clocks of the step and the update delay after it, the lag reached DD whole, and
the corrections in the table above came from it.

We measured both forms in the same-algorithm receiver, with a temporary probe in a copy of it
that took the DD error of the gradient block and every correction by DD state time. We ran
``accuracy_check`` at P = 128 and 13.903 dB with the CMA hold of ``make accuracy`` on 48 SOPs
drawn uniformly on the sphere, on the channel of lock_tracking (500 krad/s and 500 kHz). The
error is in units of its mean from DD state time 768 to 1,535 of the same runs, and the
corrections are per clock and polarization.

.. list-table:: DD error and corrections of the same-algorithm receiver by DD state time, P = 128, 13.903 dB
   :header-rows: 1

   * - DD state time (clocks)
     - Known symbols only, error
     - Corrections
     - With decisions, error
     - Corrections
   * - 0 to 63 (RDE)
     - 1.16
     - 2.8e-3
     - 1.16
     - 2.8e-3
   * - 64 to 127 (pilot step)
     - 1.20
     - 8.6e-3
     - 1.19
     - 7.2e-3
   * - 128 to 191
     - 1.24
     - 1.9e-2
     - 1.09
     - 1.6e-3
   * - 192 to 255
     - 1.18
     - 9.6e-3
     - 1.05
     - 1.6e-4
   * - 256 to 383
     - 1.10
     - 2.0e-3
     - 1.04
     - 8.1e-4
   * - 384 to 639
     - 1.03
     - 4.1e-4
     - 1.03
     - 2.8e-4
   * - 768 to 1,535
     - 1.00
     - 1.5e-4
     - 1.00
     - 1.4e-4

MU_PILOT 3 (the DD step) gave 6.0e-3 and 1.8e-3 corrections at 128 to 191 and 192 to 255, and
MU_PILOT 2 was kept. QPSK at 7.33 dB (34 SOPs) and 16QAM at +2.5 GHz (33 SOPs) gave the same
picture, and the BER counted after the acquisition did not change. With the corrections of 96
SOPs of the receiver, a run counted from DD state time 256 would complete at 384 on 83 of them
and by 556 on all, and a correction would fall within 64 clocks after the completion on 3, about
what the settled rate gives (1.7).

.. list-table:: Lock with the pilot run, seed 1
   :header-rows: 1

   * - Runs
     - Rise of ``locked`` at the port
     - Largest wrong bits in a beat of the window (limit)
   * - P = 128, sequencer, acq_time cases 0 to 3 and the worst phase, acq_accuracy,
       acq_foe_load, acq_same_pol, acq_wrong_cd, acq_zero_input, lock_tracking draw 10 and
       draw 2 at 13.903 dB with LLR.SCALE written
     - 391 to 396 clocks after the polled entry to DD (DD state time about 384)
     - 33 of 512 (64) in acq_accuracy, 17 in acq_foe_load, 14 in lock_tracking draw 10, 0 at
       30 dB
   * - P = 128, adapt_dgd, manual CMA
     - not measured again
     - 1 of 512 (64)
   * - P = 128, lock_tracking at 13.903 dB with LLR.SCALE written, draws 1 to 24 (``+draw=``)
     - 391 to 393 clocks after the polled entry to DD on 22 draws, 445 and 501 on draws 8 and
       13, whose runs were broken by a correction
     - 40 of 512 (64) on draw 21, no burst. Draws 2, 16, 22 and 23, which had bursts when the
       run counted from ACQUIRED on the known symbols alone, had 17, 27, 20 and 19.
   * - ``make top16``, lock_tracking draws 1 to 48 at 14.098 dB
     - 515 clocks after the polled entry to DD on 46 draws, 643 on draws 34 and 38
     - 19 of 64 (limit 16) on draw 12 and a slip in lock on draw 47 (below), 15 of 64 on
       draw 15, at most 9 of 64 on the others
   * - ``make top16``, lock_dgd draws 75 and 16, acq_accuracy case 2 draw 103,
       acq_zero_input draw 101, acq_lock_loss, adapt_dgd, adapt_sop_track
     - 515 clocks after the polled entry to DD where the sequencer runs
     - 3 of 64 (limit 17) in acq_accuracy, 0 in the others, 0 chain mismatches

With LOCKED on the initial quadrant alone, the words after the rise could still be wrong where
the sequencer reached DD without a reinitialization. We ran two acquisitions from reset over
noise draws on that RTL (``make top16`` and ``make top128`` with the lists
narrowed, suite seed 1, ``+draw=`` 1 to 96 at P = 16 and 1 to 16 at P = 128):

.. list-table:: Lock windows with bursts over noise draws
   :header-rows: 1

   * - Run
     - Windows with a burst
     - Bursts seen
   * - lock_dgd, P = 16, 20 dB, 30 ps DGD
     - 30 of 96
     - 28 draws with 10 to 18 of 64 bits wrong in one to three beats, 27 to 63 clocks after the
       rise, SLIPS 0. Draws 33 and 75 with one counted slip, draw 75 in nine beats 45 to 53
       clocks after the rise with up to 34 of 64 bits wrong.
   * - lock_tracking, P = 128, 14.098 dB, MODE.LLR_SCALE_AUTO
     - 5 of 16
     - Draw 10 with 119 of 512 bits of X wrong in the first beat with ``locked`` high and 241
       of 512 60 clocks after the rise. The other four with one or two beats 22 to 59 clocks
       after the rise.
   * - lock_tracking, P = 128, 13.903 dB, LLR.SCALE written
     - 9 of 16
     - Draw 2 with 214 of 512 bits of X wrong 6 clocks after the rise. The other eight with
       one or two beats 45 to 61 clocks after the rise.

In every one of these runs the sequencer reached DD with lock without a reinitialization, and
``locked`` rose 28 to 30 clocks after the polled entry to DD. A word leaves kd_mimo 38 clocks
before it reaches the output, so the words of the window left the equalizer in about the first
56 clocks of DD, where adaptation runs RDE (kd_ctrl note). The bursts are not spread evenly over
the window. In 9 of the 14 windows with a burst at P = 128 they lie 53 to 61 clocks after the
rise, on words that left the equalizer 45 to 53 clocks into DD, which is about one tap-update
delay (44 clocks) after RDE began. At P = 16 the first burst of 22 of the 30 windows lies 27 to
41 clocks after the rise. That points at a step of the lock sequence rather than at noise. The
tests keep one draw of each kind: ``lock_dgd:draw=75`` and ``lock_dgd:draw=16`` at P = 16, and
``lock_tracking:draw=10`` and ``lock_tracking:draw=2:llr_written:esn0=13.903`` at P = 128. None
of the 16 draws at 13.903 dB had a burst in the first beat.

Slips in lock and the window. At the accuracy Es/N0 the design slips in lock now and then and
corrects the slips at the pilots, which the tracking target allows. We measured SLIPS at
13.903 dB at P = 128 on seed 1 over counts of 8,192 clocks: 0 and 6 in accuracy (0 and +2.5 GHz),
0 and 0 in accuracy_adapt, 2 in tracking and 0 in tracking:worst, so 8 corrections over 49,152
clocks. That is 1.6e-4 per clock over both polarizations, and a 64-clock window holds a slip
with a chance of about 1 % (4.6 % at the rate of the worst count, accuracy at +2.5 GHz). Right
after an acquisition it is far higher: lock_tracking counted 43 corrections over the two
superframes after ACQUIRED in its 32 runs (8,192 clocks), 5.2e-3 per clock, or a slip in 29 % of
windows.

On that RTL we looked for a rule by which the check would let one slip in lock pass and still fail the words
that are wrong because of the lock: one run of consecutive burst beats per polarization, no
burst in the clocks up to the second pilot after the first locked word (2 clocks at P = 128, 9
at P = 16), no more beats than a slip corrected within the kd_cpr note's bound touches, a clean
beat after the run, and only where the theoretical BER at the rise is at least 5e-3 (16QAM below
14.86 dB, QPSK below 8.22 dB). Such a rule fails a half-turned polarization at the rise, a first
beat 22 % wrong, the unconverged row of acq_same_pol draw 1 (16 dB) and the slips at 20 dB. It is
not sound, and the check stays as it is, for two reasons:

- After an acquisition by the sequencer, the words of the window were equalized during RDE, and
  the clustering above shows that most slips there come from the lock sequence and not from
  noise. The same slips at 14 dB would be passed as ordinary ones, although they are the fault
  that lock_dgd shows at 20 dB.
- Where the window does not follow an acquisition by the sequencer (static bring-up or forced
  adaptation), slips come at the steady rate, so about 1 % of windows hold one. The runs are on
  fixed seeds, so a window that fails on a slip fails every time and can be traced like any
  other failure.

``locked`` now rises one pilot run after ACQUIRED, on words equalized well after RDE. The rule
has not been tried against a slip rate measured in that window.

With the run counted from ACQUIRED, but before the pilot step adapted on decisions, we swept
the P = 16 acquisitions from reset again over draws, each run on its own with
``dv/run_top.sh`` on the P = 16 Vtb:

.. list-table:: Lock burst check over draws at P = 16, run counted from ACQUIRED
   :header-rows: 1

   * - Runs
     - Failing
     - Worst wrong bits in a beat of the window (limit)
   * - lock_dgd, ``+draw=`` 1 to 400
     - none
     - 1 of 64 (8)
   * - lock_tracking, ``+draw=`` 1 to 96
     - 5 (draws 12, 38, 47, 52 and 90)
     - 37 of 64 (16)
   * - acq_accuracy, suite seeds 1 to 12 (48 corners at 13.903 dB)
     - 2 (seeds 2 and 5)
     - 19 of 64 (17)
   * - acq_zero_input and acq_lock_loss, suite seeds 1 to 12
     - 8 acq_zero_input runs, none on the lock check (Acquisition)
     - 0 of 64 (8)

The acquisition rows were run with the reduced build's earlier TIMING reset (Acquisition).

Every lock_dgd draw reached DD with lock with REACQS at 0, in 3,677 or 4,703 clocks (one
superframe more on 38 draws). Draws 128, 151 and 379 reinitialized the Y row once, and 12 draws
counted slips before ACQUIRED, none after it. The draws with bursts in the earlier table were
clean. In a
build outside the suite with the window stretched to 1,900 clocks, draws 1 to 60, 128, 151 and
379 had at most 2 wrong bits per polarization over the 121,600 bits of the window.

The failing runs are of two kinds:

- lock_tracking draws 38 and 47 counted one slip after ACQUIRED, and 6 beats of one
  polarization are over the limit, 7 to 12 clocks after the rise (Y, up to 37 of 64) and 31 to
  36 clocks after it (X, up to 36). These are slips in lock, which the specification allows.
- A single beat of X is over the limit with no slip counted after ACQUIRED: lock_tracking
  draws 12, 52 and 90 (20, 16 and 16 of 64, at 10, 2 and 29 clocks after the rise) and
  acq_accuracy corner 2 of seed 2 and corner 0 of seed 5 (19 and 17 of 64, at 63 and 62
  clocks). With the window stretched to 300 clocks, no beat after the first 64 clocks of these
  runs had more than 11 of 64 wrong. That sample (5,192 polarization beats) is too small to
  tell these beats from the tail of the noise at these Es/N0, which is wider than the binomial
  of the limit. At the 0.9 to 1.6 % of wrong bits measured in those clocks, the binomial gives
  all 5,192 beats less than a 0.4 % chance of one beat with 9 or more wrong, and 4 of the 11
  windows held one. The suite keeps ``top16:lock_tracking:draw=12`` and
  ``top16:acq_accuracy:case=2:draw=103``.

With the pilot step adapting on decisions and the run counted from ACQUIRED, the sweep of
lock_tracking draws 1 to 48 at P = 16 (table above) failed on draw 12, one beat of X with 19 of
64 wrong 62 clocks after the rise and no slip counted after ACQUIRED, and on draw 47, the slip in
lock of the first kind, 31 to 36 clocks after the rise. Draw 38 passed. The kind of the beat of
draw 12 has not been traced, and ``top16:lock_tracking:draw=12`` is in ``KNOWN_FAIL``.

Bit-exact chain
~~~~~~~~~~~~~~~

``kd_tb_chain`` is bound into ``kd_top`` and runs with ``+chain``, which every P = 16 top-level
run of the Makefile sets, and at P = 128 the entries ``smoke_qpsk:chain``, ``smoke_16qam:chain``
and ``acq_time:case=1:chain``. In every clock it steps the bit-exact C models of the seven path units
(``dv/model/kd_bitexact_*.c``, each written from its unit note and checked against its unit in
``dv/bitexact``) with the ADC word at the ports. The control units have no bit-exact model, so
their outputs into the path are taken from the design in the clock they appear: the pending
configuration and the marker, ``ctrl_all_seq``, the taps and their load, the COG word, and
kd_frame's position, aligner, quadrant, swap, conjugation, scale and lock.

The blind CD scan is modelled in the chain (``kd_bitexact_scan.c``), from the decision rules and
the scan timing of the kd_cdcomp note. It takes the scan start and ``scan_forced`` from
``ctrl_all_seq``, the CD fields from the pending set and the marker at the kd_cdcomp input, and
scores each hypothesis with the metric of the chain's own kd_timing model. Each decision is
handed to the kd_cdcomp model as a set change on the word that enters in that clock, which is
where the note places the flip. We model the scan rather than take the CD in use from the
design because at P = 16 the scan result is decided by metric noise. Only a model fed with the
same bit-exact metric predicts it, and a CD copied from the design would let a wrong pass
order, dwell alignment or tie rule through unseen. The scan sequence itself is also checked on
its own in the kd_cdcomp unit testbench against a synthetic metric. The cdcomp model cannot
cancel a set that is already decided, so a decision less than 12 clocks after the one before
fails the run as not modelled. None occurred in acq_zero_input, which runs two scans and
matches the design in every clock, with CD_SCAN_RESULT equal to the model's result.

It compares the sideband at every unit boundary and ``clkctl_word`` in every clock, the data at
every boundary wherever the unit notes define it, and every LLR and TUSER bit of every beat with
TVALID high. A mismatch is reported at the first unit that differs, as clock, unit, lane,
expected and seen, and fails the test through ``tb_error``. The run also fails when no beat was
compared. The end of a passing run prints ``RESULT chain beats=<n> llrs=<n> mismatches=0``.

At P = 128 the check added 12 % to the processor time of smoke_qpsk (seed 1, 320 s against
286 s for 6,027 clocks) while the C model was compiled at -O0, as the generated code of that
build is. The C model alone takes about 0.7 ms per clock at -O2 and 2.6 ms at -O0, against
about 47 ms per clock for the design, so the top-level build now compiles it at -O2 at every P.
These runs matched the design in every clock:

.. list-table:: Chain check at P = 128, seed 1
   :header-rows: 1

   * - Run
     - Clocks
     - Beats compared
     - Mismatches
   * - smoke_qpsk
     - 6,027
     - 5,904
     - 0
   * - smoke_16qam
     - 4,619
     - 4,496
     - 0
   * - cd_qpsk, 1,600 ps/nm (no lock, the test fails as listed in the known issues)
     - 7,177
     - every valid beat up to the end
     - 0
   * - acq_time case 1 (sequencer, two CD scans, CMA, frequency tracking, -1,600 ps/nm,
       -2.5 GHz, 30 ps DGD)
     - 4,590
     - 4,467
     - 0

The seven path units therefore follow their notes bit for bit with CD compensation at the full
size, and the missing lock of cd_qpsk at P = 128 comes from kd_frame or from the algorithms of
the notes, not from an implementation difference in the path.

APB driver
~~~~~~~~~~

``kd_apb_driver.svh`` has ``apb_write`` and ``apb_read`` (setup, access, wait for PREADY with a
64-clock timeout, PSLVERR returned), and the checked forms ``reg_write``, ``reg_read``,
``reg_expect`` and ``reg_expect_error``. The tests take addresses and reset values from
``kd_regs_pkg``, apart from apb_regs. Its expected addresses, reset words and fields come from a
table in the test, typed from the register map of the interface specification, so that a wrong
value in the package cannot pass. The same test compares that table with the software header
(``sw/kd_regs.h``), which ``dv/tb/kd_tb_regs.c`` hands over through a DPI function.

We checked that the header comparison can fail. On two scratch copies of the tree, one with
``KD_MODE_RESET`` changed from 0x00000E48 to 0x00000E49 and one with ``KD_LLR`` moved from 0x0128
to 0x012C, apb_regs at P = 16 on seed 1 failed with exactly one error each, naming MODE's reset
word and LLR's address. The product header was not touched.

Test selection and pass rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test is chosen with ``+test=NAME`` and the seed with ``+seed=N``. A watchdog stops the run
after ``+max_cycles`` clocks (400,000 by default). Every check failure is counted, and the final
line is ``TEST PASSED`` only when there were no failures, at least one tag came out, TVALID was
checked and the test reached its own checks. Otherwise the run ends with ``$fatal``. Every run
prints the simulated clocks per second.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+test=``
     - smoke_qpsk
     - test name
   * - ``+seed=``
     - 1
     - model and tag seed
   * - ``+esn0=``
     - 30 dB
     - Es/N0 per polarization (ber_16qam: the Es/N0 of the accuracy target)
   * - ``+beats=``
     - 2 superframes
     - beats measured by the smoke tests
   * - ``+symbols=``
     - 2^17 at P = 16, 2^20 at P = 128
     - symbols per polarization for ber_16qam
   * - ``+cd=``
     - 200 at P = 16, 1600 at P = 128
     - CD of cd_qpsk in ps/nm
   * - ``+mimo_shift=``
     - 7
     - right shift of the MIMO product sum assumed by the static taps
   * - ``+tap_design=``
     - 0 (1 for ber_16qam)
     - static taps: 0 matched filter, 1 MMSE
   * - ``+tap_shift=``
     - 0
     - first T/2 position tried for the static taps
   * - ``+seq_enable=``
     - 0
     - MODE.SEQ_ENABLE in the static bring-up
   * - ``+max_cycles=``
     - 400000
     - watchdog
   * - ``+trace``
     - off
     - prints the loop state while waiting for lock and the error count every 512 beats

Static bring-up
~~~~~~~~~~~~~~~

Every traffic test starts the same way: MODE (modulation, timing, CPR, DC, AGC and IQ on,
adaptation off), CD and LLR scale 1.0 are written to staging, the 60 static taps from the model
are written to the TAP window and handed over with CMD.TAP_LOAD, the taps in use are read back
and compared, and CMD.COMMIT is issued and waited for. The test then waits for ``locked``.
The determinant timing detector settles at one of two points T/2 apart, and static taps
centred on tap 7 only see the symbol instant at one of them. If the frame does not lock within
eight superframes, the taps are moved by one T/2 sample and the wait is repeated.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - smoke_qpsk
     - QPSK at 30 dB, no other impairment, +20 ppm clock error, static taps. Lock, alignment,
       latency and tags, flags, zero bit errors and zero erasures over two superframes,
       sampling clock locked, all saturation counters zero.
   * - smoke_16qam
     - The same in 16QAM.
   * - cd_qpsk
     - As smoke_qpsk with CD in the channel and the same value in the CD register. CD_IN_USE
       must read the committed value.
   * - ber_16qam
     - 16QAM at the Es/N0 of the accuracy target (13.903 dB), MMSE static taps, and the LLR scale
       set for 4 steps per nat from the channel noise (``4 x 2^23 / sigma^2``), as the noise
       estimate would set it. The count starts two superframes after lock (``+settle_sf=``), as
       the same-algorithm receiver's does. Prints ``RESULT ber=<value> target=1.1e-2`` with
       erasures counted as half an error and fails above the target.
   * - reset_mid_traffic
     - After lock, ``rst_n`` is pulsed alone in mid-traffic twice. The first time a write to
       IRQ_MASK has its access phase while the synchronized reset is still asserted, and it must
       complete with exactly two wait states, in the second clock after the release, with its
       effect. The second time a read of ID has its setup phase in the last reset clock and its
       access phase in the first clock after the release, and must complete with exactly one
       wait state. MODE must read its reset value. The link is brought up again and must show
       the same latency and a clean BER.
   * - random_init
     - Run with ``+verilator+rand+reset+2``. Every register starts from a random value, reset
       falls before the first clock edge so that every asynchronous reset sees an edge, and
       traffic runs through the reset. The smoke checks follow. The monitor also shows that no
       tag and no TVALID leaves for words that entered before the release.
   * - invalid_words
     - After lock, groups of 1, 1, 2 and 3 words are sent with ``adc_valid`` low, the first
       with a tag. Their beats must have TVALID low, the beats just before and after must be
       full erasures with TVALID high, erasures must stay within two beats before and six after,
       no non-zero LLR may be wrong, lock must hold and ``clkctl_word`` must not step by more
       than twice the largest step of the 300 clocks before.
   * - commit_in_flight
     - After lock, LLR scale 0 is committed. Every staging write while STAGING_LOCKED is high
       must get PSLVERR and leave staging unchanged. After the launch, COMMIT_PENDING must still
       be high and a staging write must be accepted without reaching the pending set. The new
       scale must switch every LLR of one beat and every beat after it (no beat mixes zero and
       non-zero LLRs), on a beat with a superframe start or the one after, shortly before
       COMMIT_PENDING falls. A second commit restores 1.0 under the same rules, and the link must
       be clean afterwards.
   * - apb_regs
     - Every register of the map that has a reset value (ID, PARAM, CMD, STATUS without the bits
       that follow an input, IRQ_STATUS, IRQ_MASK, the staging registers, the acquisition times,
       the counters and the TAP window) must read its reset word from the register map in every
       bit, unlisted bits as 0. Every RW and staging register must read back a written pattern in
       its listed bits and 0 elsewhere. PPROT is ignored, partial writes, writes to every
       read-only register and accesses to unmapped addresses must get PSLVERR without effect, CMD
       reads zero and the counters clear. The address, the reset word of the shipped build and
       the field masks of every register in the software header must match the register map.
   * - lane_skew
     - The model delays XQ by 8 samples and advances YI by 8 samples against XI. Without
       DESKEW the link must, at both tap positions, either fail to lock within the bring-up
       wait or show wrong bits, erasures or flag errors over one superframe. After a second
       reset DESKEW is set to XQ -8 and YI +8 (a positive value delays its lane) and committed.
       The smoke checks follow over one superframe.
   * - iq_impairments
     - DC offsets of +6, -4, +3 and -7 LSB on XI, XQ, YI and YQ, a Q gain 1 dB above I, 5
       degrees of I/Q phase error, XQ a quarter sample late and YQ an eighth of a sample early,
       with IQSKEW XQ -16 and YQ +8. At 30 dB the smoke checks must pass. The same seed then
       runs with and without the impairments at the Es/N0 where theory gives a QPSK BER of
       3e-4 (10.71 dB), four superframes each. Prints ``RESULT iq_penalty_db=<value>
       limit=0.5``, the difference of the theoretical Es/N0 of the two BERs, and fails above
       0.5 dB. Saturation counters must stay at zero in all three runs.
   * - zero_input
     - After lock the ADC words are all zero for twice LOS.COUNT clocks, and then the signal
       returns without a reset. STATUS.LOS must not rise before COUNT zero words and must rise
       within COUNT + 200 clocks, IRQ_STATUS.LOS and ``irq`` (LOS unmasked) must be set, and
       LOS must clear within COUNT + 200 clocks of the return. The saturation counters are
       read in the gap and after the return and must be zero. The monitor checks every tag and
       TVALID through the gap, and the link must be clean over one superframe afterwards.
   * - timing_lock_time
     - From reset with the register reset values (TIMING 0x96 at P = 16), +20 ppm and a
       sampling phase of 0.3, STATUS is read back to back (one read every 3 clocks).
       TIMING_LOCKED must read 0 on the first read, rise within 512 clocks of the reset
       release and stay set up to 1,024 clocks. Prints ``RESULT timing_lock_clocks=<value>``.
   * - foe_offset
     - ``+fo_ghz=`` of +2.5 or -2.5 GHz at the full rate, FOE tracking on. The coarse estimate
       must be loaded at lock, FOE_INC_MON is sampled every 256 clocks, and the link must be
       clean with SLIPS at zero.
   * - foe_sweep
     - The offset sweeps from -2.5 to +2.5 GHz over twelve superframes with FOE_LOOP.KI_SHIFT 8.
       The increment must stay within the predicted error plus 3e-3 rad per symbol, with no
       bit error and no loss of lock. The prediction is the sweep over 0.65 x 2^KI_SHIFT words
       (the transient peak of the kd_foe note) and over the 73 clocks from the ADC to the NCO
       output that FOE_INC_MON shows.
   * - phase_slip
     - Phase steps of +1/4, -1/4 and 1/2 turn in one symbol after lock, and a quarter turn after
       the last pilot of a superframe. SLIPS must rise by exactly two per step (one per
       polarization), bit errors must end with the block of the second pilot that follows the
       step, no more than 143 symbols may be turned (399 across the training), and
       IRQ_STATUS.SLIP must be set.
   * - snr_estimate
     - QPSK and 16QAM from 20 down to 8 dB Es/N0. SNR_X and SNR_Y must lie within -2.0/+0.8 dB
       of the channel value, the tolerance of the kd_frame note.
   * - llr_auto
     - QPSK at 8 dB with LLR_SCALE_AUTO. The error rate against the LLR magnitude must follow
       one step per nat within a factor of 1.25, and the mean LLR must lie within 12 % of the
       value the measured SNR predicts.
   * - qpsk_low_snr
     - QPSK at 9.18 dB over three seeds, then a drop from 30 dB to 9.18 dB after lock, judged in
       windows of 8,192 symbols. A window is wrong above an error rate of 0.1 on either
       polarization. Wrong windows while ``locked`` is high are allowed only when a loss of lock
       follows within the pilot check's three groups of 64 pilots, plus one window. After a loss
       the test issues CMD.REACQUIRE and the static bring-up. Every run must end locked with at
       least two correct windows, and a run without a loss of lock must stay within twice the
       theoretical BER.
   * - monitors
     - QPSK at 15 dB with 400 ps/nm of CD, a DGD of one symbol, a random SOP and +1 GHz at the
       full rate, static taps that invert the DGD. CD_IN_USE must equal the register, SNR_X and
       SNR_Y must lie within the kd_frame tolerance, SLIPS must read 0 and then exactly 2 after
       a quarter-turn burst, every SAT counter must read 0, and after a blind scan CD_IN_USE
       must equal CD_SCAN_RESULT. DGD must lie within the kd_dgd note's 0.025 T of the
       channel's DGD. FOE_LOOP.KI_SHIFT is 10, and 16 x 2^10 clocks after lock FOE_INC_MON must lie
       within the tolerance of the monitor accuracy table of the interface specification
       (2.9e-3 rad per symbol at 14.5 dB effective). CD_SCAN_RESULT is printed against the
       channel and not checked, because the scan metric is flat at P = 16. At P = 128 acq_time
       and acq_wrong_cd compare it with the channel against 200 ps/nm.
   * - frame_wrong_link
     - QPSK at 30 dB, and 16QAM with ``:qam``, static bring-up. After lock the channel swaps the
       polarizations (``sop_jump_deg`` 180), which the trainings alone would take four misses to
       notice. The locked link must deliver wrong bits, and ``locked`` must fall within LATENCY
       plus three groups of 64 pilots and one training (12,544 symbols) plus 32 clocks of the
       swap, the bound of the kd_frame pilot check. The unit must then lock again within four
       superframes in manual mode, LOCK_LOSSES must count one, REACQS none, IRQ_STATUS must hold
       LOCK_LOST and LOCK_GAINED, and the link must be clean with the swap resolved. With
       ``:conj`` the testbench negates the Q lanes of both polarizations in place of the swap, a
       conjugated link on which each pilot turns a quarter turn and the 16QAM check has the least
       margin. Below 20 dB (``+esn0=``) a clean link is one within twice the theoretical BER.
       On seed 1 the conjugated 16QAM link lost lock 627 clocks after the change at P = 16
       (``make top16``, bound 921) and 174 clocks after it at P = 128 (``make seeds``, bound
       235), at 30 dB and at 14.11 dB alike. On the present tree every run of seeds 1 to 5 at
       P = 128 lost lock 176 clocks after it, at 30 dB and at 14.098 dB (``make seeds``).
   * - adapt_blind
     - 16QAM with 30 ps DGD, 2 dB PDL and a random SOP from the centre spike. CMA must reach
       lock, and RDE and then DD are forced through ADAPT.FORCE. Under CMA and under RDE the link
       is probed for two superframes, which must check at least half a superframe of aligned
       beats (512 at P = 16) with no flag error and no loss of lock. The wrong and undecided bits
       must stay below 1e-3 of the checked bits under CMA and below 1e-4 under RDE. At 30 dB
       the noise alone leaves no bit error, so these bounds judge the misadjustment of the blind
       equalizer, and CMA keeps a modulus error on 16QAM that never vanishes. Under DD the link
       must be clean with no saturation and no reacquisition.
   * - adapt_same_pol
     - Both rows are loaded on input X. REINITS must count, lock must follow with the Y row
       taken mainly from input Y, and no further reinit may follow.
   * - adapt_align
     - ``+skew=`` 1 or 2. Static taps for 30 ps DGD and a 45 degree SOP with the Y row moved by
       that many symbols. The static taps do not invert the DGD, so under them each
       polarization must lock with a BER below 1e-2, no flag error and no loss of lock. A row
       left misaligned would be wrong on about half of its bits. Under forced DD the link must
       then be clean.
   * - adapt_sop_track
     - DD tracking after convergence with 500 krad/s SOP rotation switched on. The link must
       stay clean.
   * - adapt_cog
     - 100 ps DGD with 4 dB PDL on the same axes as a stand-in for a static detector bias, DD
       forced after lock, twelve superframes. Every superframe logs the COG word on
       ``adapt_timing_cog``, the Farrow phase of the chain's kd_timing model (so the test needs
       ``+chain``), the tap centre and the mean CLKCTL. Over the last four superframes the tap
       centre must move by less than half a tap and stay within two taps of tap 7, the mean COG
       word must move by less than 4,096 (1/16 of a T/2 sample), and neither the COG word nor
       the Farrow phase (clamp 512) may reach its clamp. A COG word that never leaves zero fails,
       because the bias was then not seen. SAT_TIMING must stay at zero.
   * - adapt_dgd
     - 16QAM at 30 dB with 30 ps DGD at the full rate (1.475 T at every P) and a random SOP,
       blind CMA from the centre spike, then DD forced. Under each mode the tap set must settle
       (less than 2 % change over 1,024 clocks within 16 tries), and four DGD readings an
       estimate apart must lie within the kd_dgd note's 0.025 T of the channel. The log carries
       the aligner settings and the tap set of each mode in the format of the kd_dgd unit test
       cases (lines marked DGDCASE). The link must then be clean with no saturation.
   * - acq_zero_input
     - Sequencer and CD scan on. All-zero input after lock must give LOS_WAIT, one
       reacquisition and relock with zero saturation counts. With ``+chain``, CD_SCAN_RESULT
       must equal the result of the chain's scan model. ``+draw=`` sets the channel seed of the
       case in place of the one taken from the suite seed, here and in acq_lock_loss, acq_time
       and acq_accuracy.
   * - frame_zero_energy
     - Noise of 30 LSB RMS with no signal, then valid all-zero words, with LOS COUNT at 65,535 so
       that LOS stays low. MODE holds CPR_ENABLE alone, ADAPT_ENABLE is committed ten clocks
       into the zeros, and 300 clocks follow. REINITS and REACQS must stay at 0, STATUS.LOCKED
       and the SF_POS valid bit low, and no beat may carry a superframe start or the locked bit.
       The bound kd_frame checker also fails any fine result over threshold with a zero metric.
       The saturation counters are printed and not judged, because noise alone is outside the
       specified input range. SAT_MIMO reads 4 at P = 16 and 52 at P = 128 on seed 1, with AGC,
       DC removal and timing off, and the counts were not examined.
   * - acq_lock_loss
     - Sequencer and CD scan on. A polarization swap after lock must count one lock loss and one
       reacquisition, set the three IRQ bits and relock. CD_SCAN_RESULT is checked as in
       acq_zero_input.
   * - timing_step_low_snr
     - QPSK, random SOP, +20 ppm and 0.3 sample. MODE 0x00000EFA is committed at clock 30 after
       the reset release, and the link runs at 12 dB until STATUS.ACQUIRED and the locked bit of
       the output are both set. The noise then steps to 7.33 dB (the QPSK 1.0e-2 point) for
       2^18 symbols per polarization. STATUS is read back to back, and TIMING_LOCKED must never
       read 0 and the locked bit must never fall after the step. The BER and the highest lock
       level of the timing loop while locked are printed and not judged. ``+draw=`` picks the
       noise draw and SOP, and the suite runs draw 1.
   * - acq_time (P = 128)
     - ``+case=`` 0 to 3. Sequencer on, +/-1,600 ps/nm, +/-2.5 GHz, 30 ps DGD, random SOP, four
       seeds and four superframe phases a quarter superframe apart. The run waits for
       STATUS.ACQUIRED with lock. DD adaptation starts at DD state time 128 and lock must hold
       through DD, so the DD-mode time is ACQ_TOTAL less 128. It must be at most 4,096 clocks,
       and so must the last rise of the locked bit at the port before ACQUIRED and lock were
       read, both counted from the launch. The ACQ_* registers must agree with the polled state log, CD_SCAN_RESULT and
       CD_IN_USE must lie within 200 ps/nm of the channel (the test's own limit, because the
       register carries no tolerance), with ``+chain`` CD_SCAN_RESULT must equal the
       result of the chain's scan model, and the link must be clean over four superframes.
   * - acq_accuracy (P = 128)
     - The four corners of acq_time (cases 0 to 3, their seeds, superframe phases, 30 ps DGD
       and random SOP) in 16QAM at the Es/N0 of the accuracy target (13.903 dB), each from reset
       with the sequencer and the CD scan on, or one corner with ``+case=``. The DD-mode time and
       the rise of the locked bit at the port are taken as in acq_time, and both must be at most
       4,096 clocks in every corner at P = 128. The ACQ_* registers must agree with the polled
       log. The link is not judged, because the accuracy
       tests measure the BER. It prints one ``RESULT acq_accuracy`` line per corner and a last
       one with the worst times and the most reacquisitions. A P = 16 build runs it as a smoke
       check on the channel of acq_zero_input (no CD, an eighth of the offset), where it must
       only reach DD with lock within 16,384 clocks plus eight superframes. There, on seeds 1 to
       3, one or two of the four corners reacquire once after FOE runs into its bound following
       an early CMA exit, with the same times on the tree before the start measure.
   * - acq_wrong_cd (P = 128)
     - CD register -1,600 against +1,600 in the channel with the scan disabled. The timeout must
       force the scan, and an unrelated COMMIT after lock must not drop the link or change
       CD_IN_USE.
   * - acq_same_pol (P = 128)
     - 16QAM at 16 dB, CD -1,600 ps/nm, +2.5 GHz, and a field of SOP2 x DGD (30 ps) x SOP1 with
       two fixed Jones matrices (the ``jones_sop`` keys of the channel model), sampling clock
       +20 ppm at 0.3 sample. On this link CMA puts both outputs on one polarization, one
       symbol apart, so the first confirmation in FOE misses and the Y row is reinitialized.
       Clock 30 after the release of reset writes IRQ_MASK (LOCK_GAINED), CD 0 and MODE
       0x00000E7F, then COMMIT, and STATUS is polled from then on. DD mode and the rise of the
       locked bit at the port must both come within 4,096 clocks, as in acq_time, with REACQS at
       0, and the state times are logged. ``+draw=`` selects
       one of four links (below), and ``+noise=`` sets the noise seed in place of the suite seed.
   * - acq_random (P = 128, ``make seeds``, and draws 8, 10 and 36 in ``make test``)
     - One draw of the acquisition target's conditions from the test seed: the sign of CD at
       1,600 ps/nm and of the offset at 2.5 GHz, a field of SOP2 x DGD (30 ps) x SOP1 with both
       Jones matrices uniform on SU(2), and an initial sampling phase uniform in [0, 1) sample.
       The link is 16QAM at 16 dB with the sampling clock at +20 ppm, and the start is the one of
       acq_same_pol (MODE 0x00000E7F at clock 30 after the release of reset, the CD scan on).
       The draw is printed with both matrices, and ``+draw=N`` takes the draw of test seed N.
       DD mode (ACQ_TOTAL less 128) and the rise of the locked bit at the port must both come
       within 4,096 clocks, as in acq_time, with REACQS at 0, and the lock burst check applies as
       in every test.
       The RESULT line also gives REINITS, the FOE retries, the worst count of the lock burst
       check and the BER of each output over two superframes after the lock burst window, which is printed and
       not judged. No register shows a retry, so a polled FOE visit longer than the first FOE
       bound (192 clocks) is counted as one.
   * - acq_draw (P = 128)
     - One draw of the case file ``dv/tests/cases/acq_draws.txt``, named by ``+draw=`` (a
       letter), with the start of acq_same_pol, and ``+noise=`` sets the noise seed as there.
       A line gives Es/N0, CD, offset, initial sampling phase, DGD, the CD register, MODE,
       whether the target is judged, and the two Jones matrices of SOP2 x DGD x SOP1. The ADC
       lanes are at 30 LSB RMS and the sampling
       clock at +20 ppm. STATUS is polled for 12,288 clocks, or 24,576 on an untimed draw.
       The DD-mode time is taken from the polled log (the last entry to DD plus 128), so that
       it counts from the launch even after a reacquisition. On a timed draw, DD mode and the
       rise of the locked bit at the port must both come within 4,096 clocks. Every draw must
       reach DD with lock, pass the lock burst check and end with every SAT counter at 0. The
       RESULT line gives both times, REACQS, REINITS, the worst count of the lock burst check,
       the BER of each output over two superframes after lock (not judged) and the eight SAT
       counters.
   * - lock_tracking
     - 16QAM at 14.098 dB (``+esn0=`` moves it) under 500 krad/s SOP rotation about the
       (1,1,1) axis of the channel after a random SOP, and 500 kHz combined linewidth, no CD and
       no offset. The sequencer runs from reset as in accuracy_adapt, with MODE.LLR_SCALE_AUTO,
       or with LLR.SCALE written from the channel noise under ``+llr_written``. DD with lock
       must come within 8,192 clocks plus eight superframes. ``+draw=`` sets the seed of the
       noise and of the SOP. The lock burst check gives the verdict on the words after the
       rise, and the run prints SLIPS at ACQUIRED and over the two superframes after it. At
       P = 16 the symbol rate is 8 times lower, so the phase-noise variance and the rotation per
       symbol are 8 times those at P = 128.
   * - lock_dgd
     - 16QAM at 20 dB with 30 ps DGD and a random SOP, no CD and no offset, the sequencer from
       reset with the scan off. Otherwise as lock_tracking, with 16,384 clocks plus eight
       superframes at P = 16.
   * - acq_foe_load (P = 128)
     - The channel of accuracy_adapt at -2.5 GHz on seed 2 with the SOP at theta 75 and phi 120
       degrees, where the same-algorithm receiver loads the coarse offset off by more than the
       bound (below). The sequencer runs from reset as in accuracy_adapt. On every change from
       FOE to FRAME the test reads FOE_INC_MON, which still holds the coarse load because
       tracking starts in FRAME, and every load must lie within 0.006 rad per symbol of the
       channel offset, the bound of the kd_foe note (Coarse offset error).
       DD with lock must follow. ``+draw=``, ``+sop_theta=`` and ``+sop_phi=`` choose another
       draw.
   * - tracking (P = 128)
     - 500 kHz combined linewidth and 500 krad/s SOP rotation at the Es/N0 of the accuracy
       target, 2^20 symbols per polarization, static bring-up and then forced DD adaptation. BER
       at most 1.3e-2, no loss of lock and no run of wrong windows of 4,096 symbols (an
       uncorrected slip). ``+worst`` and ``+reverse`` select the worst rotation axis and a
       reversal halfway (below).
   * - accuracy (P = 128)
     - ``+fo_ghz=`` 0 or 2.5. 16QAM with AWGN at the Es/N0 of the accuracy target (13.903 dB,
       Accuracy and tracking below), manual mode, static MMSE taps, frequency tracking on, LLR
       scale from the channel noise. Over 2^20 symbols per polarization from two superframes
       after lock it prints
       ``RESULT accuracy fo_ghz=<value> esn0=<value> ber=<value> target=1.1e-2``, with erasures
       counted as half an error, and fails above the target, on a loss of lock or on a flag
       error. Saturation counters are printed at lock and at the end. The error profile below
       is printed with the result.
   * - accuracy_adapt (P = 128)
     - ``+fo_ghz=`` 0 or 2.5. The same channel, Es/N0, LLR scale and checks. The sequencer runs
       from reset as in acq_time, with adaptation and frequency tracking on, ADAPT at its reset
       value, the CD register at 0 and the scan off. Acquisition (DD with lock) must come
       within 16,384 clocks plus eight superframes. The count of 2^20 symbols per polarization starts two
       superframes after it, ADAPT must still read its reset value, and REACQS must not move
       during the count. It prints ``RESULT accuracy_adapt ...`` as above, the acquisition
       time, the taps at the start and end of the count and the error profile. For diagnosis
       only, both accuracy tests take ``+foe_ki=`` (FOE_LOOP.KI_SHIFT), and accuracy_adapt takes
       ``+cma_hold=`` (manual CMA for that many clocks and until lock, then RDE, PILOT and DD
       forced through ADAPT.FORCE) and ``+acq_esn0=`` (acquisition at another Es/N0).
   * - sat_invariant (P = 128)
     - 16QAM at 20 dB with 1,600 ps/nm, 30 ps DGD and a random SOP, the sequencer started from
       reset, at an input RMS of 15 and of 32 LSB per lane (32 is where a dispersed signal reaches
       one clip in 10^4 samples). Every SAT counter is read every 256 clocks for 8,192 clocks and
       must stay 0, the clip rate must stay inside the specified range, and DD with lock must be
       reached.
   * - sat_scan (P = 128)
     - 16QAM at 16 dB, -1,600 ps/nm, -2.5 GHz, 30 ps DGD between fixed SOPs, sampling phase 0.3,
       30 LSB RMS per lane, the sequencer launched from reset as in acq_same_pol, so the scan's
       +2,048 ps/nm hypothesis leaves 3,648 ps/nm on the link. Every SAT counter must read 0 and
       the clip rate must stay inside the specified range. It prints the RMS and the largest
       component at the kd_cdcomp, kd_timing and kd_mimo outputs over the scan, and the number of
       spike symbols (8 times an even T/2 sample) outside the square of 2,880 and outside the
       MIMO's passing region. ``+hold=N`` holds the +2,048 ps/nm set for N clocks instead, with
       the CD register written and the sequencer, scan and adaptation off. ``+noise=N`` and
       ``+rms=R`` set the noise seed and the input RMS.

The four links of acq_same_pol share the rest of the channel. Each draw has its own pair of
Jones matrices in the test, except draws 1 and 2, which share one pair.

.. list-table:: acq_same_pol draws
   :header-rows: 1

   * - ``+draw=``
     - CD (ps/nm)
     - Offset (GHz)
     - Sampling phase (sample)
     - Jones pair
   * - 1
     - -1,600
     - +2.5
     - 0.3
     - first
   * - 2
     - +1,600
     - +2.5
     - 0.934
     - first
   * - 3
     - +1,600
     - +2.5
     - 0.934
     - second
   * - 4
     - +1,600
     - -2.5
     - 0.180
     - third

The BER of ber_16qam, accuracy, accuracy_adapt, timing_low_snr:qam and tracking counts the sign
of every LLR slot in use and counts a zero LLR as half an error. These tests run with
MODE.LLR_SCALE_AUTO at 0 and LLR.SCALE written by the testbench for 4 steps per nat from the
channel's noise variance (``4 x 2^23 / sigma^2`` on the 16QAM grid of 256), which is 0x0A47 at
14.098 dB and scales with the Es/N0 in linear terms. The share of zero LLRs depends on the
scale, and so does the BER. At 4 steps per nat the bit-exact data path leaves 0.99e-3 of the bits at zero at 14.11 dB
(Loss split at the static accuracy figure).

Tracking at the worst SOP orientation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracking BER follows the part of the SOP rotation that mixes the two outputs (Tracking and
the SOP draw, below), and the requirement does not restrict the orientation. With ``+worst`` the
tracking test sets the channel's ``sop_axis`` to 2, so the SOP turns about S2 of the transmitted
polarizations after the random initial SOP of the seed. The whole rotation then mixes the
outputs on every seed. Stimulus and checks are otherwise those of the tracking test.

With ``+reverse`` as well, the rotation rate steps from +500 to -500 krad/s after half the count
(4,096 clocks at P = 128) and the SOP turns back along the same circle. No requirement covers a
reversal, so this run is judged on lock and slips only: no loss of lock, no uncorrected slip, no
flag error and no saturation. Its BER is printed.

``+linewidth=`` (Hz, default 500e3) and ``+sop_rate=`` (rad/s, default 5e5) take one impairment
out for the loss split below.

``make seeds`` runs tracking and tracking:worst on seeds 1 to 5. The figures at the Es/N0 of
the target are under Accuracy and tracking (Open points and weaknesses). With the axis fixed in
the frame of the outputs, the random initial SOP hardly moves the BER: at 14.098 dB, the static
figure of ``make accuracy``, tracking:worst read 1.2054e-2 to 1.2184e-2 over seeds 1 to 5 on an
earlier tree, against 1.1745e-2 to 1.2327e-2 for tracking on the random draws. On seed 1 the
reversal reads 4 % above tracking:worst at 14.098 dB and 5 % above it at 13.903 dB, so with the
tap rate the reversal costs some BER, which is not judged. The first-order design read 1.514e-2
to 1.539e-2 at the worst orientation and 1.509e-2 to 1.541e-2 reversed, at 14.11 dB.

Each of these runs takes 27 to 33 s for 12,691 clocks on a quiet machine and up to 110 s with
three runs and other builds sharing it.

Bound checker
-------------

``kd_top_checker`` is bound to ``kd_top`` and checks nothing before the first reset, so that a
power-up state stays out of the checks.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - a_reset_outputs
     - In reset, TVALID, TUSER, ``clkctl_word``, PREADY and ``irq`` are zero
   * - a_outputs_known, a_tdata_known
     - No X on the control outputs after reset, nor on TDATA of a valid beat
   * - a_apb_enable_needs_select, a_apb_setup_first, a_apb_access_follows_setup,
       a_apb_stable_in_wait
     - APB4 requester rules, which keep the testbench honest
   * - a_apb_completes, a_apb_response_known, a_apb_read_data_known
     - Every access completes within 16 clocks with a known response
   * - a_one_superframe_start, a_start_is_known, a_no_llr_minimum
     - At most one start lane per beat, the start lane is flagged known when locked, no LLR
       of -32
   * - a_tag_latency, a_tag_origin, a_valid_follows_input
     - The tag path and TVALID against the input LATENCY clocks earlier

Cover points
~~~~~~~~~~~~

Cover points are concurrent ``cover property`` statements in the bound checkers. Verilator
counts each one with ``--coverage-user``, and ``dv/coverage.py`` reads the counts from the
coverage data files of the runs that ``make coverage`` merges, because ``get_coverage()``
returns 0 in Verilator. A point that no merged run reaches is a miss and fails the target.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Cover point
     - Checker
     - Event
   * - c_tag_out, c_locked, c_superframe_start, c_invalid_beat_locked
     - kd_top_checker
     - a tag out, a locked beat, a superframe start, an invalid beat while locked
   * - c_apb_wait, c_apb_error, c_tag_on_invalid
     - kd_top_checker
     - an APB wait state, an APB error, a tag on an invalid word
   * - c_tag_out (props)
     - kd_top_props_checker
     - the tag output of the formal property set
   * - c_run_end, c_value_moves
     - kd_dgd_checker
     - a DGD run ends with a load pending, and the DGD result changes
   * - c_los_entered, c_los_left, c_low_power_before_los
     - kd_ingest_checker
     - LOS entered, LOS left without reset, and a low-power word before LOS qualifies, on which
       the estimators hold
   * - c_clip_counted, c_deskew_at_end, c_skew_clamped
     - kd_ingest_checker
     - a clip counted, a valid word under a deskew of +8 or -8 on some lane, and a valid word
       under a fractional skew setting past +/-32, which clamps
   * - c_taps_load, c_align_clamped, c_clean_lost_to_tail, c_saturation
     - kd_mimo_checker
     - a tap set loaded, an aligner setting past +/-2, a word that is clean on its own but not
       after the aligner reaches into the previous word, and a saturation event
   * - c_tie, c_jump_up, c_quadrant_pulse
     - kd_cpr_argmin and kd_cpr_unwrap props
     - equal metrics, a carried quadrant step, a quadrant report
   * - c_seq_enter_<state>
     - kd_ctrl_seq_checker
     - each of IDLE, CD_SCAN, TIMING, CMA, FOE, FRAME, DD and LOS_WAIT entered from another
       state
   * - c_seq_restart_timeout, c_seq_restart_lock_loss, c_seq_restart_los,
       c_seq_restart_command
     - kd_ctrl_seq_checker
     - a restart by each cause, taken in the priority order of the next-state logic
   * - c_adapt_update_cma, c_adapt_update_rde, c_adapt_update_pilot, c_adapt_update_dd
     - kd_adapt_mode_checker
     - a tap update applied in each adaptation mode
   * - c_adapt_reinit_singular, c_adapt_reinit_frame
     - kd_adapt_mode_checker
     - a reinit taken from the cross-correlation test alone and from the frame report alone
   * - c_adapt_cog_step
     - kd_adapt_mode_checker
     - the COG word moves outside a reacquire
   * - c_adapt_leak_only
     - kd_adapt_tap_store_checker
     - an update in which a tap with a zero step still moves by its leak
   * - c_slip_applied, c_pilot_disagreement_held, c_pilot_disagreement_dropped
     - kd_cpr_slip_checker
     - a slip correction on two agreeing pilots, a disagreeing pilot held for confirmation,
       and a held disagreement dropped by the next pilot
   * - c_loop_at_positive_end, c_loop_at_negative_end
     - kd_foe_checker
     - a loop update with the increment beyond +/-800,000 NCO steps (0.30 rad per symbol,
       2.34 GHz at the full rate)
   * - c_coarse_load, c_reacquire_load
     - kd_foe_checker
     - the loop loaded from a coarse estimate while tracking, and loaded by a reacquire
   * - c_staging_write_refused, c_staging_write_in_flight, c_commit_while_pending
     - kd_ctrl_checker
     - a staging write refused under STAGING_LOCKED, a staging write accepted with the marker in
       flight, and a COMMIT while COMMIT_PENDING is high
   * - c_capture_lock_loss_start, c_capture_rearm_spent, c_capture_start_while_busy
     - kd_ctrl_capture_checker
     - a capture started by a loss of lock, a re-arm after the trigger was spent, and a start
       command during a capture

``make coverage`` has not been run since most of these points were added, so the merged hit
counts are not known. The points of kd_ingest, kd_mimo, kd_foe and kd_dgd were counted in the
data file of each unit's own test (``unit:<unit>:default`` built with coverage, as ``make
coverage`` builds it). Every point added there was hit, from once (``c_coarse_load``,
``c_reacquire_load``) to a few thousand times. The older ``c_run_end`` was not hit by the kd_dgd
unit test until its section of loads on every clock held the load high. Its pulses, a release
and a new pulse in one time step, left the load low in Verilator, so the section loaded once.
The test now hits ``c_run_end`` three times per run.

Still planned, and not yet written as cover points:

- the superframe start on every lane, and the commit marker launched before and after lock,
- every PSLVERR cause of the register map, including a capture-window read during a capture
  and a tap write while adaptation is enabled,
- each IRQ bit set, and a hardware set meeting a software clear,
- a reacquisition that completes.

C model
-------

The model is C99 with the standard library and libm only. The testbench uses one instance
behind the DPI functions of ``kd_model.h``. The reference receiver and the self-checks make
their own instances.

Transmitter
~~~~~~~~~~~

- Data symbols take 2 (QPSK) or 4 (16QAM) successive bits c0, c1, c2, c3 of a per-polarization
  PRBS31 (x^31 + x^28 + 1, output bit ``s[30] xor s[27]``), which advances on data symbols only.
  The seeds are ``1 + (seed x 2654435761 + 0xACE1) mod 0x7FFFFFFE`` for X and
  ``1 + (seed x 2246822519 + 0x5EED) mod 0x7FFFFFFE`` for Y.
- Bits map to the Gray levels of the interface specification, scaled to unit mean power over
  data symbols (1/sqrt(2) for QPSK, 1/sqrt(10) for 16QAM). Known symbols follow the
  superframe of the specification. In 16QAM they are the corner points, so c2 = c3 = 1.
- Transmitted symbol 0 is superframe symbol ``sf_phase`` (0 by default).
- The pulse is a root raised cosine with roll-off 0.1, truncated to +/-32 symbols and scaled to
  unit energy. It is built on a grid of 8 points per symbol.

Channel
~~~~~~~

On the grid, each block of the two polarizations goes through an overlap-save filter with
``H(f) = taper(f) exp(+j K D f^2) diag(exp(-j pi f tau), exp(+j pi f tau)) R0``, where D is the
CD, tau the DGD and R0 the initial SOP. R0 maps X to the Stokes point at polar angle theta and
azimuth phi. The taper is flat to 0.6 Rs and falls to zero at 1.0 Rs, outside the signal band
of 0.55 Rs, so the block length can follow the CD span. Each grid point is then multiplied by
the rotating SOP ``U(t) = cos(w t / 2) I - j sin(w t / 2) (s1 sigma1 + s2 sigma2 + s3 sigma3)``,
a rotation at rate w about the Stokes axis (1, 1, 1)/sqrt(3), and by the PDL, which attenuates Y
against X and keeps the total power. With no CD and no DGD the filter is skipped.

The key ``sop_axis`` moves the rotation axis into the frame of the transmitted polarizations,
which is the frame of the equalizer outputs once the taps invert R0. With ``sop_axis`` k of 1 to
3 the channel applies ``R0 V(t) R0^H`` in place of ``U(t)``, with V(t) the rotation about Sk, so
the outputs see V(t) itself whatever the initial SOP. S1 only turns the phases of X and Y
against each other, while S2 and S3 mix them over the whole turn. The default 0 keeps the fixed
axis above. Without DGD the frame change is exact.

At each sampling time t the field is interpolated from the grid with a six-point Lagrange
polynomial, rotated by the frequency offset, the Wiener phase noise (variance 2 pi dv dt between
samples) and the constant phase, and complex AWGN is added with a variance of
1 / (Es/N0 x 0.8) per polarization, which is N0 times the sample rate for unit symbol energy.
The lanes then get their skew (each lane reads the field at its own delayed time, with the same
noise draw), the I/Q imbalance (the Q lane carries ``g (Q cos p + I sin p)``), the gain that
brings signal and noise to ``adc_rms`` per lane, the DC offset, rounding and clipping to -128 to
+127.

Synthesizer
~~~~~~~~~~~

Sample times start at 0.3 of a sample and advance by
``Ts(n) = Ts0 (1 + f0 - w(n - 2) 2^-24)``, with Ts0 = 0.8 T and f0 = +20 ppm. The call for
clock n receives the word of clock n - 1 and uses it for clock n + 1. Every call makes exactly
S samples per lane. ``kd_model_tx_count`` is the number of symbols whose centre lies at or
before the last sample taken.

Static taps
~~~~~~~~~~~

``kd_model_static_tap`` returns the 15 T/2 taps that bring the MIMO output to the decision
grid. The derivation follows the chain:

- The AGC brings signal plus noise to a power of 4096 per real component, so a unit-power field
  arrives with a gain ``A = 64 / sqrt(0.5 + sigma^2)``, where sigma^2 is the noise per real
  component. kd_cdcomp and kd_timing have unity gain.
- A symbol of unit mean power must leave at the grid, which is ``512 sqrt(2)`` (QPSK) or
  ``256 sqrt(10)`` (16QAM) in magnitude per unit symbol.
- The matched filter is ``g((k - 7 - shift) / 2)`` for tap k. Its gain at the symbol instant is
  ``G = sum g^2`` over the 15 taps (about 1.95).
- The MIMO output is the product sum shifted right by ``mimo_shift``, so tap k is
  ``round(grid 2^mimo_shift g(...) / (A G))``.
- The MMSE design (``tap_design`` 1) solves the 15-tap least-squares fit of the pulse response
  at T/2 offsets over +/-40 symbols with the noise as a ridge term, then scales for unit gain at
  the symbol.

Both designs include the inverse of the static SOP and PDL. kd_mimo rounds the product sum with
a shift of 7, a fixed gain of 8, and the matched-filter centre tap then comes out at 530 (QPSK)
and 592 (16QAM). With a shift of 10 the same taps would need about 4240 and 4740, which does not
fit 12 bits, so the model saturates any tap outside 12 bits and warns once.

Theory and ideal receiver
~~~~~~~~~~~~~~~~~~~~~~~~~

``kd_model_theory_ber`` gives Q(sqrt(Es/N0)) for Gray QPSK and
``(3 Q(a) + 2 Q(3a) - Q(5a)) / 4`` with ``a = sqrt(Es/(5 N0))`` for Gray 16QAM.
``kd_model_esn0_for_ber`` inverts them by bisection. ``kd_model_ideal_ber`` runs the model's own
transmitter, sampler and noise with no other impairment and no quantization, and a matched
filter from the 5/4 samples at the known symbol instants. The signal and the pulse are both
limited to 0.55 Rs, so their product stays below the sample rate and the sampled sum equals the
integral. Decisions use the signs of the max-log LLRs, and only data symbols are counted.

Model accuracy
~~~~~~~~~~~~~~

``dv/model/theory_check.c`` and ``dv/model/model_check.c`` are standalone programs. The
figures below are from ``theory_check`` and ``model_check rtl/kd_seq_pkg.sv``.

.. list-table:: Ideal receiver against theory
   :header-rows: 1

   * - Mode
     - Target BER
     - Es/N0 (dB)
     - Measured BER
     - Loss (dB)
   * - QPSK
     - 1e-2
     - 7.333
     - 9.94e-3
     - -0.008
   * - QPSK
     - 1e-3
     - 9.800
     - 1.025e-3
     - 0.021
   * - 16QAM
     - 1e-2
     - 13.903
     - 1.005e-2
     - 0.008
   * - 16QAM
     - 1e-3
     - 16.543
     - 9.98e-4
     - -0.001

The rule is a loss within +/-0.1 dB. 2^17 symbols per polarization are run at 1e-2 and 2^19 at
1e-3.

.. list-table:: Model self-checks
   :header-rows: 1

   * - Check
     - Result
   * - Interpolation against the direct pulse sum
     - error 74.8 dB below the signal (RMS), 64.6 dB (worst sample)
   * - Synthesizer
     - a word of 336 leaves -0.027 ppm, a step of 1000 shows one call later as -59.6 ppm
   * - CD sign, +/-1600 ps/nm at P = 128
     - compensation with ``exp(-j K D f^2)`` on the sample grid leaves -65 dB
   * - Static taps, matched filter (shift 7)
     - centre tap 530, EVM -24.7 dB, set by the 15-tap truncation
   * - Static taps, MMSE (shift 7)
     - centre tap 454, EVM -40.3 dB
   * - Known-symbol tables
     - identical to ``kd_seq_pkg``

Note that the matched filter alone costs about 0.35 dB at the 16QAM 1e-2 point, which is why
ber_16qam uses the MMSE taps.

Same-algorithm receiver
~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/kd_model_rx.c`` runs the model's transmitter and channel into a receiver written from
the unit notes in double precision. Every rounding and floor of the notes, and every clamp that
only keeps a value inside its word, is left out. The algorithmic choices stay as the notes give
them: the overlap-save block and its
keep window, the determinant detector with its pairing, window, confidence test and bias, the
loop gains, the Kaiser resampler and cubic interpolator, the 15 T/2 taps with their indexing,
aligner, gradient block and step shifts, the fourth-power frequency estimator and its loop, the
8 + 8 angle phase search with its error clamp, the unwrap and pilot slip rules, and the kd_frame
detection, fine search, lock and quadrant rules. The receiver works word by word, at P = 128
unless ``--p`` names another build, with the TIMING reset values of that build (KP_SHIFT 6 and
KI_SHIFT 9 at P = 16, 6 and 8 otherwise), and keeps the loop delays of the design in words:

.. list-table::
   :header-rows: 1

   * - Loop
     - Delay in the model
   * - Timing, control word
     - the error of ADC word w sets the sample period of word w + 54
   * - Timing, fine phase
     - word w is interpolated with the phase formed from the errors up to word w - 3
   * - Frequency
     - the estimate of word w enters the increment of word w + 24, the coarse estimate the word
       14 clocks after the first confirmation
   * - Taps
     - the gradient of word w enters the taps of word w + 44, and the tap rate it moves enters
       the taps one word later

It departs from the design where the accuracy run does not need the feature:

- Ingest is an ideal gain of 64 / adc_rms on the ADC codes. There is no DC, I/Q or skew in the
  run, and ``--field`` takes the unquantized field instead, which gives the same BER.
- The CD in use is the channel CD, so the blind scan is not modelled. Singularity detection,
  LOS and the capture path are not modelled either.
- Timeouts and a loss of lock restart at TIMING with the centre spike, or with the static taps
  moved by one T/2 sample in manual mode, as the static bring-up does.
- CMA opens with the start measure of the kd_adapt note on the T/2 samples in double
  precision, without the dropped LSBs, and holds adaptation for the same 81 clocks.
- ``--cma-hold`` keeps the sequencer in CMA, with the frame search off, for that many clocks.
  The adaptive figure below needs it (see the limits at the end of this section).

``make accuracy`` builds ``accuracy_check`` and searches for the Es/N0 at which the receiver
gives DP-16QAM a BER of 1.0e-2 at 0 Hz. It runs 2^20 symbols per polarization on seed 1 at
each point, starting two superframes after the acquisition, and steps by the secant on the log
of the BER. It counts data symbols only, with hard decisions on the max-log signs.

.. list-table:: Accuracy baseline (``make accuracy``)
   :header-rows: 1

   * - Receiver
     - Es/N0 for 1.0e-2
     - Against theory (13.90 dB)
   * - Manual mode, static MMSE taps, adaptation off (the configuration of the accuracy tests)
     - 14.098 dB
     - +0.20 dB
   * - Sequencer, adaptation from the start spike of the kd_adapt note at the reset value of
       ADAPT (MU 4, 4, 2, 3, LEAK_SHIFT 15, COG_SHIFT 8) and ADAPT_RATE (RATE_SHIFT 13,
       RATE_LEAK 11), CMA held for 2,048 clocks (the configuration of accuracy_adapt)
     - 14.323 dB
     - +0.42 dB

Both figures are from seed 1, with FOE_LOOP at its reset value (KP_SHIFT 14, KI_SHIFT 14), on
the tree with the coarse offset from the training halves and the tap rate. The static search
ended at 14.098 dB with a BER of 1.0018e-2 and the adaptive one at 14.323 dB with 1.0012e-2.
These figures split the design's loss against theory. They are not the Es/N0 of a target: the
accuracy and tracking tests run at the Es/N0 where the model's ideal receiver gives 1.0e-2
(Accuracy and tracking under Open points and weaknesses). ``make loss`` runs at the static
figure (``LOSS_ESN0``). On earlier trees the static search ended at 14.110 dB and the adaptive
one at 14.324 dB with the tap rate and 14.341 dB with the first-order update
(``--rate-shift 0``), so the tap rate costs nothing on AWGN. Before the start measure the
adaptive search started CMA from the centre spike, which sat between symbols on seed 1, and ended at 14.390 dB with 9.99e-3. The design runs below that
name 14.39 dB are from that configuration. The figures further down that name 14.12 and 14.54 dB were taken with KI_SHIFT 12, the
reset value before the kd_foe note's walk measurement, where the searches gave 14.12 and
14.544 dB. At 14.544 dB and KI_SHIFT 12, seed 1 was the worst of the three we ran: seeds 2 and 3 read 0.932e-2 and
0.894e-2 at 14.544 dB, and +2.5 GHz reads 0.940e-2 (seed 1) and 0.879e-2 (seed 2). The hold
is the one departure from the design in that run, and it acts on the acquisition only.
Without it the receiver does not acquire at all (below).

Over seeds 1 to 10 at 14.12 dB the static receiver reads between
0.994e-2 and 1.137e-2, 1.029e-2 on average, and seed 8 is above 1.1e-2 with 8 pilot
corrections. The spread comes from the wander of the fine frequency loop (below). A figure
averaged over the ten seeds would be about 14.17 dB.

With KI_SHIFT 14 in the design and the model, seed 1 read (``build/top128/Vtb +test=<name>
+seed=1 +fo_ghz=<value> +esn0=<value>``, the P = 128 model of ``make test``):

.. list-table:: Accuracy tests at the reset FOE_LOOP, seed 1
   :header-rows: 1

   * - Test
     - Es/N0
     - Design BER, increment error
     - Target
     - Result
   * - accuracy, 0 Hz
     - 14.11 dB
     - 1.006e-2, +0.1e-3 rad
     - 1.1e-2
     - pass
   * - accuracy_adapt, 0 Hz
     - 14.39 dB
     - 1.030e-2, +2.3e-3 rad, acquired in 4,046 clocks after one reacquisition
     - 1.1e-2
     - pass
   * - accuracy_adapt, +2.5 GHz
     - 14.39 dB
     - 1.001e-2, -0.8e-3 rad, acquired in 4,175 clocks after one reacquisition
     - 1.1e-2
     - pass

The static test at +2.5 GHz ran in the suite at 14.11 dB then and is not in this table; at
14.12 dB with KI_SHIFT 14 it read 1.446e-2. The runs below are with KI_SHIFT 12.

The accuracy tests ran the design at that figure with the command of the top-level list
(``build/top128/Vtb +test=accuracy +seed=<n> +fo_ghz=<value>``, part of ``make test`` with
seed 1). The increment error is FOE_INC_MON against the channel at the end of the run. Figures
in brackets are from a later build, with the timing-loop turn rule and the kd_frame pilot check.

.. list-table:: Accuracy tests at 14.12 dB
   :header-rows: 1

   * - Test
     - Seed
     - Design BER, increment error
     - Model BER, increment error
     - Target
     - Result
   * - accuracy, 0 Hz
     - 1
     - 1.025e-2, +1.1e-3 rad (1.041e-2, +1.3e-3 rad)
     - 0.997e-2, +2.8e-3 rad
     - 1.1e-2
     - pass
   * - accuracy, 0 Hz
     - 2
     - 1.226e-2, +8.1e-3 rad (1.314e-2, +10.5e-3 rad)
     - 1.032e-2, +0.9e-3 rad
     - 1.1e-2
     - fail
   * - accuracy, 0 Hz
     - 3
     - 1.046e-2, -8.2e-3 rad
     - 1.008e-2, -5.6e-3 rad
     - 1.1e-2
     - pass
   * - accuracy, 0 Hz
     - 4
     - 1.008e-2, -1.8e-3 rad
     - 1.090e-2, +4.9e-3 rad
     - 1.1e-2
     - pass
   * - accuracy, 0 Hz
     - 5
     - 1.013e-2, -2.6e-3 rad
     - 1.017e-2, +4.8e-3 rad
     - 1.1e-2
     - pass
   * - accuracy, +2.5 GHz
     - 1
     - 1.463e-2, -4.6e-3 rad
     - 1.64e-2, -8.1e-3 rad
     - 1.1e-2
     - fail

Over the five seeds at 0 Hz the design averages 1.063e-2 and the model 1.029e-2, about 0.05 dB
apart (the BER falls by about 0.26 decade per dB here), and the medians are 1.025e-2 and
1.017e-2. That is the fixed-point loss as far as five seeds show it. Single runs scatter much
more than that, because the fine frequency loop wanders differently in each (below). The 0 Hz
test passes on the seed of the suite, and failed on seed 2, where the design ended 8.1e-3 rad
per symbol off. At +2.5 GHz the double model fails as well, so that failure is not a fixed-point
loss. Every run counted saturation events before lock (9 to 23 in FOE and 16 to 19 in CPR at
0 Hz, MIMO 7, FOE 5 and CPR 5 at +2.5 GHz) and none during the measurement. A P = 128 run takes
about 12,600 clocks, which was 11 to 21 minutes on the shared machine.

The accuracy_adapt tests ran with the command of the top-level list
(``build/top128/Vtb +test=accuracy_adapt +seed=1 +fo_ghz=<value>``) on seed 1. The model column
is ``accuracy_check --esn0 14.544 --cma-hold 2048 [--fo-ghz 2.5]``.

.. list-table:: Adaptive accuracy tests at 14.54 dB
   :header-rows: 1

   * - Test
     - Seed
     - Design BER, increment error
     - Model BER, increment error
     - Target
     - Result
   * - accuracy_adapt, 0 Hz
     - 1
     - 1.080e-2, -5.1e-3 rad
     - 1.003e-2, -7.9e-3 rad
     - 1.1e-2
     - pass
   * - accuracy_adapt, +2.5 GHz
     - 1
     - 0.916e-2, +3.7e-3 rad
     - 0.940e-2, -4.6e-3 rad
     - 1.1e-2
     - pass

The design acquired where the model needs its hold, but only by retrying. At 0 Hz the CMA
state lasted 18 and then 51 clocks, FOE reached its bound both times, each timeout forced the
CD scan, and the third try (CMA 129 clocks) gave DD with lock 4,046 clocks after the launch.
At +2.5 GHz one timeout came first and DD with lock came at 2,381 clocks. The counts therefore
ran on the scan's CD, not on the channel CD that the model uses, and the tests do not print
CD_IN_USE. Both rows were centred on tap 7 at the start and end of the count, every SAT counter
read 0, and SLIPS rose by 4 (0 Hz) and 1 (+2.5 GHz) during the count. At 0 Hz the design
reads 0.032 decade above the model, about 0.12 dB at the slope of 0.26 decade per dB. Its
errors are highest (380 to 456 per window against 250 to 330 elsewhere) in windows 28 to 38,
where the increment was 0.9e-2 to 1.14e-2 rad per symbol off, which is the walk of the fine
frequency loop described below. At +2.5 GHz the increment stayed within 6.1e-3 rad per symbol
and the design reads below the model.

To tell where errors sit, both accuracy tests print an error profile: the bit errors of each
polarization, the known-symbol errors and the increment error at the end of every window of
8,192 symbols per polarization, and SLIPS over the count. ``accuracy_check --profile 64``
prints the same windows for the double model, by transmitted symbol, and on the same seed the
model sends the same bits with the same noise draws.

Seed 2 at 0 Hz has no weak polarization (X 51,307 and Y 51,829 errors) and no early excess.
Its increment error climbs from +0.8e-3 to +1.0e-2 rad per symbol over the first 19 windows
and then stays between +0.82e-2 and +1.33e-2 to the end of the count. The errors follow it,
about 300 per window and polarization while it is below 4e-3 and about 400 once it sits at
1e-2, and the known-symbol errors rise with them. On top of that come 13 slip corrections,
each a single window of 550 to 693 errors, against none in the first 19 windows. The double
model on the same seed shows the same mechanism on a smaller scale: its increment walks up
to 0.97e-2 rad per symbol and comes back below 3e-3 within 20 windows, its error rate rises by
10 to 25 % while the increment is above 6e-3, and its three slip corrections fall at the peak.
So the extra errors come from the fine frequency loop (see the limits below). That the design
stays near 1e-2 rad per symbol for the rest of the count, where the model returns, is handed
to the kd_foe designer. In the double model FOE_LOOP.KI_SHIFT 13 or 14 holds the walk within
about 2.5e-3 rad per symbol and gives 0.994e-2 to 1.007e-2 on seeds 1 and 2.

These limits of the algorithms show in the double model, so they are not fixed-point effects.
The design shows the wander and the +2.5 GHz loss in the runs above, and the bit-exact
kd_adapt model shows the leakage:

- The sequencer leaves CMA on kd_frame's first detection, about 90 clocks after CMA starts, and
  CMA keeps running through FOE until the first confirmation one superframe later. On seed 1
  the timing loop settles at the root that puts the symbol instant on an odd T/2 sample, so the
  centre spike sees the half-symbol point (an SINR near -1 dB), and CMA at MU_CMA 4 needs about
  1,700 clocks to move the response there. The first confirmation then finds a normalized
  differential correlation of about 0.37 against the 1/2 it needs, FOE times out, and the
  reacquisition reloads the centre spike. At the reset value of ADAPT the receiver went round
  this until the run gave up, without acquiring, on seeds 1, 2 and 3 at 14.43 dB (20
  reacquisitions) and at 30 dB (9 in a shorter run). With CMA held for 2,048 clocks it
  acquires at clock 2,947 with no reacquisition.
- After that start the DD loop keeps moving the response towards the symbol instant, so the
  tap energy centre drifts from -0.18 to -0.46 tap over the count, and the COG steer integrates
  to its clamp (a quarter T/2 sample) without settling. With the steer off the centre drifts
  further (-0.64 tap) and the BER moves by less than its seed-to-seed spread (0.913e-2,
  0.943e-2 and 0.932e-2 on seeds 1 to 3 at 14.544 dB, against 1.003e-2, 0.932e-2 and
  0.894e-2 with it).
- The fine frequency loop random-walks in 16QAM at this Es/N0. The fourth-power estimate over 32
  symbols is close to noise, and at KI_SHIFT 12 the increment wanders by 2e-3 to 8e-3 rad per
  symbol and differs from seed to seed. On seed 1 at 0 Hz the double model reads 0.996e-2 at
  14.12 dB with the increment held at the coarse estimate and 0.997e-2 with tracking, but 8e-3
  rad per symbol turns the 33-symbol window by 0.26 rad end to end, which costs BER (seed 2 of
  the design above). In QPSK at 30 dB and +2.5 GHz the same loop stays within about 1e-4 rad
  per symbol of the offset, which suggests that the 1.7e-3 rad per symbol that foe_offset
  allows for is a fixed-point effect.
- At +2.5 GHz the static receiver loses about 0.5 dB. At 14.12 dB it reads a BER of 1.37e-2
  with the increment held at the coarse estimate (7.8e-4 rad per symbol off), so the loss comes
  from the front end and the static MMSE taps, which are real and designed at 0 Hz and do not
  follow a spectrum shifted towards the resampler's transition band. We have not separated the
  two. With tracking on, the wander adds to it (1.64e-2 with 20 pilot corrections on seed 1,
  1.38e-2 on seed 2). The adaptive receiver does not show the loss (0.940e-2 at +2.5 GHz against
  1.003e-2 at 0 Hz on seed 1, 14.544 dB).

Coarse load and the SOP draw
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The same-algorithm receiver prints its coarse load with ``--trace`` (the ``frame: first
confirmation`` line, in NCO steps). We ran it at the channel of accuracy_adapt at -2.5 GHz
(``accuracy_check --fo-ghz -2.5 --esn0 14.34 --symbols 32768 --trace``), where the true
increment is -853,333 steps and the kd_foe bound of 0.006 rad per symbol is 16,000 steps.

- Over seeds 1 to 20 with the default SOP every load lay within 5,000 steps of the offset
  (seed 2 at 3,225).
- On seed 2 over an SOP grid of 15 degrees in theta and 30 degrees in phi, the last load of 33
  of the 156 draws lay more than 16,000 steps off, every one of them at a theta of 45 to 120
  degrees. The largest load error was 65,064 steps (2.4e-2 rad per symbol) at theta 90 and phi
  120, a first confirmation that failed and was followed by a load 15,525 steps off. Seven
  draws at theta 90 gave no confirmation within the run.
- At theta 75 and phi 120 seeds 1 to 5 loaded 21,279, 42,753, 16,183, 15,798 and 31,506 steps
  off. This is the draw of top128:acq_foe_load.

The design does not follow the receiver on that draw. top128:acq_foe_load (seed 2) saw one load,
4.3e-4 rad per symbol (about 1,150 steps) off the offset, well inside the bound, and the same
test on the P = 16 build read 9.1e-4 off. The bad load of the older tree has therefore not been
reproduced at the top level, and the draws on which the design loads far off remain unknown.

Loss split at the static accuracy figure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/bitexact_ber.c`` runs the chained bit-exact models of the seven path units (the
ones the bit-exact chain check compares with the design) from the model's transmitter and
channel, with the static MMSE taps, the register settings of the static tests and the design's
``clkctl_word`` closing the loop through the synthesizer. kd_frame has no bit-exact model, so the
position stamp and the initial quadrant pulse come from the transmitted stream. It counts data
bits from the LLR signs with zero LLRs as half an error, as the testbench does, over the given
number of data symbols (the testbench counts known symbols into its number), and prints the
MER of the CPR output and the spread of the fine phase and of the control word. A P = 128 count
of 2^20 symbols per polarization takes about ten seconds. ``make loss`` runs it and the
same-algorithm receiver at the static figure of ``make accuracy`` (``LOSS_ESN0``, 14.098 dB) on seed 1, at
P = 128 and at P = 16. On the present tree it read 1.0025e-2 for the same algorithm and 1.0208e-2 for
the bit-exact path at P = 128, and 1.0431e-2 and 1.0687e-2 at P = 16. The study below was run at
the earlier figure of 14.11 dB.

The diagnostic options of ``accuracy_check`` take one step out at a time: ``--known-phase`` counts
the equalizer output itself, which with static taps that invert the channel and no offset is
what an ideal phase recovery would give, ``--field`` leaves out the ADC, ``--round-taps`` loads
the taps as 12-bit integers, ``--timing`` sets the loop gains and ``--ted-trim`` (also in
``bitexact_ber``, through the COG input) moves the timing lock point. ``--coarse-error`` moves
the coarse frequency load by a fixed error, and ``--linewidth`` and ``--sop-rate`` add phase
noise and SOP rotation from the first word on. The runs below are at
14.11 dB without frequency tracking, as ber_16qam runs. At P = 128 they are means over seeds 1
to 5 (1 to 3 where marked) over 2^20 symbols per polarization, and at P = 16 over 2^17.

.. list-table:: BER at 14.11 dB, P = 128
   :header-rows: 1

   * - Receiver
     - BER
     - Step
   * - theory
     - 0.870e-2
     -
   * - ideal receiver (``kd_model_ideal_ber``)
     - 0.870e-2
     -
   * - same algorithm, known phase (seeds 1 to 3)
     - 0.917e-2
     - +5.5 % (about 0.09 dB): 15-tap static MMSE taps, resampler, interpolator, timing jitter
       and ADC. The ADC is 0.35 % of it (``--field``), tap rounding nothing measurable
   * - same algorithm, phase search
     - 0.995e-2
     - +8.5 % (0.14 dB): the two-stage search with its 33-symbol window, and the NCO ramp of the
       held coarse estimate (2e-3 rad per symbol)
   * - same algorithm, frequency tracking on (``make accuracy`` configuration)
     - 0.999e-2
     - +0.35 %
   * - bit-exact data path
     - 1.009e-2
     - +1.4 % (0.02 dB) over the same algorithm
   * - bit-exact data path, frequency tracking on
     - 1.013e-2
     - seed 2 reads 1.042e-2, where the fine loop walks

The design agrees with the bit-exact path once the count leaves out the superframe that carries
the lock. In the same CI run and with the same stimulus and settings, ``top128:accuracy:fo_ghz=0``
read 1.006e-2 and ``top128:timing_low_snr:qam`` 1.114e-2. Both locked at clock 4,072 on the
second tap position. The accuracy test's register reads moved its alignment to the next
superframe start, while timing_low_snr aligned on the start one clock after lock and counted
8,788 more data-bit errors and 569 more known-bit errors. That fits one polarization turned by
half a turn over its 256 training symbols (512 known-bit errors) and some 4,400 symbols after
them (about 34 clocks), which is about how long kd_frame's initial quadrant, measured on the
first training after lock, takes to reach the output. The run was not repeated with a trace.
The static BER tests therefore count from two superframes after lock, as the same-algorithm
receiver does.

Half counting of erasures is fair to the design. The bit-exact path leaves 0.99e-3 of the bits
as zero LLRs at 4 steps per nat, and in the double model the bits in the same zero region are
decided wrongly 47 to 49 % of the time, so counting them as half an error adds about 0.2 % of the
BER. Putting the true carrier phase on a point of the fine search grid (``--phase 0.01227``)
moved neither receiver beyond its seed-to-seed spread, so the 0.7 degree offset of the grid
from a zero phase costs nothing measurable. A loop twice as narrow (TIMING 7, 10) moved the
bit-exact path by -0.2 %, so timing jitter at P = 128 is negligible (control word spread 37
LSB). A lock-point trim of +/-1,500 raised the bit-exact BER by 2 to 3 % and +/-3,000 by 9 to 12
%, so the P = 128 lock point is the best one.

.. list-table:: BER at 14.11 dB, P = 16, by timing root
   :header-rows: 1

   * - Receiver
     - Root of tap shift 0
     - Root of tap shift 1
   * - same algorithm, known phase
     - 1.013e-2 (seeds 1, 2)
     - 0.991e-2 (seed 3)
   * - same algorithm, phase search
     - 1.103e-2 (seeds 1, 2, 5 to 8)
     - 1.056e-2 (seeds 3, 4)
   * - bit-exact data path
     - 1.167e-2 (seeds 1, 3, 4, 6 to 8)
     - 1.068e-2 (seeds 2, 5)
   * - design, top16 ber_16qam with ``+chain``, no mismatch
     - 1.152e-2 (seeds 1, 4 to 8)
     - 1.075e-2 (seeds 2, 3)
   * - control word spread (bit-exact)
     - 355 to 381 LSB
     - 147 LSB

At P = 16 the six-pair detector makes the same-algorithm receiver read 1.09e-2 on average over
seeds 1 to 8 at 14.11 dB, 10 % above P = 128. At the root of tap shift 0 its control word spreads
about 2.5 times as far as at the other root, and the bit-exact path adds a further 6 % there
against 1 % at the other root. That root's lock point is also off the best sampling phase: a trim
of +4,000 (0.061 of a T/2 sample) takes seed 1 from 1.176e-2 to 1.112e-2, and TIMING 8, 12 takes
it to 1.146e-2. At the other root the trim goes the other way (seed 2 reads 1.034e-2 at -2,000
against 1.070e-2). The P = 16 figures say nothing about the shipped build, but they are why
top16 ber_16qam read above 1.1e-2 at 14.11 dB on every seed that locked on the root of tap
shift 0 and below it at the other root. One count of 2^17 symbols per polarization holds 1,016,064 data bits, so the binomial 95 %
interval of a 1.1e-2 estimate is +/-2.0e-4 (+/-1.9 %). Within one root the runs above spread by
about that much, so the root, not the count, decides the outcome.

At 13.90 dB, where theory gives 1.0e-2, the same-algorithm receiver reads 1.145e-2 and the
bit-exact path 1.158e-2 with tracking (P = 128, seed 1). The miss of the accuracy target
therefore lies in the algorithm, and the fixed-point path adds about 1 % to it.

Loss split of tracking
~~~~~~~~~~~~~~~~~~~~~~

``make loss_tracking`` takes the tracking impairments one at a time at the static figure of
``make accuracy`` (``LOSS_ESN0``) over 2^20 symbols per polarization, with the rotation at the worst orientation. The table
below was run at the earlier figure of 14.11 dB. The same-algorithm
receiver runs in the ``make accuracy`` adaptive configuration (acquisition from reset, CMA held
for 2,048 clocks) with the SOP at theta 45, phi 180 degrees, on seeds 1 to 5. That SOP puts X
on the great circle normal to the (1,1,1) axis, so the fixed axis lies in the S2-S3 plane of the
outputs and the receiver needs no new option. The design runs tracking:worst on seed 1 with
``+sop_rate=0`` for the linewidth alone, ``+linewidth=0`` for the rotation alone and both
for neither.

.. list-table:: Tracking loss at 14.11 dB, worst orientation, P = 128
   :header-rows: 1

   * - Impairment
     - Same algorithm, mean of seeds 1 to 5
     - Same algorithm, seed 1
     - Design, seed 1
     - Design with the tap rate, seed 1
   * - none
     - 1.178e-2 (1.164e-2 to 1.194e-2)
     - 1.174e-2
     - 1.142e-2
     - 1.139e-2
   * - 500 kHz linewidth
     - 1.189e-2 (1.180e-2 to 1.203e-2)
     - 1.203e-2
     - 1.162e-2
     - 1.158e-2
   * - 500 krad/s rotation
     - 1.529e-2 (1.504e-2 to 1.560e-2)
     - 1.534e-2
     - 1.510e-2
     - 1.183e-2
   * - both
     - 1.567e-2 (1.534e-2 to 1.597e-2)
     - 1.534e-2
     - 1.529e-2
     - 1.196e-2

The first three columns are from the first-order update. The last column is the design with the
reset ADAPT_RATE, from the design runs of ``make loss_tracking`` on a P = 128 model of the present
RTL, the row for both from the CI command's run. The receiver columns were not rerun with the
tap rate (Tracking and the SOP draw gives its figures with it).

With the first-order update the linewidth costs 1 to 2 % of the BER in both receivers. The
rotation costs about 30 %, and the two add to within the seed spread, so the miss at the worst
orientation came from following the SOP and not from the phase noise. With the tap rate the
rotation costs about 4 % in the design. The design reads at or below the same algorithm in
every case it was run in. It starts DD from static taps, while the receiver acquires from reset. The
same-algorithm figure of seed 1 with both impairments reads 1.534e-2 here, against 1.615e-2 in
the table below. The cause of that difference has not been looked into. The design part takes
four P = 128 runs of about 80 s of CPU time each. The target fails while a design run outside
KNOWN_FAIL misses 1.3e-2, and no design run misses it with the tap rate.

Tracking and the SOP draw
~~~~~~~~~~~~~~~~~~~~~~~~~

The channel turns the SOP about the Stokes axis (1,1,1)/sqrt(3) after the random initial SOP of
the seed, so the equalizer sees a rotation about that axis turned back by the initial SOP. The
part of the axis along S1 only turns the two outputs in phase against each other, which the
phase search follows at no cost. The rest mixes the outputs, and the tap update must follow it.
The table gives that mixing part as the length of the axis component off S1, with the axis taken
in the frame of the outputs. The orientation 45, 180 puts the whole rotation into the mixing
part, which is the worst case.

With the first-order update, top128:tracking missed its 1.3e-2 on seeds 3 and 4 of ``make
seeds`` and passed on seeds 1, 2 and 5, with no uncorrected slip in any run. On seed 3
(``+trace``) the errors were spread evenly, with no burst, and with ``+sop_rate=0`` seeds 3 and 1
read 1.158e-2 and 1.162e-2, so the spread between seeds came from the rotation. At 500 krad/s the
Jones matrix turns by about 6.5e-4 rad per clock, and a first-order loop with a 128-clock time
constant behind the 44-clock delay lags it by about 0.1 rad. A larger step cannot close that lag,
because the DD loop already sits at ``k D`` = 0.69. The update now carries a tap rate (kd_adapt
note), which leaves no steady lag on a rotation at constant rate.

The same-algorithm receiver was run with ``accuracy_check --esn0 14.11 --cma-hold 2048
--linewidth 500e3 --sop-rate 5e5 --sop THETA,PHI --seed N``, with ``--rate-shift 0`` for the
first-order update and the reset ADAPT_RATE (RATE_SHIFT 13, RATE_LEAK 11) otherwise. It acquires
from reset under the rotation rather than from static taps.

.. list-table:: Tracking at 14.11 dB, P = 128, 2^20 symbols per polarization (target 1.3e-2)
   :header-rows: 1

   * - Seed
     - SOP theta, phi (degrees)
     - Mixing part
     - Design, first order (``make seeds``)
     - Design, tap rate
     - Same algorithm, first order
     - Same algorithm, tap rate
   * - 1
     - 137.7, 239.2
     - 0.28
     - 1.179e-2
     - 1.169e-2
     - 1.229e-2
     - 1.204e-2
   * - 2
     - 25.9, 60.2
     - 0.50
     - 1.262e-2
     - 1.218e-2
     - 1.287e-2
     - 1.212e-2
   * - 5
     - 58.6, 8.6
     - 0.51
     - 1.231e-2
     - 1.178e-2
     - 1.274e-2
     - 1.193e-2
   * - 3
     - 82.6, 185.1
     - 0.84
     - 1.404e-2
     - 1.197e-2
     - 1.406e-2
     - 1.185e-2
   * - 4
     - 91.3, 350.3
     - 0.89
     - 1.434e-2
     - 1.200e-2
     - 1.462e-2
     - 1.196e-2
   * - 1 to 5
     - 45, 180
     - 1.00
     - not run
     - not run
     - 1.534e-2 to 1.597e-2
     - 1.176e-2 to 1.251e-2

The design runs with the tap rate are ``build/top128/Vtb +test=tracking +seed=N`` on the reset
ADAPT_RATE, with no uncorrected slip and no lock loss in any of them. The top-level test does
not set the orientation, so the worst orientation has no design figure yet.

At the worst orientation the tap rate reads 1.192e-2, 1.251e-2, 1.176e-2, 1.216e-2 and
1.200e-2 on seeds 1 to 5. Seed 1 splits the cost as follows:

.. list-table:: Worst orientation, seed 1, 14.11 dB
   :header-rows: 1

   * - Channel
     - First order
     - Tap rate
   * - rotation and linewidth
     - 1.534e-2
     - 1.192e-2
   * - rotation alone
     - 1.534e-2
     - 1.164e-2
   * - linewidth alone
     - 1.203e-2
     - 1.187e-2
   * - neither
     - 1.174e-2
     - 1.164e-2

The rotation costs nothing once the rate carries it, and the linewidth is left to the phase
search as before.

Choice of the gains
^^^^^^^^^^^^^^^^^^^

Our first setting leaked the rate with LEAK_SHIFT (2^-15) at RATE_SHIFT 12. It read 1.132e-2 at
the worst orientation, but under DD the taps kept moving: top16 adapt_dgd saw 3.2 % to 6.8 %
change per 1,024 clocks against its 2 % settling limit and failed. The same-algorithm receiver
shows it on that test's channel (``accuracy_check --p 16 --esn0 30 --dgd-t 1.475 --sop
147.5,39.3 --foe-hold --tap-change 1024``, the mean of the last eight spans). The common phase of
each output row is not held by the signal, because the phase search takes it up, and the rate
lets it drift at a steady speed. With frequency tracking on, the rate and the frequency loop
also share the frequency offset in any split, which made the change about 40 %. A leak of the
rate of its own, RATE_LEAK, pulls that drift back.

.. list-table:: Rate gains against tracking and tap motion (same-algorithm receiver)
   :header-rows: 1

   * - RATE_SHIFT, RATE_LEAK
     - Worst orientation, seed 1
     - Worst orientation, worst of seeds 1 to 5
     - Tap change per 1,024 clocks, adapt_dgd channel
   * - 0 (first order)
     - 1.534e-2
     - 1.597e-2
     - 1.08 %
   * - 12, 15
     - 1.132e-2
     - 1.173e-2
     - 6.59 %
   * - 12, 10
     - 1.189e-2
     - 1.254e-2
     - 1.53 %
   * - 12, 11
     - 1.156e-2
     - 1.217e-2
     - 2.52 %
   * - 13, 11 (reset)
     - 1.192e-2
     - 1.251e-2
     - 1.49 %
   * - 13, 12
     - 1.166e-2
     - 1.239e-2
     - 1.73 %

With RATE_LEAK 11, RATE_SHIFT 9 is unstable (1.906e-2 with 13 slip corrections), and 10, 11,
12, 14 and 15 read 1.235e-2, 1.170e-2, 1.156e-2, 1.270e-2 and 1.359e-2 at the worst
orientation on seed 1. The reset pair keeps the tap motion on the adapt_dgd channel near the
first-order figure and leaves a margin of about 4 % on the worst seed. That margin is small.
In the design, top16 adapt_dgd passes with the reset pair, but its taps under DD still changed
by 2.2 % to 8.0 % per 1,024 clocks and settled below the 2 % limit only on the 14th of its 16
spans (1.69 %). At P = 128 (``build/top128/Vtb +test=adapt_dgd +seed=1``) it settled on the
11th span (1.91 %). Its margin is thin at both sizes.

At 14.34 dB with the rate the receiver reads 9.91e-3 at 0 Hz, 9.90e-3 at +2.5 GHz and 9.80e-3 at
-2.5 GHz, against 1.001e-2, 1.002e-2 and 9.89e-3 with the first-order update. QPSK at 10 dB
under the worst rotation reads 1.11e-3 with the rate and 1.21e-3 without.

The same-algorithm figures above were all taken on the present receiver. Earlier runs of the
same commands read 1.615e-2 at the worst orientation and 2.249e-2 on seed 5 (a coarse load 1.31e-2
rad per symbol off), and the difference has not been traced. One earlier run without rotation
(the SOP and noise of seed 3) loaded the coarse offset 1.80e-2 rad per symbol off, lost its Y
output and read 0.248 with 4,422 slip corrections. Its Y output has not been traced either.

Coverage
--------

``make coverage`` builds the unit testbenches and the P = 16 top-level model with
``--coverage-line --coverage-user``, runs the unit tests and the P = 16 top-level list, and
merges the data files with ``verilator_coverage``. ``dv/coverage.py`` counts the lines and
branches of ``rtl/`` in the merged file and the cover points in the data files, and fails below
90 % of lines or branches or on any cover point that was never hit. Lines may be left out only
through ``dv/coverage_exclusions.txt``, one range per line with its reason. It holds none today.

A point that no run reaches is listed in the README known issues and is never removed.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults as old text, new text and the test that must
catch each one. ``dv/mutants/draw.sh`` draws the lines with ``shuf`` from a fixed random source
(``dv/mutants/random_source``), over lines where an operator of the fixed list in
``dv/mutants/operator.py`` applies, and takes a count of control lines and a count of data lines.
An optional third argument limits a draw to the files of one unit. Rows are committed before they
are run, later draws only add rows, and a row leaves only when it does not build or its line is
gone. The table holds 55 rows, 28 of them in control logic and 27 in data logic.

``make mutants`` runs ``dv/mutants/run.sh`` on every enabled row, and ``dv/mutants/run.sh ID ...``
runs the rows named. Each row is applied to its own copy of the tree, where the named test is
built and run. A failing test is a kill, and so is the testbench's cycle watchdog. A build error,
a passing test or a wall-clock time-out is not.

Before anything is built, the script checks that every row of the table, enabled or not, still
finds its old text on its own line, and it fails the run on any row that does not. A restructure
that moves code therefore shows up as a failure of ``make mutants`` and never as a row that
quietly tests nothing. ``dv/mutants/run.sh --lines`` runs this check alone, in about a second.

A row whose test is ``eqy:<file>`` is an equivalence. The mutated file is kept as
``<file>_mutant.sv`` and the original goes back in place, and eqy proves the gate (the mutant)
against the gold (the original). An undecided or failed partition makes the row fail.

Rows that moved or left
~~~~~~~~~~~~~~~~~~~~~~~

The unit restructures moved several rows. A row follows its statement when the statement itself
survives, keeps its id and fault, and takes the statement's current file, line and text.

- Row 2 left the table because its register in the CD coefficient generator was removed.
- Row 15 (the reset value of the capture read valid flop) survived ``kd_ctrl:default`` once the
  APB decode of kd_ctrl was reset and the first access after reset took a wait state, because
  the read valid of that clock no longer reaches PREADY. ``kd_ctrl_capture_checker`` now asserts
  that capture read data is valid exactly one clock after a read that the capture did not block
  and never in the first clock after reset, and the row is killed by that assertion in the same
  test (``dv/mutants/run.sh 15``).
- Row 8 left the table when the pilot slip correction of kd_cpr was rewritten. Its line
  (``if (block < NBLOCK - 1 && cfg_stage[15].enable) begin``) no longer exists anywhere in the
  RTL.
- Row 10 stayed. The same kd_cpr change only respaced its line, so the row holds the line's
  current text (``kd_cpr.sv`` line 384) and the same fault.
- Row 17 left the table when the kd_demap metric was rewritten. The level metric is now formed
  after scaling in ``kd_demap_symbol``, and the line it mutated (``: DIST_W'(INNER_EDGE) - size;``)
  is gone. Row 45 was drawn on kd_demap in its place.
- Row 18 moved three lines down in ``kd_frame.sv``, to line 460.
- Row 22 moved with the keep window into ``kd_cdcomp_keep.sv``.
- Row 23 moved into ``kd_frame_fine_lane.sv``, where the product has lost its lane index.
- Row 24 moved into ``kd_cdcomp_bank.sv``. The bin's ``write_here`` term became the
  ``coef_bank_write`` port of the bank, so the row mutates
  ``if (coef_bank_write && coef_bank_write_bank) begin``.
- Rows 25 and 30 moved into ``kd_frame_fine_metric.sv``, on the accumulated sum and its
  magnitude, which now have one metric per instance.
- Row 19 stayed in ``kd_frame_fine.sv`` and moved up with the decision when the terms and
  lane trees of the fine search left that file for ``kd_frame_fine_candidate.sv``.

Shares of the units built last
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units that had no rows got shares by line count, four rows each plus one for every full
500 lines past the first 500. The line counts are those of each unit's files at the draw.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Rows
     - Control and data
   * - kd_ingest
     - 1,226
     - 46 to 50
     - 2 and 3
   * - kd_mimo
     - 403
     - 31 to 34
     - 2 and 2
   * - kd_adapt
     - 1,759
     - 35 to 40
     - 3 and 3
   * - kd_foe
     - 899
     - 51 to 54
     - 2 and 2
   * - kd_dgd
     - 910
     - 55 to 58
     - 2 and 2
   * - sequencer (kd_ctrl_seq, kd_ctrl_converge)
     - 490
     - 41 to 44
     - 4 and 0

Equivalent and waived rows
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each proof below runs at P = 16 with abc pdr on every partition. Submodules that the mutant does
not touch are black boxes in both designs. For each one we also checked by hand that the
same setup fails on a nearby fault that is not equivalent, so a pass is not an artefact of the
cut.

- Row 32 (``kd_mimo.sv``, reset value of ``clean_tail_s6``) is proved with
  ``dv/mutants/equiv/kd_mimo_sideband.eqy``. The register reaches only the sideband, so the
  symbol slices are cut to free values and the data and saturation outputs are dropped in both
  designs. The tail flag and the sideband stages are left unmatched, so their partitions keep
  the reset of every stage. Matched, the register would be compared with a free input and the
  proof would fail, because the two copies differ only in a reset value. The same setup fails
  when the flag is loaded with 1 instead of the previous clean bit, and when the reset value of
  ``input_clean_q`` is changed (with that register also unmatched).
- Row 49 (``kd_ingest_iq.sv``, ``<`` to ``<=`` in the Q-gain clamp) survived the kd_ingest unit
  test and is proved with ``dv/mutants/equiv/kd_ingest_iq_clamp.eqy``. At the bound both forms
  select the bound. The setup fails when the compare is turned to ``>``.
- Row 53 (``kd_foe_rotate.sv``, ``>`` to ``>=`` in the rounding saturation) survived the kd_foe
  unit test and is proved with ``dv/mutants/equiv/kd_foe_rotate_saturate.eqy``. At the largest
  sample both branches return it, and the saturation flag has its own compare on the line
  above. The setup fails when that flag's compare is changed the same way.
- Row 54 (``kd_foe.sv``, ``>`` to ``>=`` in the increment clamp) survived the kd_foe unit test
  and is proved with ``dv/mutants/equiv/kd_foe_increment_clamp.eqy``. At the largest increment
  the clamp and the plain assignment load the same value. The setup fails when the clamp starts
  one step lower.
- Row 19 is waived. It differs only when the squared correlation equals the squared energy term
  exactly, which no stimulus produces. It is not proved equivalent.
- Row 42 (``kd_ctrl_converge.sv``, ``mean_valid_q`` set instead of cleared while the test is
  stopped) survived the kd_ctrl unit test and is waived. The fault only lets the first window
  after a restart be judged. The mean is still zero in that window, so the spread sum equals the
  power sum, and the test passes only when 32 times the spread is below 9 or 16 times the power,
  which it then never is. An eqy run with the window registers unmatched did not finish in eight
  minutes, so the row is not proved. It is the second of the two waivers allowed.

Row results
~~~~~~~~~~~

Every row except 19 was run through ``dv/mutants/run.sh`` with its id against the current tree,
which is the script behind ``make mutants``.

.. list-table::
   :header-rows: 1
   :widths: 24 16 30 30

   * - Rows
     - Unit
     - Test
     - Result
   * - 1, 3, 5, 7, 9, 11, 13, 14, 15, 41, 43, 44
     - kd_ctrl
     - ``unit:kd_ctrl:default``
     - 12 killed
   * - 42
     - kd_ctrl (sequencer)
     - ``unit:kd_ctrl:default``
     - survived, waived
   * - 4, 6, 10, 12
     - kd_cpr
     - ``unit:kd_cpr:search``
     - 4 killed
   * - 16, 20
     - kd_timing
     - ``unit:kd_timing:all``
     - 2 killed
   * - 18, 23, 25, 30
     - kd_frame
     - ``unit:kd_frame:default``
     - 4 killed
   * - 19
     - kd_frame
     - ``unit:kd_frame:default``
     - waived, not run
   * - 21, 22, 24, 26 to 29
     - kd_cdcomp
     - ``unit:kd_cdcomp:default``
     - 7 killed
   * - 31, 33, 34
     - kd_mimo
     - ``unit:kd_mimo:default``
     - 3 killed
   * - 32
     - kd_mimo
     - ``kd_mimo_sideband.eqy``
     - proved equivalent
   * - 35 to 40
     - kd_adapt
     - ``unit:kd_adapt:default``
     - 6 killed
   * - 45
     - kd_demap
     - ``unit:kd_demap:default``
     - killed
   * - 46, 47, 48, 50
     - kd_ingest
     - ``unit:kd_ingest:default``
     - 4 killed
   * - 49
     - kd_ingest
     - ``kd_ingest_iq_clamp.eqy``
     - survived the unit test, proved equivalent
   * - 51, 52
     - kd_foe
     - ``unit:kd_foe:default``
     - 2 killed
   * - 53, 54
     - kd_foe
     - ``kd_foe_rotate_saturate.eqy``, ``kd_foe_increment_clamp.eqy``
     - survived the unit test, proved equivalent
   * - 55 to 58
     - kd_dgd
     - ``unit:kd_dgd:default``
     - 4 killed

Of the 54 rows run, 49 were killed and 4 are proved equivalent. Row 42 survives under a waiver.
Row 36 first survived the kd_adapt unit test, because its early window result is refused while
ADAPT_ENABLE is clear. It is now killed by an assertion of the singularity checker, which allows
a window result only after a whole window of measured words since the last restart. Rows 54 and 56 each reported a build failure once, when two runs of the same row shared
a directory after the table was edited during the run. Their reruns gave the results above, and
``run.sh`` now reads a copy of the table.

Results
-------

The README holds the headline figure of every target and the known issues, each figure with the
make target that produced it. The other figures are under Results in detail, and the known issues
are explained under Open points and weaknesses.

Running
-------

The testbench builds with Verilator:

.. code-block:: text

   verilator --binary --timing --assert --timescale 1ps/1ps --x-initial unique \
       --x-assign unique -Idv/tb -f rtl/kd_p16.f dv/bind/*.sv dv/tb/*.sv \
       dv/model/kd_model*.c -MAKEFLAGS CFLAGS=-O2 --top-module tb_top -Mdir build/p16
   build/p16/Vtb_top +test=smoke_qpsk +seed=1
   build/p16/Vtb_top +test=random_init +verilator+rand+reset+2 +verilator+seed+7

Only ``kd_model*.c`` goes into the simulation, because ``theory_check.c``, ``model_check.c``,
``accuracy_check.c`` and ``monitor_tolerance.c`` have their own ``main``. ``make tolerance``
builds and runs the last, which gives the figures behind the FOE_INC_MON tolerance. ``CFLAGS`` sets the optimization of the model
alone, because ``-CFLAGS`` would also apply to the generated C++. The three programs build with
``cc -O2 -std=c99 dv/model/theory_check.c dv/model/kd_model*.c -lm`` (and the same for the
other two). ``model_check.c`` takes ``rtl/kd_seq_pkg.sv`` as its argument, and
``accuracy_check --help`` lists the options of the accuracy search.

Layout
------

``make pnr MODULE=name`` takes one module of the P = 16 build through the stock OpenROAD flow on
ASAP7, from ``syn/config.mk`` and ``syn/constraints.sdc``. Any module with a ``clk`` port can be
the top, whether a unit or one of its slices, and ``PARAMS="NAME VALUE"`` sets the parameters of
a slice that takes them. Each run has its own folder, ``build/syn/pnr_<module>``, and
``JOBS`` sets the flow's core count.

.. list-table:: Layout constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock
     - ``clk``, 2,604 ps (384 MHz)
   * - Corners
     - WC (slow) and BC (fast), setup and hold at both
   * - Maximum input and output delay
     - 30 % of the period at a unit port, 50 % at the port of any other module
   * - Minimum input delay
     - 20 ps, a register outside with no logic after it
   * - Minimum output delay
     - -35 ps, the hold of a register outside at the fast corner
   * - Reference of every port delay
     - the clock pin of the module's first flop by instance name (``-reference_pin``)
   * - Exception
     - ``rst_in_n`` of ``kd_reset_sync`` is not timed, because it is asynchronous to ``clk``

The port budgets are those of ``make synth``, so a module that passes there meets the same
boundary in layout. Inside a unit, ``rst_n`` comes from the last register of the reset
synchronizer and is timed like any other input once the flow has buffered it.

Every port delay is taken from the clock at one of the module's own flops, not from the ideal
edge at the ``clk`` port. The registers on the other side of a port hang on the same clock tree
as ours, so after clock tree synthesis they see about the same latency as the flops inside. With
the delays taken from the ideal edge, a hold check at an input lost the whole depth of the tree
(190 to 275 ps at BC), and kd_ctrl_capture, kd_adapt_window and kd_timing_ted_tree stopped in
clock tree synthesis on hold at their ports. The reference pin carries the propagated latency of
its flop at each corner, which a virtual clock with a fixed latency cannot do, because the tree
depth differs between WC and BC and from one module to the next. Before clock tree synthesis the
clock is ideal and the reference adds nothing.

The reference flop is the first by instance name and never a RAM macro. The skew between it and
the other sinks is left to the hold repair, as it would be between two modules on one tree. The
same reference moves the setup checks. An input path now starts one tree latency later, and an
output path gains that latency at its end. Every boundary is registered, so the paths at the
ports are short either way. A module with no flop keeps the ideal edge.

After the flow, ``syn/pnr_report.sh`` reads the run's own reports and prints one line with the
cell count, the routed nets, the nets left open, the router's DRC count and the worst setup and
hold slack at WC and BC. The nets and the DRC count come from the detailed router's metrics and
the cells from those of the final report. The corner figures come from a short hook
(``syn/pnr_corners.tcl``) that the final report step runs after its own timing, because the
flow's own figures give only the worst slack over both corners. The script fails when a report
or a figure is missing, when a DRC or an open net remains, or when any slack is negative.

Runs with the present port model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every run below took the port delays from the reference flop. The rows marked "with the block
grid" were laid out as slices with the power grid described under Rest of a split unit, and the
others before that change with the top-level grid. Each figure is from the run's own
reports as ``syn/pnr_report.sh`` prints them, with the make target ``make pnr MODULE=<module>``
and ``JOBS=3``. Cells and die area are from the final report, the time is the sum of the stage
times and the memory is that of the largest stage. Other jobs loaded the machine during every run.
The rows marked "present RTL" were run with ``JOBS=4`` after the last change to their module.

.. list-table:: Layout runs at P = 16
   :header-rows: 1

   * - Module
     - Cells
     - Die area (µm²)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Time, peak
     - Result
   * - kd_timing_ted_tree
     - 4,114
     - 1,153
     - +503.0 / +935.1
     - +17.4 / +14.0
     - 688 s, 2.1 GB
     - passes
   * - kd_foe_rotate
     - 4,778
     - 1,261
     - +131.7 / +764.7
     - +6.7 / +12.3
     - 401 s, 1.8 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_mimo_product
     - 3,186
     - 805
     - +169.0 / +782.1
     - +87.1 / +23.3
     - 282 s, 1.9 GB
     - passes
   * - kd_frame_quantize
     - 133
     - 44
     - +1,067.1 / +1,190.7
     - +45.4 / +23.6
     - 104 s, 0.9 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_mimo_sample
     - 226
     - 75
     - +918.4 / +1,124.6
     - +16.2 / +19.4
     - 117 s, 1.0 GB
     - passes
   * - kd_frame_agree
     - 338
     - 104
     - +888.8 / +1,115.1
     - +19.7 / +20.1
     - 112 s, 1.0 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_adapt_gradient_sample
     - 537
     - 129
     - +612.9 / +980.6
     - +54.7 / +23.6
     - 129 s, 1.1 GB
     - passes
   * - kd_mimo_align
     - 443
     - 111
     - +849.2 / +1,107.8
     - +53.4 / +25.6
     - 122 s, 1.0 GB
     - passes
   * - kd_frame_fine_metric
     - 1,396
     - 391
     - +588.9 / +959.5
     - +53.7 / +24.1
     - 179 s, 1.5 GB
     - passes
   * - kd_frame_fine_lane
     - 1,891
     - 538
     - +268.3 / +834.6
     - +27.3 / +20.7
     - 186 s, 1.6 GB
     - passes
   * - kd_frame_fine_energy
     - 2,444
     - 714
     - +1,139.8 / +1,229.0
     - +8.8 / +13.3
     - 211 s, 2.0 GB
     - passes
   * - kd_adapt_error_pilot
     - 2,900
     - 730
     - +366.1 / +870.9
     - +6.2 / +15.3
     - 231 s, 1.7 GB
     - passes
   * - kd_demap_symbol
     - 4,229
     - 1,054
     - +120.1 / +744.1
     - +12.1 / +16.1
     - 700 s, 2.1 GB
     - passes, with the block grid
   * - kd_dgd_sqrt
     - 612
     - 183
     - +857.0 / +1,104.5
     - +42.6 / +25.3
     - 178 s, 1.2 GB
     - passes, with the block grid
   * - kd_dgd_cordic
     - 2,062
     - 536
     - +80.1 / +719.3
     - +49.8 / +23.1
     - 352 s, 1.6 GB
     - passes, with the block grid
   * - kd_ctrl_seq
     - 1,471
     - 354
     - +536.8 / +953.8
     - +3.9 / +11.4
     - 332 s, 1.2 GB
     - passes, with the block grid, present RTL, JOBS=2
   * - kd_ctrl_commit
     - 1,852
     - 374
     - +693.8 / +1,021.2
     - +13.6 / +17.0
     - 416 s, 1.5 GB
     - passes, with the block grid
   * - kd_ctrl_counters
     - 3,390
     - 786
     - +568.3 / +971.1
     - +13.0 / +15.0
     - 460 s, 1.8 GB
     - passes, with the block grid
   * - kd_cpr_unwrap
     - 202
     - 78
     - +984.0 / +1,154.7
     - +2.5 / +12.2
     - 181 s, 1.0 GB
     - passes, with the block grid
   * - kd_cpr_argmin
     - 1,151
     - 274
     - +278.8 / +834.7
     - +48.2 / +33.8
     - 243 s, 1.4 GB
     - passes, with the block grid
   * - kd_timing_loop
     - 7,865
     - 1,935
     - +31.9 / +720.2
     - +19.4 / +16.6
     - 679 s, 3.4 GB
     - passes, with the block grid, present RTL with the single run input (7,959 cells, +56.0 /
       +716.2 and +4.4 / +11.9 ps before it), JOBS=2
   * - kd_frame_detect_test
     - 5,105
     - 1,328
     - +334.2 / +855.9
     - +10.1 / +14.0
     - 397 s, 2.6 GB
     - passes, with the block grid, present RTL (the energy floor)
   * - kd_ctrl_apb
     - 531
     - 94
     - -273.6 / -127.9
     - -15.0 / -15.0
     - 183 s, 1.0 GB
     - fails, see below
   * - kd_ctrl_regs
     - 3,448
     - 778
     - +534.1 / +955.0
     - +7.5 / +13.6
     - 670 s, 1.8 GB
     - passes, with the block grid and a core at 40 % utilization
   * - kd_ingest_deskew
     - 441
     - 86
     - +828.3 / +1,089.9
     - +56.7 / +22.6
     - 120 s, 1.0 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_ingest_sum (COUNT 20 IN_W 20 OUT_W 25 STAGES 5)
     - 3,135
     - 849
     - +327.9 / +847.9
     - +52.7 / +22.5
     - 420 s, 1.6 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_ingest_sample
     - 4,961
     - 1,273
     - +204.4 / +798.0
     - +42.8 / +21.9
     - 691 s, 1.8 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_sb_pipe (DEPTH 2)
     - 204
     - 66
     - +1,157.4 / +1,237.4
     - +5.1 / +13.1
     - 129 s, 0.9 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_foe_phase
     - 1,483
     - 395
     - +904.3 / +1,116.6
     - +70.6 / +23.8
     - 895 s, 1.5 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_foe_detect_sum
     - 3,903
     - 995
     - +446.1 / +910.6
     - +50.7 / +22.8
     - 1,406 s, 1.7 GB
     - passes, with the block grid (``JOBS=2``)
   * - kd_demap rest
     - 10,837 and 32 abstracts, before placement
     - 72,019
     - none
     - none
     - 3,367 s wall, 7.5 GB
     - stopped in the power grid step, see below
   * - kd_dgd_dft
     - 24,179, before placement
     - none
     - none
     - none
     - 497 s wall, 0.8 GB
     - stopped in detailed placement for lack of time

RAM macros
~~~~~~~~~~

In the layout flow the RAM wrappers are built from the PDK's RAM macros. ``syn/config.mk``
defines ``KD_RAM_MACROS``, which gives ``kd_ram_sp`` and ``kd_ram_1r1w`` their macro bodies, and
adds the macros' LEF and liberty files. Every other build (simulation, lint, elaboration and
``make synth``) compiles the behavioural body, so the tests see only that body. The macros have
no usable simulation models, and the macro body is never simulated. An array of at most 4,096
bits stays in flops in every build.

``kd_ram_sp`` is built from ``fakeram7_256x256`` and ``kd_ram_1r1w`` from
``fakeregfile_64x64``, each tiled in width and in depth, with the unused bits of the last column
tied to zero. The single-port macro has ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and
``rd_out`` and no write mask, like the wrapper. The register file has its own ``wclk`` and
``rclk``, which both take ``clk``, and a ``wmask_in``, which the wrapper ties high. With depth
tiling the address bits above the macro's own select the enabled row, and the row of a read is
registered to select the read data in the next clock. One macro per wrapper keeps the body short.
The smaller macros of the PDK would save area on the shallow arrays (kd_cpr's 8-word delay uses
an eighth of each register file).

The macros have every pin on one vertical edge. With the flow's 2 µm halo the macro placer packed
them 4 µm apart with the pin edges facing each other, where the halo leaves no room for a cell.
In kd_ctrl_capture the last clock buffer could only sit outside the channel, its wire to a macro
clock pin took 152 ps at BC, and the macros saw the clock 139 ps after the reference flop. 695
macro data pins then failed hold by up to 115 ps. The hold repair stopped at its buffer limit. A module that holds macros (listed
in ``RAM_MODULES`` in ``syn/config.mk``) is therefore placed with a halo of 10 µm left and right
of each macro and 4 µm above and below, and with a core at 15 % utilization so that the larger
halos fit. The placement blockage around each macro stays at 2 µm, so cells can sit in the
channels. Every other module keeps the 2 µm halo and 50 %.

The macro body differs from the behavioural one in two cases that no user reaches:

- It does not hold read data after a write or an idle clock. Every user takes read data in the
  clock after its read.
- A register-file read of the address being written in the same clock is not defined. Every
  ``kd_ram_1r1w`` user reads at a fixed distance behind the write.

The tiling was compared with the behavioural body in a simulation outside the repository, with
pin-level stand-ins for the macros, over the arrays of the P = 16 build and deeper ones. It read
62,764 words with no difference, and 7,987 differences when the read row was taken from the
write address. The macro liberty files have one corner, so the macros are timed with the same
figures at WC and BC.

.. list-table:: Arrays past 4,096 bits at P = 16
   :header-rows: 1

   * - Module
     - Array (words x bits)
     - Macros
   * - kd_ctrl_capture
     - 256 x 832
     - 4 ``fakeram7_256x256``
   * - kd_adapt_window
     - 64 x 2,120
     - 34 ``fakeregfile_64x64``
   * - kd_adapt_error
     - 32 x 832
     - 13 ``fakeregfile_64x64``
   * - kd_frame_detect, each output
     - 32 x 192 (the 16 x 192 delay stays in flops)
     - 3 ``fakeregfile_64x64``
   * - kd_cpr
     - 8 x 832 and 16 x 832
     - 13 ``fakeregfile_64x64`` each

Units that stay under about 60,000 cells at P = 16 could get one run each, because about 60,000
cells take 18 GB in the flow. The machine is shared, so we keep each run under about 25,000 cells
(about 8 GB). A larger unit is laid out as its repeated slices, each in a run of its
own, and a slice with several parameter sets gets one run per set. The README lists the runs
with their cell counts and results.

The planned runs follow. The cell counts are from ``make synth P=16 UNITS=<unit>`` before the
latest kd_frame and kd_cpr changes, and a run is the highest module whose total stays under
60,000 cells. The counts of kd_dgd, kd_ctrl and kd_cpr are from the synthesis step of the same
script on the present RTL, whose timing step was not run, and each of their runs stays under
25,000 cells. kd_cpr has 2 polarizations, each with 16 kd_cpr_search_symbol, 33
kd_cpr_fine_select and 16 kd_cpr_rotate_lane. The runs marked "laid out" pass, and the README lists their figures. The slices of
kd_ingest, kd_cdcomp, kd_timing and kd_foe were taken smallest first, one body of each module
before the other bodies.

.. list-table:: Planned layout runs at P = 16
   :header-rows: 1

   * - Unit
     - Cells at P = 16
     - Runs (cells)
     - Own logic with no run yet (cells)
   * - kd_ingest
     - 468,752
     - kd_ingest_iq (58,535), kd_ingest_monitor (30,493), kd_ingest_sample (3,446, laid out), kd_ingest_sum in two bodies (1,213 and 2,410, the power body laid out), kd_ingest_deskew (201, laid out)
     - kd_ingest (5,093), kd_ingest_lane (1,657)
   * - kd_cdcomp
     - 671,571
     - kd_cdcomp_coef (58,041), kd_cdcomp_bin (7,498), kd_cdcomp_scan (1,644, laid out), kd_cdcomp_keep (240, laid out), bfly4 in two bodies (2,113 to 2,130, the forward body laid out), bfly2 in two (513 to 562, the forward body laid out), four twiddle product bodies (695 to 1,598, ANGLE 8 laid out), four twiddle sum bodies (540 to 554, one laid out), three twiddle rotate bodies (64 to 96, TURNS 0 laid out)
     - kd_cdcomp (11,254) and the wiring of the transforms
   * - kd_timing
     - 868,254
     - kd_timing_ted_pair (10,323), four kd_timing_resamp_sample bodies (6,319 to 6,922), kd_timing_loop (5,745, laid out), kd_timing_farrow_sample (4,918, laid out), kd_timing_ted_tree (3,928, laid out), three kd_sb_pipe bodies (77 to 381, DEPTH 2 laid out)
     - kd_timing (7,353), kd_timing_ted (32,273), kd_timing_resamp (700), kd_timing_farrow (179)
   * - kd_adapt
     - 2,915,130
     - kd_adapt_gradient_tap (36,327), kd_adapt_error_symbol (8,704, laid out), kd_adapt_cog_tap (7,742), kd_adapt_known (7,201), kd_adapt_singular_symbol (3,242), four kd_adapt_tap bodies (1,965 to 2,858, SPIKE 0 MIRROR 1 laid out), kd_adapt_tap_read (2,291), kd_adapt_error_pilot (1,882, laid out), kd_adapt_window (870 and 34 RAM macros, fails hold at the macros after clock tree synthesis), kd_adapt_gradient_sample (489, laid out), 16 kd_adapt_error_phase bodies (150 to 775), and on the present RTL kd_adapt_start (285,052 instances in the flow's own synthesis, stopped in clock tree synthesis as too large for one run) and kd_adapt_mirror_source, which this count predates
     - kd_adapt (1,878), kd_adapt_cog (13,752), kd_adapt_singular (11,678), kd_adapt_gradient (3,464), kd_adapt_error (2,453 and its RAM), kd_adapt_tap_store (34)
   * - kd_foe
     - 359,281
     - kd_frame_cordic_pipe (9,438), kd_foe_detect_term (6,703), kd_foe_rotate (3,405, laid out), kd_foe_detect_sum (2,719, laid out), kd_foe_phase (1,024, laid out)
     - kd_foe (4,475), kd_foe_detect (90)
   * - kd_frame
     - 1,009,075
     - kd_frame_noise (14,677), kd_frame_fine_candidate (13,364), kd_frame_quadrant (11,118), two kd_frame_argmax bodies (3,237 and 10,414), kd_frame_cordic (10,373), kd_frame_prefix (7,301), kd_frame_rotate (6,155, laid out), kd_frame_pilot (4,771), kd_frame_detect_test (3,525, laid out), kd_frame_detect_lane (2,494), kd_frame_fine_energy (1,521, laid out), kd_frame_fine_lane (1,147, laid out), kd_frame_fine_metric (1,045, laid out), kd_frame_agree (210, laid out), kd_frame_quantize (55, laid out)
     - kd_frame (2,374), kd_frame_fine (8,819, no layout because its slices kd_frame_rotate and kd_frame_argmax take parameters), kd_frame_detect (1,660 and its RAM)
   * - kd_demap
     - 119,448
     - kd_demap_symbol (3,434), laid out
     - kd_demap (10,837 with the slice abstracts, stopped in the power grid step)
   * - kd_dgd
     - 45,170
     - kd_dgd_dft (20,496, not finished), kd_dgd_cordic (1,763, laid out), kd_dgd_sqrt (352, laid out)
     - kd_dgd (22,559)
   * - kd_ctrl
     - 30,461
     - kd_ctrl_converge (19,692, laid out), kd_ctrl_counters (3,613, laid out), kd_ctrl_capture (3,090 and 4 RAM macros, not routed, see below), kd_ctrl_regs (1,918, laid out), kd_ctrl_commit (1,035, laid out), kd_ctrl_seq (913, laid out), kd_ctrl_apb (164, fails at its ports)
     - kd_ctrl (36)
   * - kd_mimo
     - not synthesized at P = 16
     - kd_mimo_product (30 per symbol slice, laid out), kd_mimo_tree (the adder tree with the rounding half, laid out), kd_mimo_clamp (laid out), kd_mimo_sample and kd_mimo_align (laid out)
     - kd_mimo, kd_mimo_symbol (wiring of its slices)
   * - kd_cpr
     - 1,418,865
     - kd_cpr_fine_window (18,393), kd_cpr_fine_select with NWINDOW 1 (14,174 with its kd_cpr_coarse_rotations), kd_cpr_coarse_window (10,991), kd_cpr_search_symbol (9,819), kd_cpr_slip in two bodies (7,198 for POL 0 and 6,733 for POL 1, each with two kd_cpr_slip_pilot, both laid out), kd_cpr_rotate_lane (2,716), kd_cpr_argmin (918, laid out), kd_cpr_unwrap (116, laid out)
     - kd_cpr (4,478 and its RAMs), kd_cpr_rotate (561), kd_cpr_fine_block (29) and the wiring of kd_cpr_coarse and kd_cpr_fine

The slices with parameters take these sets in the P = 16 build. Those of the transforms come
from an elaboration of kd_cdcomp_fft and the others from the parents' RTL. A run takes one set,
for example ``make pnr MODULE=kd_cdcomp_twiddle_product PARAMS="ANGLE 8"``.

.. list-table:: Slice parameter sets at P = 16
   :header-rows: 1

   * - Module
     - Sets
   * - kd_ingest_sum
     - COUNT 20 and STAGES 5, with IN_W 23 and OUT_W 28 (cross sums) or IN_W 20 and OUT_W 25 (power sums)
   * - kd_cdcomp_bfly4, kd_cdcomp_bfly2
     - INVERSE 0 and 1
   * - kd_cdcomp_twiddle_product
     - ANGLE 8, 16, 24 and 32
   * - kd_cdcomp_twiddle_sum
     - all eight sets of SWAP, COSINE_NEGATIVE and SINE_NEGATIVE, which synthesis merges into four bodies
   * - kd_cdcomp_twiddle_rotate
     - TURNS 0, 1 and 3
   * - kd_timing_resamp_sample
     - PHASE 0 to 3
   * - kd_sb_pipe in kd_timing
     - DEPTH 10, 4 and 2

Rest of a split unit
~~~~~~~~~~~~~~~~~~~~

``make pnr MODULE=<unit> SLICES="<slice> ..."`` lays out the logic of a unit between its slices,
in ``build/syn/pnr_<unit>_rest``. Every run that passes ends by writing its abstract views (LEF
and one timing model per corner), and the rest takes the named slices from those views in the
same ``BUILD``. The slices' sources are left out of the reader's file list, so the reader takes
each slice from its library cell and passes it no parameters. With the sources read, the reader
keeps the header parameters of a black-boxed slice and the hierarchy check fails against the
library cell. A slice that has several parameter sets cannot be taken this way, because every instance
would get the one abstract.

A slice is laid out as a block that the rest can take whole. Every module that is not a unit,
has no RAM macros and is not itself a rest gets the platform's grid for a block
(``BLOCK_grid_strategy.tcl``), with an M4 and M5 ring, M5 stripes and its power pins on M5, and
its signals are routed at or below M5 (``MAX_ROUTING_LAYER``). The rest of a split unit takes
``syn/pnr_pdn.tcl``. Its grid has the M5 and M6 stripes of the platform's top-level grid for
macros without the ring, a macro grid over the slice abstracts that only connects M5 to M6, and a
macro grid over any RAM macros that connects M4 to M5. The M6 stripes of the rest can then cross
every abstract and drop onto its M5 pins. Before this change a slice had its power pins on M6 and
obstructions up to M7, and the grid of the rest found nothing to connect over the abstracts
(PDN-0233).

``make pnr MODULE=kd_demap SLICES=kd_demap_symbol`` with the new ``kd_demap_symbol`` abstract
(32 instances of 32.5 µm by 32.5 µm) passed synthesis, floorplan and macro placement and then ran
in the power grid step for 30 minutes without output. Its memory grew to 7.5 GB and the run was
stopped there. PDN-0233 did not appear, but the rest has no layout. The cause was not found and
no second attempt was run.

Open points
~~~~~~~~~~~

- kd_ctrl_capture has not passed. With the reference flop and the 2 µm macro halo it stopped in
  clock tree synthesis with -114.8 ps of hold at BC before repair (-260 ps with the ideal port
  edge) and -79.5 ps after 1,556 buffers, at the repair's buffer limit. With the 10 µm halo (and
  25 % utilization, given on the command line) clock tree synthesis found no hold violation, and
  after global routing the worst slack was +420.2 ps setup and +0.1 ps hold. Detailed routing then
  grew to 11 GB at 60 % and was stopped by the kernel when the machine ran out of memory, so the
  run has no routed result.
- kd_adapt_window has not passed. With the reference flop and the 2 µm halo it stopped in clock
  tree synthesis at -172.6 ps of hold before repair (-338 ps with the ideal port edge) and
  -145.2 ps after 1,761 buffers. With the 10 µm halo and 15 % utilization of ``syn/config.mk`` it
  stopped there at -83.7 ps before repair and -10.8 ps after 4,004 buffers, again at the buffer
  limit, on the write data pins of its 34 register files. That is the best figure after two
  attempts.
- No rest of a split unit has a layout. kd_demap's rest stopped in the power grid step at 7.5 GB
  (see Rest of a split unit), and the slices laid out before the block grid (among them
  kd_mimo_product) have abstracts with M6 power pins and must be laid out again before their rest
  can take them.
- kd_ctrl_apb fails on paths from its APB inputs straight to its outputs. ``pwdata`` passes to
  ``ctrl_adapt_tap_wdata`` with no logic, which misses hold by 15 ps at both corners against the
  20 ps and -35 ps port minimums, and the address decode to ``apb_cmd_due`` misses WC setup by
  273.6 ps because the cut budget gives 50 % of the period to each side. Every cut budget assumes
  a registered boundary, so kd_ctrl_apb can only be laid out inside the rest of kd_ctrl.
- kd_ctrl_regs has 1,009 ports, more than the edge of a core at 50 % utilization holds (984
  positions), so the flow gives it a core at 40 %. A run at 30 % was stopped in detailed routing
  without a result.
- The rest of kd_ctrl would hold kd_ctrl_capture and its RAM macros, because kd_ctrl_capture has
  no abstract and cannot be left out of the rest. It was not run.
- kd_dgd_dft (24,179 cells before placement) was stopped in detailed placement for lack of
  time, at 0.8 GB, so the rest of kd_dgd was not run. Every kd_cpr module other than
  kd_cpr_unwrap, kd_cpr_argmin and kd_cpr_slip was not run.
- On the RTL before the settling wait of kd_lock (``make pnr``, JOBS=2, block grid, every net
  routed, 0 DRC, passed): kd_cpr_slip with POL 0, 8,827 cells, +802.0 / +1,079.7 ps setup and
  +5.4 / +8.8 ps hold at WC / BC; with POL 1, 8,753 cells, +791.7 / +1,072.3 and +4.3 / +9.6;
  kd_ctrl_converge (laid out again on the present RTL with its QPSK limit of 14/32: 20,890 cells,
  +697.1 / +1,017.7 and +8.4 / +13.1, 2,039 s, 5.6 GB);
  kd_frame_rotate, 9,565 cells, +618.8 / +919.3 and +7.5 / +13.1; and kd_frame_fine_lane,
  kd_frame_fine_metric and kd_frame_fine_energy again with the block grid (README table). Both
  kd_cpr_slip abstracts carry the same name, so kd_cpr's rest cannot take both yet.
- kd_lock on the present RTL is the first unit laid out whole, with the platform's top-level grid
  (``make pnr MODULE=kd_lock``): 291 cells, 90.5 um^2, +857.7 / +954.1 ps setup and +7.3 /
  +14.4 ps hold at WC / BC, every net routed, 0 DRC, 175 s, 1.0 GB.
- kd_adapt_start at P = 16 reaches 285,052 instances in the flow's own synthesis, which runs
  without ABC, against 164,908 cells for the module at P = 128 in ``make synth``. Its run passed
  floorplan and global placement and was stopped in clock tree synthesis after 65 minutes for
  lack of time. It must be split into slices. kd_adapt_mirror_source (64,464 cells at
  P = 128) has not been run, and kd_adapt_tap_store holds it and 60 kd_adapt_tap instances, so
  its rest waits on both.
- kd_frame_fine's rest still needs kd_frame_fine_candidate laid out, kd_frame_argmax with
  ``PARAMS="COUNT 68 VALUE_W 21"``, the rest's reader told to accept parameters on a slice's
  library cell (``-Wno-error=undefined-param-override``, tried outside the repository) and
  ``SLICE_VIEWS`` finding a slice run with PARAMS. A slice with two parameter sets in one rest
  (kd_frame_argmax in kd_frame, kd_cpr_slip in kd_cpr) needs an abstract name per set.
- The units with parameter sets in their slices (kd_cdcomp, kd_timing, kd_ingest) need a way to
  take each body as its own abstract before their rest can be laid out.

Netlist tests
-------------

The whole design is far past what Verilator and Icarus take as a netlist, so we test the
synthesized netlist of one unit at a time at P = 16, and no netlist has run a top-level test.
``make netlist UNIT=<unit>`` runs outside CI and fails when any step cannot run:

#. The unit goes through the flow's yosys step alone, with ``syn/config.mk``, into
   ``build/syn/netlist_<unit>``. The RAM wrappers stay black boxes, as their macros would, and
   both simulators take their behavioural models in their place.
#. Icarus starts the netlist from X with the PDK's cell models (``*RVT*.v`` and ``empty.v`` of
   the flow's ASAP7 platform).
#. Verilator runs the unit's own testbench from ``dv/unit/<unit>`` on the netlist, with every
   test of the unit in ``UNIT_TESTS`` and ``SEED`` (1 by default).
#. The same tests run on the unit's RTL testbench (``build/unit/<unit>/Vtb``) with the same seed.
   The two transcripts must match line for line, apart from the simulator's closing report, so
   a netlist that passes its checks with a different transfer count or figure still fails.
#. When ``make pnr`` has left a routed netlist (``6_final.v``) in ``build/syn/pnr_<unit>``, steps
   2 to 4 run on it as well.

The flow's step after yosys reads the netlist into OpenROAD, and its reader rejects the parameters
that every black box keeps (kd_ctrl failed there). The target therefore stops at the yosys netlist.
The black box also passes the wrapper's localparams and genvars as overrides that neither
simulator accepts, so ``dv/netlist/run.sh`` keeps only ``WIDTH`` and ``DEPTH`` on it in its copy
of the netlist.

X test
~~~~~~

``dv/netlist/tb_x_<unit>.sv`` holds ``rst_n`` low from time 0 for two rising clock edges with every
input at an idle value, which is the least that the reset synchronizer gives a unit. It then
releases the reset, waits 64 clocks and exercises the unit briefly. No register has an initial
value. The control outputs are checked for X and Z at the end of the reset and in every clock after
it.

.. list-table:: Outputs of the X test
   :header-rows: 1

   * - Unit
     - Checked
     - Not checked
     - After the idle clocks
   * - kd_dgd
     - ``dgd_ctrl_value``, which is reset and reads 0 until the first run ends
     - none
     - one estimate on the idle taps, because the tap snapshot and the arithmetic registers
       have no reset
   * - kd_ctrl
     - ``pready``, ``pslverr``, ``irq``, ``prdata`` (zero outside the access phase of a read),
       the pending set ``ctrl_all_cfg``, the sequencer outputs ``ctrl_all_seq``,
       ``ctrl_ingest_commit``, ``ctrl_adapt_tap_write`` and ``ctrl_adapt_tap_load``
     - ``ctrl_adapt_tap_addr`` and ``ctrl_adapt_tap_wdata``, which follow PADDR and PWDATA and
       mean nothing without the write strobe
     - a read of every register address of the map and of the first tap, each of which must
       complete in its access phase. The capture window is left out because its RAM is not
       reset.

Most of the state of kd_ctrl reaches no output while the inputs are idle, and the reads make it
visible. We checked that the test fails on scratch copies of the netlists in which one register
has lost its reset (its RESETN or SETN pin tied high). These netlists predate the reset of the
kd_ctrl APB flops and of the kd_dgd pipeline fields:

.. list-table:: X test with one reset removed
   :header-rows: 1

   * - Register
     - Result
   * - kd_dgd, each of its 61 reset flops in turn
     - fails for 28, the 16 bits of ``dgd_ctrl_value`` (X in reset and until the estimate ends)
       and 12 of the 13 state bits (X from the release). Passes for the other 33 (counters,
       valid bits, the pending start and one state bit).
   * - kd_ctrl, 40 of its 1,167 reset flops drawn at random
     - fails for 33, passes for 7 (sums and mean of the convergence test, a sequencer timer bit
       and the marker flop)
   * - kd_ctrl ``ctrl_all_cfg[5]`` of the pending set
     - fails in reset
   * - kd_ctrl ``irq_status[2]``, ``irq_mask[0]``, ``regs_staging[7]``, bit 5 of the CLIPS
       counter and bit 4 of ``acq_total``
     - fails at the read of its register
   * - kd_ctrl ``state[0]`` of the sequencer and bit 3 of the commit's superframe timer
     - passes

A register passes without its own reset when the logic around it, held in reset, loads it with
a known value in the first clocks (the sequencer state returns to IDLE because SEQ_ENABLE is 0).
Because the test gives the unit no more clocks in reset than the block does, such a register
also leaves reset known in the block. A register whose X reaches no output and no register read
passes as well. The superframe timer is one, because its X would show only at the first commit
before lock, which the test does not issue.

Unit tests on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~

In Verilator 5.052 the PDK's table models of the flops compile but do not act as registers. In a
chain of two reset flops the second one took the first one's new value in the same edge, and the
kd_dgd netlist built on them read the centre spike as 2.5 T. On a trial tap set the same netlist
read 608 in Icarus with the PDK models, as the RTL does. ``dv/netlist/kd_netlist_cells.sv``
therefore holds models of the two flop cells that synthesis uses (``DFFASRHQNx1`` and ``DFFHQx4``),
written from their liberty functions. The file comes ahead of the PDK files, and Verilator keeps
the first of two modules with one name. ``run.sh`` fails on a netlist with any other flop cell. The
combinational cells are the PDK's own, built from gate primitives. The PDK files are read from the
flow's platform and are neither edited nor copied.

Only a bound checker that sees nothing but the unit's ports can follow a netlist. That is
``kd_dgd_checker`` today (``NETLIST_CHECKERS`` in the Makefile). The kd_ctrl testbench takes the
sequencer's convergence verdict from inside the unit, and built with ``KD_NETLIST`` it reads the
output of that register's flop in the netlist.

A flop without a reset may hold X at the end of the X test only where
``dv/netlist/x_exceptions.txt`` names it:

- kd_ctrl ``u_converge.spread_last_q`` and ``u_converge.limit_q`` (114 flops) are loaded at the
  end of a window of clean words and read only once ``judge_q`` is set a window later. The X
  test gives the sequencer no clean words, so they keep their X.
- kd_dgd ``u_cordic.cordic_dgd_angle`` (24 flops) stays X in Icarus through the loads of the
  ANGLE state, although the RTL loads it with a constant. Bit 0 takes its own value back through
  its gates on a load. We have not traced why, and ``dgd_ctrl_value`` is known in every check.

.. list-table:: Netlist runs at P = 16 (``make netlist``, seed 1)
   :header-rows: 1

   * - Unit or slice
     - Netlist
     - Cells
     - X test
     - Unit test on the netlist
   * - kd_dgd
     - yosys
     - 53,608
     - pass, 897 output checks, 5,120 flop checks
     - ``kd_dgd:default`` passes, transcript identical to the RTL run (348 estimates)
   * - kd_ctrl
     - yosys
     - 30,245 and the capture RAM model (with the FOE retry)
     - pass, 254 output checks, 4,944 flop checks
     - ``kd_ctrl:default`` passes with 38,854 checked transfers, transcript identical
   * - kd_demap
     - yosys
     - 121,326
     - pass, 136 output checks, 5,882 flop checks
     - ``kd_demap:default`` passes with 512,000 checked LLRs, transcript identical
   * - kd_demap_symbol in kd_demap
     - routed
     - 3,948 instances
     - pass, 97 output checks, 86 flop checks
     - ``kd_demap:default`` passes with 512,000 checked LLRs, transcript identical

The kd_dgd run took 7 min 29 s and at most 1.0 GB with the yosys step done (yosys 189 s), the
kd_ctrl run 2 min 8 s and 0.65 GB (yosys 122 s), and the routed slice 4 min 55 s and 1.6 GB.
The kd_demap run took 7 min 21 s and 2.4 GB (yosys 743 s at 0.75 GB). The cell models carry no
delays, so these runs say nothing about timing.

Not run:

- The slices whose yosys netlists are built
  (kd_cpr_unwrap, kd_frame_agree, kd_cdcomp_scan, kd_timing_ted_tree, kd_mimo_align,
  kd_adapt_error_pilot, kd_ingest_sample), for lack of time.
- kd_foe, kd_ingest, kd_cdcomp, kd_timing, kd_frame and kd_adapt whole (359,281 to 2,915,130
  cells in the layout plan), and kd_cpr and kd_mimo, which have no P = 16 count. At the
  measured 19 kB per cell of the kd_dgd build, kd_foe alone would take about 7 GB, past the
  6 GB that one netlist simulation may take here.
- A top-level test on the P = 16 netlist. The units add up to about 6.5 million cells
  without kd_cpr and kd_mimo. At the kd_demap rate the yosys step alone would take about
  11 hours, and the Verilator build about 120 GB, so it was stopped at the estimate.
- The routed kd_cpr_unwrap and kd_ctrl_seq pass the X test but cannot run in their unit
  testbenches. tb_kd_cpr instantiates kd_cpr_unwrap itself with a ``BLOCKS`` override, which the
  netlist has no parameter for, and tb_kd_ctrl built with ``KD_NETLIST`` reads the convergence
  verdict from a flop of the whole kd_ctrl netlist.
- The routed kd_dgd_cordic fails the generated slice X test, because with its inputs held at 0
  it is never loaded and its magnitude and angle registers (no reset) stay X. This is a limit of
  the generated bench, not a fault found in the netlist.
- The other routed slices that the layout runs have left (kd_cpr_argmin, kd_ctrl_apb,
  kd_ctrl_commit, kd_ctrl_counters, kd_dgd_sqrt).

Before the comparison was added, the kd_ctrl netlist passed with 38,932 checked transfers
against 39,461 on the RTL. The testbench caused it, not the netlist. Its symbol process and its
test sequence drew from one ``$urandom`` stream in the same time step, so the register traffic
followed the order in which Verilator resumed the two processes, and that order changed with
the build. With the symbol process on its own generator, the old netlist and the old RTL both
gave 38,937.

Not yet checked
---------------

- A top-level test on a netlist, and the netlists of the units other than kd_dgd and kd_ctrl
  (see Netlist tests).
- The bit-exact chain check at P = 128 beyond the runs listed under "Bit-exact chain", which
  leave out DD adaptation, the automatic LLR scale, invalid words and resets in mid-traffic.
- The paths the bit-exact chain leaves out: the automatic LLR scale. kd_frame, kd_adapt and
  kd_ctrl outputs are taken from the design.
- The same-algorithm receiver has no bit-exact counterpart, so a difference between it and the
  design is not located by unit.
- The worst superframe phase of acquisition exactly. acq_time runs four phases a quarter
  superframe apart, so the worst case is approached within 32 clocks at P = 128.
- The merged cover-point counts of ``make coverage`` with the cover points of the sequencer,
  adaptation, slip check, frequency loop, staging, capture, ingest, MIMO and DGD checkers.
- A true static bias of the timing detector. No register or port can add one, so adapt_cog
  uses a channel whose tap centre sits away from the detector's lock point.
- Timing lock and acquisition from other initial sampling phases. The timing loop has run from
  +20 ppm and 0.3 sample and from -20 ppm and -0.3 sample (kd_timing unit test, timing_lock_time),
  and the acquisition tests of ``make test`` start from 0.3 sample except the fixed draws of
  acq_random, acq_same_pol and acq_draw. Only acq_random in ``make seeds`` draws the phase, on
  48 seeds so far (Acquisition).
- The tests' DGD limit of 0.025 T on channels other than that of adapt_dgd. The register has no
  stated tolerance (interface specification, Monitor accuracy).

CI command
----------

The test command is ``make -k -j$(nproc) formal mutants test lint elab coverage``. With ``-k`` a
failed target stops only the targets that depend on it, and the command still fails. Formal and
the mutants come first in the command so that they start at once.

On a clean clone of the present tree on the 8-core machine, the command passed in 24 min 57 s
(ten tests XFAIL, 49 mutants killed and 4 proved equivalent, coverage met). A niced netlist run
from another folder shared the machine in its first minutes. The timings below are from an earlier run on a shared machine.

Memory sets the order of the large runs. The top-level P = 128 Verilator step takes up to 9 GB
(6.4 GB at its peak in ``make build/top128/Vtb`` on the present tree). The P = 128 Verilator lint,
the P = 16 elaboration, the Verilator step of a P = 128 unit build and the compile of the top-level
P = 128 model take at most 6.5 GB each. The lint and the elaboration hold one lock, and the unit
builds and the compile hold a second. The top-level P = 128 Verilator step holds both, so no more
than two of these runs go at once. slang reads the P = 128 build in 1.1 s and 0.32 GB, so it takes
no lock. When the command builds the top-level P = 128 model, the lint and the elaboration wait in
make for its Verilator step, and the P = 128 unit builds for its compile, so they hold no make job
slot while they wait.

Only the Verilator step of a P = 128 unit build holds the lock, and its files then compile one
to a job. The runs under a lock and the P = 128 unit builds run at normal priority, because the
other lock runs and ``unit128`` wait on them. Every lint step is a make target of its own
(``lint-p128``, ``lint-p16``, ``slang-p128``, ``slang-p16`` and ``lint-<top>`` for each of the 26
testbench tops), so the testbench tops are linted side by side.

We read where the time went in the CI command's run of 37 min 46 s from its log and the dates of
its build files. Other runs shared the machine. Times are from the start of the command.

.. list-table:: The CI command's run of 37 min 46 s
   :header-rows: 1

   * - Step
     - Time
   * - Top-level P = 128 Verilator step, holding the lock
     - 0 to 11 min 43 s (Verilator 686 s)
   * - Top-level P = 128 compile and tests
     - to 14 min 36 s, then to 20 min 14 s
   * - P = 16 builds, unit and P = 16 top-level tests, coverage
     - done at 10 min 16 s
   * - kd_timing P = 128 unit build under the lock (60 s Verilator, 554 s compile in three groups)
     - 11 min 53 s to 22 min 17 s
   * - kd_cpr P = 128 unit build under the lock (192 s Verilator, 95 s compile)
     - to 27 min 11 s
   * - P = 128 Verilator lint under the lock (350 s)
     - to about 33 min
   * - Elaboration under the lock
     - to 34 min 26 s
   * - Mutants
     - done at 27 min 58 s
   * - P = 16 lint and the testbench lint loop, after the P = 128 lint
     - to 37 min 46 s, where the loop failed and slang did not run

The lock chain of 34 minutes set the end, and the lint waited at its head for most of it. The
testbench lint loop alone takes 6 min 41 s (tb_top 3 min 56 s), and it is now spread over make
job slots. We measured these pieces of the new flow on the shared machine:

.. list-table:: Pieces of the present flow
   :header-rows: 1

   * - Piece
     - Time and peak memory
     - Make target
   * - kd_timing P = 128 unit build, Verilator step under the lock
     - 52 s, 0.46 GB
     - ``make unit128 UNIT_TESTS_P128=kd_timing:low_snr``
   * - The same, compile outside the lock, 77 objects on three jobs
     - 4 min 24 s, 1.7 GB (one compiler)
     - the same
   * - ``unit128:kd_timing:low_snr``
     - 50 s, passes
     - the same
   * - Testbench lint of tb_kd_cpr
     - 27 s, 0.9 GB
     - ``make lint-tb_kd_cpr``
   * - slang of the P = 128 and P = 16 builds
     - 1.1 s and 0.4 s, 0.32 GB at most
     - ``make slang-p128 slang-p16``
   * - kd_cpr P = 16 unit build without coverage, as a mutant builds it
     - 39 s, 0.89 GB
     - ``make build/unit/kd_cpr/Vtb UNIT_COV_FLAGS=``

The whole command was not run. With the step times of the run above, the lock chain now ends at
about 19 minutes (the P = 128 lint and the elaboration from 11 min 43 s on one lock, the
top-level compile and the two P = 128 unit builds on the other), ``unit128`` at about 24 minutes,
and the lint steps that take no lock within the first 12 minutes. The mutants, which wait at low
priority beside the top-level P = 128 tests, then set the end at about 28 to 30 minutes, within
the 30-minute aim by a small margin and far inside the 120-minute limit. This is an estimate from
a loaded run, not a measurement. No entry was moved to ``make seeds``.

Synthesis at P = 128
--------------------

``make synth`` synthesizes every unit at P = 128 on ASAP7 and times it before placement at the
slow corner and 2,604 ps. The hierarchy is kept, copies of a module with the same body are merged
so each unique module is mapped once, and the cell count adds up every instance. Each unique
module is timed on its own, with 30 % of the period outside a unit port, 50 % on each side of a
cut between two modules and 10 % at a RAM pin. A module without a clock is timed inside its
parent. A path from a module input straight to a module output gets only what its two budgets
leave, so it is listed apart and is neither a pass nor a fail. The modules are timed in openroad
runs of about ``TIMING_BATCH`` cells and port flops each, so the peak memory follows the batch and
not the unit.

.. list-table:: Synthesis and pre-placement timing at P = 128
   :header-rows: 1

   * - Unit
     - Cells
     - Worst register path slack
     - Worst port-to-port path slack
     - Run time, peak memory
     - Make target
   * - kd_ingest
     - 3,602,809
     - +217 ps (kd_ingest_sample)
     - -142 ps (kd_ingest_lane, one buffer from a deskew sample)
     - 318 s, 2.1 GB
     - ``make synth UNITS=kd_ingest``
   * - kd_cdcomp
     - 8,618,742
     - +394 ps (a twiddle product slice)
     - -205 ps (kd_cdcomp, the scan's bank select to the bin slices through three buffers)
     - 841 s, 3.5 GB
     - ``make synth UNITS=kd_cdcomp``
   * - kd_timing
     - 6,543,011
     - +161 ps (kd_timing_ted)
     - -156 ps (kd_timing_farrow, one buffer to the sample slices)
     - 268 s, 2.0 GB
     - ``make synth UNITS=kd_timing``
   * - kd_mimo
     - 17,513,012
     - +242 ps (kd_mimo_symbol)
     - -167 ps (kd_mimo, two buffers from a sample slice to a symbol slice)
     - 328 s, 6.1 GB
     - ``make synth UNITS=kd_mimo``
   * - kd_adapt
     - 3,447,344
     - +105 ps (kd_adapt_cog_tap)
     - -371 ps (kd_adapt_tap_store, the start axis to the rate clear of a tap)
     - 823 s, 2.6 GB
     - ``make synth UNITS=kd_adapt``
   * - kd_foe
     - 1,244,987
     - +195 ps (kd_foe)
     - -100 ps (kd_foe, a wire with a fanout of two)
     - 116 s, 0.8 GB
     - ``make synth UNITS=kd_foe``
   * - kd_cpr
     - 9,987,710
     - +392 ps (kd_cpr_rotate_lane)
     - -238 ps (kd_cpr_coarse and kd_cpr_fine, four buffers on a broadcast)
     - 597 s, 6.3 GB
     - ``make synth UNITS=kd_cpr``
   * - kd_frame
     - 7,090,744
     - +70 ps (kd_frame_detect_lane)
     - -168 ps (kd_frame_fine, two buffers from the rotation to the candidate slices)
     - 812 s, 3.1 GB
     - ``make synth UNITS=kd_frame``
   * - kd_demap
     - 951,563
     - +202 ps (kd_demap_symbol)
     - none
     - 345 s, 2.8 GB
     - ``make synth UNITS=kd_demap``
   * - kd_dgd
     - 45,047
     - +272 ps (kd_dgd_cordic)
     - -95 ps (kd_dgd, a wire)
     - 66 s, 0.5 GB
     - ``make synth UNITS=kd_dgd``
   * - kd_ctrl
     - 52,822
     - +511 ps (kd_ctrl_seq)
     - -164 ps (kd_ctrl_counters, two buffers on the counter clear)
     - 48 s, 0.9 GB
     - ``make synth UNITS=kd_ctrl``

The units ran one at a time from the present RTL. kd_ctrl, kd_frame, kd_timing and kd_cpr were
run again after the return to CMA after a reinit, the timing loop's run input and the lock run
(kd_ctrl was run again after it gained the ``ctrl_lock_acquired`` output and gave the same
figures, 52,822 cells, +511 ps and -164 ps). kd_lock sits in kd_top, outside the eleven units of
``make synth``, and ``make synth UNITS=kd_lock`` gives 264 cells, +1,173 ps on its register paths
and +802 ps on its worst port-to-port path. Other builds shared the machine at times, which
changes the run times and not the figures. In kd_cpr, kd_mimo, kd_frame, kd_adapt and kd_ctrl the
timing copy gives every assign a buffer, because openroad's link walks every name of a net once
for each of its names and did not get through kd_cpr's top (thousands of port-to-port assigns) in
two tries of 13 and 16 minutes. Those buffers sit on feedthroughs and constants only, are left out
of the cell figures, and add one buffer to a port-to-port path. The other rows are from runs
before that change. kd_frame registers the fine search's cancel, kd_frame_quadrant its lane inputs
and kd_frame_fine_energy its lane select, so every port-to-port path of kd_frame is now a wire or
buffers. The eleven units add up to 58,644,286 cells at P = 128, each unit counted once as kd_top
instantiates it.

Every search rotation of kd_cpr starts from a register in its own module. kd_cpr_search_symbol,
the coarse lane slice, registers its symbol, and the fine rotations sit in kd_cpr_fine_select
behind its select register. The last coarse argmin level leaves without a register and the fine
select takes it in the same clock, so kd_cpr stays 26 clocks deep, the early estimates stay at 16
clocks and every output is unchanged. That path crosses the wiring modules kd_cpr_coarse and
kd_cpr_fine and is timed in three parts, not in one piece: +693 ps in kd_cpr_argmin against half
the period, four buffers, and +920 ps into kd_cpr_fine_select against the other half (read from
``make synth UNITS=kd_cpr_coarse`` and ``UNITS=kd_cpr_fine``).

Every register path of the eleven units meets the period. The port-to-port paths left are wires or
one to four buffers that the timing run places on a wire with a large fanout.

The paths that the design review named read as follows. The timing loop's worst path is +155 ps,
from ``loop_ki_shift`` through 24 cells, and the report does not show whether it runs through the
loop sums. The MIMO adder tree (now kd_mimo_tree) was at +242 ps in kd_mimo_symbol. The capture read mux is a
through path of +667 ps from the RAM read data to the APB read data, and kd_ctrl_capture's
register paths have +720 ps. kd_frame's four-input adds sit in kd_frame_detect_lane, the worst
module of the kd_frame run at +70 ps. The CD coefficient generator (kd_cdcomp_coef) passes inside
the kd_cdcomp run, whose worst module is a twiddle product slice at +394 ps. The figures have no
wires or placement.

Two limits of the method remain:

- Each module is timed on its own, so a chain of logic through two modules shows as two
  port-to-port paths and is not proven either way. Every such path left is a wire or buffers on a
  wire.
- Parameters that only name a position keep modules of the same size from merging: the lane of
  kd_adapt_error_phase and kd_adapt_known_lane (16 bodies each). The two RAM widths of kd_adapt
  share one black box, so the narrower RAM is timed with extra constant or open port flops.

Results in detail
-----------------

The README gives the headline figure of every target. The figures below complete them, at P = 16
unless stated and on seed 1, each with the make target that measured it. Each row was read from
a run of its target on the tree of its last change. The top128 rows of acq_accuracy and
timing_low_snr:qam were read at 13.903 dB before the FOE retry, the energy floor of kd_frame and
the locked length of the timing lock filter. The ``make seeds`` row of acq_accuracy was read at
14.323 dB on an earlier tree, and the other ``make seeds`` rows and the top128 row of
acq_zero_input on earlier trees. The other rows were not all re-read after the lock indication, the coarse offset from
the training halves, the tap rate and the reacquire at the sequencer launch, which can move
acquisition times and BER in the last digits.

.. list-table:: Figures not in the README
   :header-rows: 1

   * - Figure
     - Measured
     - Requirement
     - Make target
   * - Same-algorithm receiver and bit-exact data path at 14.098 dB, static taps, seed 1
     - 1.0025e-2 and 1.0208e-2 at P = 128 (2^20 symbols per polarization), 1.0431e-2 and 1.0687e-2 at P = 16 (2^17)
     - (loss split)
     - ``make loss``
   * - Loss split at 14.11 dB, P = 128, 2^20 symbols per polarization, seeds 1 to 5, earlier tree
     - ideal 0.870e-2, same algorithm with known phase 0.917e-2, with the phase search 0.995e-2, bit-exact data path 1.009e-2 (1.013e-2 with frequency tracking)
     - (loss split)
     - ``accuracy_check`` and ``bitexact_ber`` options (Loss split at the static accuracy figure)
   * - QPSK and 16QAM at 30 dB, static taps
     - 0 bit errors, saturation counters 0, at P = 16 and P = 128
     -
     - ``make test`` (smoke_qpsk, smoke_16qam)
   * - Lane skew of +8 and -8 samples, DC, I/Q gain and phase imbalance and I/Q skew
     - clean link, IQ penalty 0.105 dB
     - 0.5 dB
     - ``make test`` (lane_skew, iq_impairments)
   * - QPSK at 9.18 dB, three seeds and a drop from 30 dB
     - BER 2.7e-3 to 2.8e-3, no wrong window on a locked link
     -
     - ``make test`` (qpsk_low_snr)
   * - LLR statistics under the automatic scale, QPSK at 8 dB
     - calibration 0.839
     - 0.8 to 1.25
     - ``make test`` (llr_auto)
   * - Acquisition at P = 128 with the scan on at the accuracy Es/N0 (16QAM, 13.903 dB), +/-1,600 ps/nm, +/-2.5 GHz, 30 ps DGD, random SOP, four corners
     - DD mode with lock in 2,410 to 2,635 clocks, no reacquisition
     - 4,096
     - ``make test`` (top128 acq_accuracy)
   * - Acquisition at P = 128 at the worst superframe phase of case 0 (1,600 ps/nm, +2.5 GHz), found by eight probe acquisitions
     - CMA exit at 1,972 to 2,227 clocks over the probes, DD mode with lock in 2,617 clocks at the worst phase (2,176), no reacquisition
     - 4,096
     - ``make test`` (top128 acq_time:case=0:worst_phase)
   * - Acquisition with the sequencer at P = 16, all-zero gap and forced loss
     - relock in 4,796 and 3,968 clocks
     -
     - ``make test`` (acq_zero_input, acq_lock_loss)
   * - All-zero gap without reset at P = 128
     - relock in 2,606 clocks
     -
     - ``make test`` (top128 acq_zero_input)
   * - Acquisition at P = 128 with the sequencer, cases 0 to 3, seeds 1 to 5
     - DD mode with lock in 1,995 to 3,723 clocks, one reacquisition in 20 runs (case 2, seed 4, after the TIMING bound)
     - 4,096
     - ``make seeds``
   * - Acquisition at P = 128 on random draws of CD sign, offset sign, SOP pair and sampling phase (16QAM, 16 dB), seeds 1 to 48
     - DD mode with lock in 1,995 to 2,635 clocks and LOCKED at 2,260 to 2,900 on the 45 draws without a reinitialization, and at 3,275, 3,403 and 3,147 (LOCKED at 3,540, 3,668 and 3,412) on seeds 8, 10 and 12, which reinitialize the Y row. No reacquisition, TIMING 266 to 395 clocks on every visit, worst lock burst 19 of 512 (Acquisition)
     - 4,096
     - ``make seeds SEEDS="1 ... 48" SEED_TESTS=acq_random``
   * - Acquisition at P = 128 with the scan on at 14.323 dB (16QAM), +/-1,600 ps/nm, +/-2.5 GHz, 30 ps DGD, random SOP, four corners, seeds 1 to 5
     - DD mode with lock in 1,962 to 3,562 clocks in all 20 runs with no reacquisition, TIMING 279 to 402 clocks
     - 4,096
     - ``make seeds SEEDS="1 2 3 4 5" SEED_TESTS=acq_accuracy:esn0=14.323``
   * - CD register of the wrong sign at P = 128, seeds 1 to 5
     - DD with lock in 2,636 to 3,020 clocks, one reacquisition each
     -
     - ``make seeds``
   * - Frequency offset of +2.5 and -2.5 GHz at P = 128, seeds 1 to 5
     - worst increment error at lock 0.00009 rad per symbol, clean link
     - 0.003 rad per symbol
     - ``make seeds``
   * - All-zero gap without reset, phase slips and both outputs on one polarization at P = 128, seeds 1 to 5
     - relock in at most 2,735 clocks, every phase-slip and same-polarization run passes
     -
     - ``make seeds``
   * - Blind CMA from the centre spike, random SOP, 2 dB PDL, 30 ps DGD
     - CMA 2 undecided of 158,208 bits over 1,236 beats, RDE none wrong of 131,584 bits over
       1,028 beats, clean link under DD
     - 1e-3 under CMA, 1e-4 under RDE, clean under DD
     - ``make test`` (adapt_blind)
   * - X and Y one and two symbols apart
     - clean link under DD
     -
     - ``make test`` (adapt_align)
   * - DD tracking of 500 krad/s SOP rotation
     - clean link, 3.33 rad turned
     -
     - ``make test`` (adapt_sop_track)
   * - COG steer under DGD and PDL
     - tap centre 7.002 (spread 0.006), steer -104 (spread 19), Farrow phase peak 21 of 512
     - settles, no clamp
     - ``make test`` (adapt_cog)
   * - Frequency sweep of 5 GHz
     - worst error 0.0130 rad per symbol, 0 bit errors
     - 0.0155
     - ``make test`` (foe_sweep)
   * - FOE_INC_MON at +1 GHz, KI_SHIFT 10
     - 0.00001 rad per symbol off
     - 0.00294 (interface specification)
     - ``make test`` (monitors)
   * - Phase slips at P = 128, the same four bursts
     - errors end exactly at the due point, two slips counted per burst, 0 chain mismatches
     - within the kd_cpr note's bound
     - ``make test`` (top128 phase_slip:chain)
   * - kd_cpr unit test at P = 128, every scenario including forced pilot slips under the four reference maps and corner training
     - bit for bit against the model, 8 corrections per slip scenario, no block a quarter turn off outside the correction time, 84 training windows per run within limit
     -
     - ``make unit128`` (kd_cpr default)
   * - SNR estimate, QPSK and 16QAM at 8 to 20 dB, seeds 1 to 5
     - lock held at every point, QPSK 7.78 to 19.07 dB, 16QAM 6.89 to 19.12 dB; at 8 dB QPSK 7.78 to 8.78 dB and 16QAM 6.89 to 8.52 dB
     - -2.0 to +0.8 dB
     - ``make top16 SEED=1`` to ``SEED=5`` (snr_estimate)
   * - Pilot noise estimates of the double-precision receiver, P = 16, static taps, 2^22 symbols per polarization
     - 16QAM at 8 dB: corner 6.55, radial 8.05, design 7.49 dB; elsewhere the design within 0.01 dB of the corner estimate
     -
     - ``make snr_model``
   * - Pilot turns of the double-precision receiver at 8 dB, P = 16, per group of 64 pilots
     - 16QAM: 9.22 and 9.56 changes and 1.35 and 1.40 lone pilots (largest 23 and 9); QPSK: 1.75 and 1.81 changes, 0.88 and 0.91 lone pilots (largest 12 and 7)
     -
     - ``make snr_model``
   * - Wrong link in lock (polarizations swapped), QPSK and 16QAM
     - lock lost 627 clocks after the swap, relock 2,474 clocks later
     - 921 clocks
     - ``make test`` (frame_wrong_link, frame_wrong_link:qam)
   * - Noise estimate arithmetic, 200 superframes of pilots (half with up to 20 degrees RMS phase error), 400 random and 36 limit cases, and kd_frame_pilot at the symbol clamp over 252 and 444 pilots
     - every scale and SNR within 0.1 % plus one LSB below the formula, sums exact over a superframe, saturated and not clean over 444 pilots
     -
     - ``make test`` (unit kd_frame_noise)
   * - DGD engine against 300 random tap sets built from a known DGD, rows moved by whole symbols and undone by the aligner settings
     - worst error 0.0050 T
     - 0.025 T
     - ``make test`` (unit kd_dgd)
   * - DGD engine on the double-precision receiver's taps adapted on 1.475 T, under CMA and DD
     - 1.4936 T and 1.4875 T
     - 0.025 T
     - ``make test`` (unit kd_dgd)
   * - DGD monitor at P = 16 on the taps of blind CMA and then DD, 1.475 T (240 ps), random SOP
     - 241.5 to 241.9 ps under CMA, 240.8 to 241.0 ps under DD, settle check met on seeds 1 to 4
     - none stated (test limit 0.025 T, 4.1 ps)
     - ``make test`` (adapt_dgd)
   * - DGD monitor on the static taps of a one-symbol DGD
     - 162.5 ps against 162.8 ps
     - none stated (test limit 0.025 T, 4.1 ps)
     - ``make test`` (monitors)
   * - DGD monitor at P = 128 on the taps of blind CMA and then DD, 30 ps DGD, random SOP
     - 29.7 to 29.8 ps under CMA and under DD, settle check met at the 12th read (1.95 %)
     - none stated (test limit 0.025 T, 0.51 ps)
     - ``make test`` (top128 adapt_dgd)
   * - Timing lock from reset
     - 326 clocks
     - 512 (sequencer bound)
     - ``make test`` (timing_lock_time)
   * - Timing loop at P = 16, QPSK at 9 dB from +20 ppm, 2^20 symbols per polarization, kd_timing unit bench
     - lock at clock 379, no loss of lock, sampling phase within 0.091 T/2
     - lock within 512, no loss
     - ``make test`` (unit kd_timing low_snr)
   * - Timing loop at P = 128, QPSK at 9 dB from +20 ppm, 12,000 clocks, kd_timing unit bench
     - lock at clock 378, no loss of lock, sampling phase within 0.151 T/2
     -
     - ``make unit128`` (kd_timing low_snr)
   * - Timing at P = 128 on static taps over 2^20 symbols per polarization, QPSK at 7.33 dB
     - TIMING_LOCKED in 122 of 122 polls, no loss of lock, sampling phase -0.041 to +0.017 symbols, BER 1.24e-2
     - phase within +/-0.5 symbol, BER at most 2.0e-2 (twice theory)
     - ``make test`` (top128 timing_low_snr)
   * - The same with 16QAM at 13.903 dB, counted from two superframes after lock
     - TIMING_LOCKED in 122 of 122 polls, no loss of lock, sampling phase -0.003 to +0.021 symbols (BER under Accuracy and tracking)
     - phase within +/-0.5 symbol, BER at most 1.1e-2
     - ``make test`` (top128 timing_low_snr:qam)
   * - kd_cdcomp twiddle slices against the twiddle table, all 256 indices in both directions
     - 10,239,488 outputs, 0 errors
     -
     - ``make test`` (unit kd_cdcomp_twiddle)
   * - Blind CD scan time
     - 878 clocks
     - 1,024 clocks
     - ``make test`` (unit kd_cdcomp)
   * - Every LLR of smoke_qpsk, smoke_16qam, acq_time case 1 and phase_slip at P = 128 against the chained bit-exact models
     - 0 mismatches
     - 0
     - ``make test`` (top128 entries with ``chain``)

Open points and weaknesses
--------------------------

Each known issue of the README has one line there and its explanation here. Failing tests stay in
the suite and in ``KNOWN_FAIL``.

Accuracy and tracking
~~~~~~~~~~~~~~~~~~~~~

The accuracy and tracking targets are set at the Es/N0 where the double-precision model gives
DP-16QAM a BER of 1.0e-2. The testbench takes it from the model at run time
(``kd_model_esn0_for_ber``), which gives 13.903 dB as ``make theory`` does. accuracy,
accuracy_adapt, ber_16qam, timing_low_snr:qam, acq_accuracy, acq_foe_load and the tracking tests
run there unless ``+esn0=`` is given. Each BER counts data bits from the LLR signs, and a zero LLR
(an erasure) counts as half an error. Software writes LLR.SCALE for 4 steps per nat from the
channel noise, with MODE.LLR_SCALE_AUTO at 0. The table was read on seed 1 before the FOE retry,
the energy floor of kd_frame and the locked length of the timing lock filter, from
``make top128`` narrowed to the P = 128 entries and ``make top16`` narrowed to ber_16qam.

.. list-table:: BER at 13.903 dB, seed 1
   :header-rows: 1

   * - Test
     - BER
     - Target
     - Result
   * - top128 accuracy:fo_ghz=0 (static taps)
     - 1.1546e-2
     - 1.1e-2
     - fail
   * - top128 accuracy:fo_ghz=2.5 (static taps)
     - 1.6093e-2
     - 1.1e-2
     - fail
   * - top128 accuracy_adapt:fo_ghz=0
     - 1.3391e-2, DD with lock in 1,229 clocks, no reacquisition
     - 1.1e-2
     - fail
   * - top128 accuracy_adapt:fo_ghz=2.5
     - 1.3415e-2, DD with lock in 1,229 clocks, no reacquisition
     - 1.1e-2
     - fail
   * - top128 timing_low_snr:qam
     - 1.1546e-2, TIMING_LOCKED in 122 of 122 polls
     - 1.1e-2
     - fail
   * - top16 ber_16qam (2^17 symbols per polarization)
     - 1.1971e-2
     - 1.1e-2
     - fail
   * - top128 tracking (random draw)
     - 1.3379e-2, 2 slips corrected, none uncorrected, no loss of lock
     - 1.3e-2, no uncorrected slip
     - fail
   * - top128 tracking:worst
     - 1.3686e-2, no slip, no loss of lock
     - 1.3e-2, no uncorrected slip
     - fail
   * - top128 tracking:worst:reverse
     - 1.4402e-2 (not judged), 3 slips corrected, none uncorrected, no loss of lock
     - no uncorrected slip
     - pass

The P = 128 counts are 2^20 symbols per polarization. Every failing entry is in ``KNOWN_FAIL``.
acq_accuracy (DD with lock in 2,410 to 2,635 clocks, no reacquisition) and acq_foe_load (load
error 0.00003 rad per symbol) pass at this Es/N0.

On seeds 2 and 3 (``make seeds`` narrowed with SEEDS and SEED_TESTS, on the same tree) every run
misses as well. accuracy_adapt reads 1.3416e-2 and 1.3350e-2 at 0 Hz, 1.3399e-2 and 1.3287e-2
at +2.5 GHz and 1.3232e-2 and 1.3269e-2 at -2.5 GHz, with DD and lock in 1,229 clocks (1,355 at
0 Hz on seed 2) and no reacquisition. tracking reads 1.4082e-2 and 1.3638e-2 and tracking:worst
1.3749e-2 and 1.3771e-2, with no uncorrected slip and no loss of lock. Seeds 4 and 5 have not been
run at 13.903 dB.

- Neither target is met. The same-algorithm receiver reads 1.145e-2 at 13.90 dB (Loss split at
  the static accuracy figure) and reaches 1.0e-2 only at 14.098 dB with static taps and at
  14.323 dB with adaptation (``make accuracy``), 0.20 and 0.42 dB above the model. The loss
  therefore lies in the algorithm, and the fixed-point path adds about 1 % to it. Meeting the
  targets needs a change to the RTL algorithm.
- The adaptive test reads 16 % above the static one at 0 Hz, close to the 20 % that the 0.22 dB
  between the two same-algorithm figures gives on the theory curve. timing_low_snr:qam runs the
  stimulus of accuracy:fo_ghz=0 and reads the same BER.
- ``accuracy:fo_ghz=2.5`` misses by far more than the others, because static MMSE taps do not
  take up the image of the roll-off edge. The same-algorithm receiver with the same taps also
  misses at +2.5 GHz (1.64e-2 and 1.38e-2 on seeds 1 and 2 at 14.12 dB, on an earlier tree).
  With adaptation the +2.5 GHz figure is within 0.2 % of the 0 Hz one.
- The tracking BER rises with the part of the SOP rotation that mixes the two outputs (Tracking
  and the SOP draw), so tracking:worst, which turns the SOP about S2 of the outputs, reads above
  the random draw. The reversal is judged on lock and slips only (Tracking at the worst SOP
  orientation).
- The tap rate carries its own leak (RATE_LEAK), so it halves the lag of the first-order update on
  a rotation at constant rate instead of removing it (kd_adapt note). Without the leak the common
  phase of each row drifted under DD and ``adapt_dgd`` failed its settle check.
- ber_16qam runs the reduced build, whose six-pair timing detector costs about 4 % of BER against
  P = 128 in the same-algorithm receiver (1.0431e-2 against 1.0025e-2 at 14.098 dB on seed 1,
  ``make loss``). Only seed 1 has been run at 13.903 dB.
- ``top128:adapt_dgd`` and ``accuracy_adapt:fo_ghz=-2.5`` on seed 2 at 14.323 dB failed the lock
  burst check while LOCKED rose on the initial quadrant alone: a quarter-turn unwrap slip between
  the training that gave the quadrant and its pulse, and in adapt_dgd a lock confirmed under
  manual CMA before the equalizer settled (Words after lock). With the pilot run adapt_dgd passes
  (worst 1 of 512); the accuracy_adapt seed was not run again.

Acquisition
~~~~~~~~~~~

The acquisition tests run the sequencer from its launch, and each judges the rise of LOCKED at
the port against STATUS.ACQUIRED and one pilot run (Words after lock). Their checks are given in
the test list above.

- acq_time checks DD mode and the rise of LOCKED within 4,096 clocks of the launch in cases 0
  to 3, and case 0 again at its worst superframe phase (``acq_time:case=0:worst_phase``). The
  worst phase is searched at the conditions of case 0 only, and cases 1 to 3 run at their fixed
  phases. The search needs the timing loop to stand still in the CD scan. With the loop running
  through the scan, its probe acquisitions found no phase at which the training is missed.
- acq_random checks the same target on one random link per seed (``make seeds
  SEED_TESTS=acq_random``), and ``make test`` keeps draws 8, 10 and 36. On draws 8 and 10 the
  first training finds both outputs on one polarization and reinitializes the Y row, so they
  check the mirror source (kd_adapt note). Over seeds 1 to 48 three draws reinitialize (8, 10
  and 12), and every draw meets the target with no reacquisition (Results in detail).
- The mirror source rests on a trace of draw 8 with the plain mirror, with temporary prints of
  kd_adapt's taps, block symbols, errors, input windows and gradients on every clock from the
  start of CMA, checked against CMA in double precision on the recorded windows.

  - The gradients and the outputs rebuilt from taps and windows matched the design to within
    rounding, and CMA in double precision from the same mirrored row took as long as the
    design, so the time went into the start of the row, not into the update.
  - The mirrored row was orthogonal to X, but its modulus spread stayed at 0.67 to 0.72 for
    every mirror point from tap 4 to tap 10, against 0.50 for X.
  - The Y row that CMA reached 1,000 clocks after the reinit was the mirrored row times one
    all-pass factor per frequency, whose phase is a parabola about the carrier (about
    170 ps/nm, twice the CD that the scan left, of the opposite sign). That parabola alone,
    applied to the mirrored row, gave a spread of 0.49 against 0.48 for the converged row.

  With the mirror source, CMA after the reinit takes 246 clocks on draw 8 and 633 on draw 10,
  where the plain mirror took 504 and never passed (``make test``, top128 acq_random).
- acq_same_pol runs four links on which CMA converges both outputs on one polarization. The
  suite keeps three noise seeds of draws 3 and 4 (``draw=3:noise=12``, ``draw=3:noise=9`` and
  ``draw=4:noise=13``) that failed with wrong words after the rise or a reacquisition from
  CD_SCAN on an earlier tree. Every acq_same_pol entry passes.
- acq_draw runs ten fixed links from the case file. Draws D to G carry a noise seed of their
  own (``noise=``), and the others run on the suite seed (1 in the table). Draws G, H, J, K and
  L also judge the first CMA visit, which must end within 1,152 clocks on a pass of the
  convergence test and a detection (``cma_bound=1152``). The noise seeds of D to G were found
  with the P = 128 Vtb on its own (``+test=acq_draw +draw=X +seed=N``) over noise seeds 1 to 5
  for D, E and G and 1 to 9 for F. The entries of D and J are in ``KNOWN_FAIL``. On both the CD
  scan leaves more than 200 ps/nm (-1,384 and -1,376 ps/nm for -1,600), which slows CMA (kd_adapt
  note, Blind convergence).

  .. list-table::
     :header-rows: 1

     * - Draw
       - Link
       - Noise
     * - D
       - -1,600 ps/nm, +2.5 GHz, 0.868
       - 4
     * - E
       - -1,600 ps/nm, +2.5 GHz, 0.907
       - 2
     * - F
       - -1,600 ps/nm, +2.5 GHz, 0.004
       - 7
     * - G
       - -1,600 ps/nm, -2.5 GHz, 0.745
       - 4
     * - H
       - -1,600 ps/nm, +2.5 GHz, 0.548
       - 1
     * - J
       - -1,600 ps/nm, -2.5 GHz, 0.415
       - 1
     * - K
       - +1,600 ps/nm, +2.5 GHz, 0.601
       - 1
     * - L
       - +1,600 ps/nm, +2.5 GHz, 0.3
       - 1
     * - M
       - -1,600 ps/nm, -2.5 GHz, 0.3
       - 1
     * - N
       - 18 dB, -1,600 ps/nm, +2.5 GHz, 0.3, no DGD, CD register +1,600, scan off, not judged
         against the target
       - 1

- acq_foe_load checks the coarse offset load against the bound of the kd_foe note on one draw,
  on which the same-algorithm receiver with the coarse offset taken from the training's
  differential correlation alone loaded it up to 1.6e-2 rad per symbol off. That correlation
  picks up the other polarization's training while CMA still mixes the outputs, so the coarse
  offset takes its fine part from the correlation of the two training halves (kd_frame note).
  Over 591 SOP draws of the same-algorithm receiver this brings the largest load error from
  1.68e-2 to 1.9e-3 rad per symbol. The result is right only while the differential
  correlation is within 0.0245 rad per symbol of the offset, and the largest error of that
  correlation seen in the model is 1.68e-2. No test reproduces a bad load in the design.
- ``make seeds`` has run acq_random on seeds 1 to 48 on the present tree, and no other entry.
- The lock burst check judges the first 64 clocks after each rise of LOCKED, so a turned
  polarization that starts later after lock is left to the BER tests (Words after lock).
- The lock burst check judges each beat on its own against a limit of at least an eighth of
  the bits, so at 20 dB, where noise leaves 0 or 1 of 64 bits wrong, a beat with 7 wrong passes,
  and a polarization with 3 % of its bits wrong at random over the whole window passes with
  a probability of 0.96. Zero LLRs in a locked beat never count, and lock_dgd and
  lock_tracking measure no words after the window.
- The reduced build resets the timing loop to KP_SHIFT 6 and KI_SHIFT 9 (kd_timing note). The
  loop holds word 0 through the 879 clocks of the scan, and at +20 ppm the sampling phase drifts
  by about 0.56 T/2 in that time, so TIMING starts from any phase. With KP_SHIFT 7 and KI_SHIFT
  10, a start near -0.4 T/2 drove the integrator to about -210 during pull-in, against the +336
  that cancels the clock. The phase then sat at 0.11 to 0.17 T/2, above the 0.1 T/2 lock
  threshold, while the integrator recovered with a time constant of 512 updates, and TIMING
  mostly ended on its 512-clock bound. In ``make timing_sop``'s model run by hand (``--scan --p
  16``, 64 initial phases on seeds 1 to 4, four SOPs), the first lock after the scan comes at
  worst 475 to 486 clocks at 20 dB and 497 to 523 clocks at 13.903 dB, against 797 to 823 at
  13.903 dB with the earlier reset.
- At P = 16 the final CD set of the scan restarts the loop about 40 clocks after TIMING begins,
  because the restart waits for the last detector window with bins of the last hypothesis (36
  clocks at P = 16). Those clocks are lost from the TIMING bound.
- In the double-precision receiver some SOPs near a polar angle of 90 degrees leave one equalizer
  output broken after CMA (MER about 3 dB, BER near 0.2), for example seed 331 at -2.5 GHz with the
  SOP at 90.88 and 310.49 degrees and a hold of 1,200 clocks. It is an adaptation problem and does
  not depend on the coarse load. The design has not been run on that draw.
- The same-algorithm receiver was run once at the SOP and offset of seed 3, case 3 (P = 128,
  +2.5 GHz, SOP at 91.3 and 350.3 degrees, 14.323 dB, its own seed 3 and no CD, so not the
  testbench draw) with ``accuracy_check --p 128 --seed 3 --fo-ghz 2.5 --sop 91.3,350.3 --esn0
  14.323 --symbols 65536``. It acquired at clock 1,539 after one reacquisition and then read an
  MER of 0.78 dB, a BER of 0.35 and 663 slips with the swap flag set. The receiver fails near this
  SOP as well, so we take the cause to lie in the adaptation algorithm rather than in the RTL. We
  did not trace the design run (CMA rows, coarse load or training detection).
- The start spike follows the power ripple of the two T/2 parities. Near 1.5 symbols of DGD the
  ripple fades and the choice is arbitrary, so CMA can run long there. The spike only ever moves
  towards tap 0, and no top-level test checks the verdict directly.
- The convergence test's 16QAM limit (0.53 of the mean) comes from a model of the test on random
  symbols with Gaussian noise. Below about 11 dB a converged 16QAM output rarely passes it, and
  the CMA visit then ends on its bound with a reacquisition. The same-algorithm receiver models
  the test and records its first pass, but does not open detection on it, and ``make accuracy``
  runs it with a 2,048-clock CMA hold, so its acquisition differs from the design's.

Adaptation and monitors
~~~~~~~~~~~~~~~~~~~~~~~

- With the tap rate, the taps of ``adapt_dgd`` keep moving 2 to 8 % per 1,024 clocks under DD,
  and they meet the 2 % limit only at the 14th of 16 reads at P = 16 (1.69 %) and the 11th at
  P = 128 (1.91 %), because the rate lets the common phase of each row drift. In ``adapt_cog``
  the COG term reads 130 with a spread of 113 against -104 and 19 with the first-order update.
  The test passes and the cause has not been traced.
- ``adapt_dgd`` meets its CMA settle check (2 % per 1,024 clocks) only since the CMA gear shift,
  and only at the 9th to 12th of its 16 reads, at 1.83 to 1.99 % at P = 16 and 1.95 % at
  P = 128. What is left is the slow settling of taps that only the leakage holds (kd_adapt note).
  After the gear, MU_CMA_TRACK 8 gives a time constant of about 1,250 clocks in 16QAM, too slow
  to follow fast SOP changes in a long CMA run, and after about 20,000 clocks of 16QAM CMA the COG
  steer walks to its clamp in the same-algorithm receiver.
- The kd_dgd note's bound for near-singular tap sets (within 0.4 T at 5/3 T) is not a bound. A
  random draw read 2.34 T at 0.448 T. The aligner settings are paired with the taps up to four
  clocks early after a first confirmation.
- foe_offset samples FOE_INC_MON every 256 clocks, so its 256 measured beats at P = 128 give one
  sample of the tracking error.
- adapt_cog uses a DGD and PDL channel as a stand-in for a static detector bias, which gives a
  weak steer. Most top-level results are from one seed.
- The end of CMA clears the tap rates when the first word outside CMA reaches the gradient
  stage, because a clear at the decision let the CMA words in the loop rebuild the rate, which
  drove one output into the low-gain equilibrium of 16QAM DD on 5 of 44 P = 16 acq_accuracy runs
  (cases 0 to 3, draws 100 to 110). The clears of a software load, a start move and a reinit
  still come at once, with words of the old set in the loop, and only the end of CMA was traced.

CD scan and timing loop
~~~~~~~~~~~~~~~~~~~~~~~

- The CD scan has an RMS error of about 70 ps/nm at P = 128 in a floating-point model of its
  metric, and its results in the acquisition runs were 1,568, 1,592, 1,616, -1,464, -1,536 and
  -1,584 ps/nm against +/-1,600, and 1,544 to 1,584 and -1,376 to -1,528 on acq_draw D, G, H,
  J, K and L. Every one of those at -1,600 came back less negative, and D and J (216 and
  224 ps/nm off) exceed the kd_cdcomp note's largest estimated error of 187. At P = 16 the
  metric is flat and the result is noise.
- The clock tone of the timing detector does not depend on the SOP. The detector takes the angle
  of the determinant of the 2 x 2 cyclic correlation, and a Jones rotation ahead of or behind
  the DGD scales that determinant by a unit factor only, so the clock tone cannot cancel between
  the principal states. The plain Godard sum (the trace)
  does cancel near 1.5 T of DGD, but at every SOP, because the two transmitted polarizations
  load the principal states in complementary shares. The determinant thus already recovers what
  per-polarization detectors combined without cancellation, or a sum over polarization-rotated
  copies, would recover.
- ``make timing_sop`` runs the bit-exact kd_ingest, kd_cdcomp and kd_timing models on the channel
  model at P = 128 with 30 ps of DGD, -1,600 ps/nm and -2.5 GHz, in 16QAM at 16 dB. With the
  clock held at 16 phases, the SOP of seed 18, initial SOPs at polar angles 0, 45 and 90 degrees
  and the same channel without DGD gave coherent determinant tones within 1.2 % of each other.
  The mean error rose with the sampling phase at 0.997 to 1.007 of full gain at the lock point,
  and the unit phasors of the error averaged to a length of 0.976 to 0.977. The trace read 0.164
  to 0.172 of the determinant tone at every SOP with 30 ps and 2.03 without DGD. The SOP of the
  accuracy corner (94.2 and 111.5 degrees) at 14.323 dB read a gain of 1.009 and a length of
  0.968.
- The timing loop stands still through CD_SCAN, because it runs on TIMING_ENABLE and the
  sequencer's ``timing_track`` together (kd_timing note). A loop left running there sees a clock
  tone on each CD hypothesis. The last fine hypothesis stays in use for about 55 clocks, long
  enough for the loop to drive the control word far from zero, and the restart on the final set
  clears the loop registers but not the detector words of the next loop delay, which were
  sampled under that word. The loop can then overshoot, and slip one T/2 turn before it locks.
  Stopped, it enters TIMING with the word at 0 from the restart at the start of the attempt.
- In ``make timing_sop`` the scan starts from 64 initial phases on seeds 1 to 4 in six cases (the
  five above and the accuracy corner), with the loop stopped until TIMING as under the
  sequencer. The first lock came at a median of 327 to 332 clocks into TIMING and at worst 409,
  which leaves 103 clocks of the 512-clock TIMING bound unused.
- In the design, acq_random spent 266 to 395 clocks in each of its 48 TIMING visits over seeds 1
  to 48, with no TIMING bound miss and no reacquisition (``make seeds SEEDS="1 ... 48"
  SEED_TESTS=acq_random``, P = 128).
- At 7.33 dB in QPSK the late first locks come from noise and not from the SOP. In
  ``make timing_sop`` the error phasors averaged to a length of 0.834 to 0.841 at every SOP and
  without DGD. Restarted from +20 ppm at 8 phases on seeds 1 to 12, the loop first locked after
  512 clocks in 45 to 54 of 96 runs at each SOP and in 47 of 96 without DGD.
- At P = 128 the timing loop was seen to lose lock near clock 9,000 to 10,000 at 9 dB in probe
  runs. The cause was the kd_timing unit bench's transmitter, which ran out of symbols after 2^20
  of them. With the transmitter continued, seeds 21 (the one ``make unit128`` runs) and 1 held
  lock over 12,000 clocks at 9 dB. At the Es/N0 of a 1.0e-2 BER (QPSK at 7.33 dB, 16QAM at
  13.903 dB) ``timing_low_snr`` held TIMING_LOCKED at every poll over 2^20 symbols per polarization
  at P = 128 on the suite's seed. Other seeds have not been run. At 7.33 dB and P = 128, closed
  loops around the bit-exact models held lock in every run, but the first lock came after the
  512-clock TIMING bound in three of nine runs (kd_timing note).
- At P = 16 and 9 dB the kd_timing ``low_snr`` case passes on its seed. Over seeds 1 to 60 of the
  RTL unit testbench, run by hand, no seed loses lock, and seed 47 fails the case because it first
  locks at clock 801 (kd_timing note). At 7.33 dB ``timing_step_low_snr`` held lock in draws 1
  to 10, run by hand (the suite runs draw 1). Only below P = 128 does the locked length of the
  lock filter differ from its unlocked length, and a Yosys equivalence check, run by hand, found
  ``kd_timing_loop`` at P = 128 equal to a loop with a single 32-update lock filter. The tapered partner bin of the reduced build is not
  used at P = 32, where plain pairing gives 0.064 and 0.098 T/2 of detector noise at the two lock
  points, because that build has never run.

Frame and phase search
~~~~~~~~~~~~~~~~~~~~~~

- The kd_frame pilot check counts turn changes in QPSK (limit 16 per 64 pilots, from reasoning
  about error rates) and lone pilots, whose turn differs from both neighbours, in 16QAM (limit 15,
  from a binomial model at twice the double-precision receiver's lone-pilot rate at 8 dB, kd_frame
  note). Lone pilots cluster more than the model assumes (up to 8 in a group on the design's own
  pilots, against means of 1.2 to 2.6). A conjugated 16QAM link gives 17 to 20 lone pilots per
  group in the kd_frame unit test, so it is refused by a small margin. At P = 128 a confirmation
  counts only one pilot group.
- The kd_frame unit test's ``qpsk_20db`` case at P = 128 read an output scale 0.01 LSB above the
  note's formula, because the mantissa of the noise estimate is truncated. The second Newton step
  now takes a margin for it (kd_frame note), and the kd_frame_noise unit test checks the bound.
  The P = 128 kd_frame unit test, built by hand (``make build/unit128/kd_frame/Vtb``) and not part
  of ``make test``, passes after the pilot sums were made to close together (SNR 19.74 to
  20.11 dB at 20 dB). It was not run on the tree before that fix, where the corner and energy sums
  of the next window overwrote the finished ones at P = 64 and above before the estimate read them.
- In 16QAM at 8 dB the phase search slips about 16 times per superframe and output, and kd_cpr
  turns each back on the second agreeing pilot. The design's pilots change turn 10.3 to 13.1 times
  per group of 64 against 9.2 and 9.6 in the double-precision receiver (``make snr_model``), which
  used to drop lock on seeds 2 to 5 and is why the 16QAM check counts lone pilots. The higher rate
  comes from the test and not from the phase search: snr_estimate loads its static taps for 20 dB
  and then steps to 8 dB, so the constellation reaches kd_cpr about 8 % below the grid. The
  bit-exact data path gives 10.75 to 11.77 changes with taps for 20 dB and 8.98 and 9.12 with taps
  for 8 dB (kd_frame note).
- A conjugated 16QAM link passes a pilot group for both outputs at 16 of the 252 starts, and no
  two passing groups are adjacent (kd_frame note). It is refused by any confirmation that counts
  two groups, but at P = 128 a confirmation counts one group, so such a link can pass CONFIRM at
  about 5 to 10 % of alignments before it is lost. Without noise it is lost within three groups
  once locked. With noise no bound is established, because its groups are over the limit by a
  small margin. Probe runs at P = 16 with the change moved over a superframe (14.1 to 25 dB)
  lost lock 595 to 835 clocks after it, within the 921 of frame_wrong_link (kd_frame note,
  Limits of the pilot check), and lower Es/N0 has not been run.
- ``phase_slip`` took the span of wrong bits per output beat, which at P = 128 holds 128 symbols
  and two pilots, so it failed there on the test's own accounting, and every burst landed on a
  pilot. It now takes the span per symbol and places its bursts 1, 24 and 47 symbols after a
  pilot, and at P = 128 it runs with the chain check on kd_cpr's corrections.
- LOCKED falls on the first word that reaches kd_demap after kd_frame drops lock, so up to six
  beats that were already past that point leave with LOCKED high (interface specification, Lock
  indication). LOCKED rises on the first word that carries the initial quadrant, and no test
  drops lock between kd_frame's lock and that word, which only the bound checker covers.

Registers and control
~~~~~~~~~~~~~~~~~~~~~

- The register read returns every hardware-set register (STATUS, IRQ_STATUS, monitors, counters
  and acquisition times) as it was in the clock before the access (register map).
- kd_ctrl registers every APB decode, read word, write strobe and command in the clock before the
  transfer completes, and every one of these flops is reset. A transfer whose setup phase falls in
  reset, or whose access phase is held across it, gets one wait state after the release
  (interface specification, Clock and reset).

Layout and netlists
~~~~~~~~~~~~~~~~~~~

- Layout (``make pnr``) has passed on 45 slice bodies and on kd_lock at P = 16 (README table).
  No other unit and no rest of a split unit has been laid out whole, and the other parameter
  sets of the parameterised slices have not been run. The 8 rows that predate the present port
  model (the kd_cdcomp rows and kd_timing_farrow_sample) have not been rerun with it. The run
  plan and the open points are under Layout.
- With the port delays taken from the clock at one of the module's own flops, kd_timing_ted_tree
  passes. kd_adapt_window still misses hold by -10.8 ps after 4,004 repair buffers, on the
  register files' write-data pins, with the wide macro halo and 15 % utilization (best of two
  attempts). kd_ctrl_capture passed clock tree synthesis and global routing with the wide halo at
  25 % utilization (+420.2 ps setup, +0.1 ps hold), and its detailed routing reached 11.5 GB and
  was stopped for lack of memory. It has not been run with the committed 15 %.
- The RAM wrappers build from the ASAP7 RAM macros (``fakeram7_256x256``,
  ``fakeregfile_64x64``, tiled) in ``make pnr`` only. Every other build and every test uses their
  behavioural models, because the macros have no usable simulation models, so the macro body is
  never simulated. The macro libraries have one corner and are timed as they are at WC and BC
  (see RAM macros).
- ``make pnr SLICES=`` lays out the rest of a split unit with its slices as abstract views.
  kd_demap's rest synthesizes that way (9,884 cells and 32 kd_demap_symbol abstracts) but has not
  been laid out. kd_mimo_symbol is now its 30 tap products, its adder tree (kd_mimo_tree) and its clamp
  (kd_mimo_clamp) as slices, and its rest has not been laid out. A slice with several parameter sets
  cannot be taken as an abstract yet.
- No netlist has run a top-level test, because the whole design is far past what Verilator and
  Icarus take as a netlist. The yosys netlists of kd_dgd, kd_ctrl and kd_demap and the
  routed kd_demap_symbol inside kd_demap pass the X test and their unit tests with transcripts identical
  to the RTL runs (``make netlist``). The other units have not been run as netlists. The X test
  checks every flop, and 138 flops without a reset are excepted with the reasons under Netlist
  tests. In Verilator the netlists run on our own models of the two flop cells that synthesis
  uses, because the PDK's table models do not act as registers there.

Testbench and flow
~~~~~~~~~~~~~~~~~~

- The bit-exact chain check compares every LLR in the P = 16 tests and in four P = 128 tests. It
  takes the outputs of kd_frame, kd_adapt and kd_ctrl from the design. The CD scan is modelled in
  the chain from the kd_cdcomp note and is checked against the design in acq_time case 1 at
  P = 128.
- The mutant table holds 55 rows, 28 in control and 27 in data logic. Rows 2, 8 and 17 left it
  because their lines are gone, and rows 18, 22 to 25 and 30 follow their statements into the
  kd_cdcomp and kd_frame slice modules (see Rows that moved or left). Rows 32, 49, 53 and 54 are
  proved equivalent with eqy at P = 16. Rows 19 and 42 are waived, which is the most allowed, and
  neither is proved (reasons in the table).
- ``make mutants`` fails before building anything if a row's line no longer holds its old text.
  The message names the row, its file and line, the table's old text and the text now on the
  line.
- Coverage leaves out the unit tests of ``KNOWN_FAIL``, because a failing test stops before it
  writes its data. The P = 16 top-level tests of ``KNOWN_FAIL`` are left out for the same reason.
- The testbench lint of ``make lint`` elaborates each of the 26 testbench tops in a Verilator run
  of its own, one make target each (``lint-<top>``), so the tops run side by side. In one loop
  they took 6 min 41 s and at most 1.55 GB (``tb_top``, 3 min 56 s) on a lightly loaded 8-core
  machine, and tb_kd_cpr alone now takes 27 s (``make lint-tb_kd_cpr``).
- The testbench lint waives rules on named files only, each with its reason in
  ``dv/tb_lint.vlt``. Width changes are still waived per file for the top-level testbench and four
  of its test includes and for the kd_cpr, kd_ctrl, kd_frame and kd_timing unit testbenches.
  Partly read variables are waived only as 'Bits of' messages, so a variable that is never read is
  reported.
- Verilator 5.052, elaborating several tops in one run, gives a module that one top uses with
  default parameters and another with its own the default parameters below it in both. The
  testbench lint therefore runs once per top, and ``kd_cpr_unwrap_props_checker`` fails if its
  BLOCKS differs from that of the instance it is bound to. The simulation builds elaborate one top
  each and check every block (a scratch fault in block 2 was caught). SymbiYosys reads the bind
  through slang with the BLOCKS of each task.
- We listed the outputs of every unit testbench from the port lists of the units it holds and
  read each testbench line that uses them. Every output is compared with an expected value
  except these:

  * kd_frame_noise leaves the three stage-3 outputs of kd_frame_pilot
    (``pilot_frame_present_s3``, ``pilot_frame_turn_s3`` and ``pilot_frame_clean_s3``)
    unchecked, because no note specifies them. They stay inside kd_frame, and the kd_frame unit
    test sees them only through the outputs of kd_frame.
  * kd_frame_noise takes ``noise_frame_done`` as a result strobe within 22 clocks and does not
    check its cycle, which no note gives.
  * kd_timing checks ``timing_cdcomp_metric_valid`` only through the number of metric words in
    open loop. No window that holds a word that is not clean is driven while the metric is
    compared, so a valid bit raised on such a window would pass.
  * In the kd_mimo testbench adaptation stays off, so kd_adapt's COG, reinit and saturation
    outputs are checked only to stay at zero. The kd_adapt unit test compares them with its
    model.
  * The fields of kd_ctrl's ``ctrl_all_cfg`` and ``ctrl_all_seq`` were not audited one by one.
