kd_frame
========

kd_frame finds the superframe on the two equalizer outputs, keeps the superframe position of
the MIMO output word, and decides lock. It watches the MIMO output (``mimo_frame_data``) and
the phase-search output (``cpr_frame_data``) and drives positions, the aligner setting, the
coarse frequency offset, the reference map and the initial quadrant back into the path. It also
measures the noise on the known symbols, from which it sets the LLR scale and the SNR monitor.
It sits beside the data path and adds no cycle to it.

Acquisition runs in three steps on each output separately:

- A sliding autocorrelation between the two 128-symbol training halves gives a coarse start.
  It is blind to frequency offset, SOP, swap and conjugation.
- At the next training, a differential correlation against four references (X, Y, conj X,
  conj Y) over +/-8 symbols around the coarse start gives the exact start, the swap and the
  conjugation, and the coarse frequency offset. This is the first lock confirmation.
- The training after that, correlated the same way at the expected start, is the second
  confirmation, and lock is declared.

The autocorrelation has a flat top. In QPSK the symbol just before the training matches the
last symbol of the first half one time in four, and the window one symbol early then scores
exactly as high as the true one. We therefore use the autocorrelation only as a coarse
position. The differential correlation has no such ambiguity, because one symbol early it
compares every symbol with its neighbour's reference.

Quantized symbols
-----------------

Both searches work on a 6-bit copy of every MIMO output symbol, per component:

``zq = sat((z + 32) >>> 6)``, saturated to [-32, 31].

QPSK decisions (+/-512) become +/-8 and 16QAM corners (+/-768) become +/-12. We round rather
than truncate, because a floor bias distorts a rotated constellation unevenly and shows up as a
frequency error of about 0.004 rad/symbol. A word with ``valid`` low enters as zeros. A word
counts as clean when ``valid`` and ``clean`` are both high and ``ctrl_all_seq.freeze`` is low.

Training detection
------------------

For symbol n of one output we form

- ``d(n) = zq(n) conj(zq(n-128))``, each component at most 2048 in magnitude,
- ``C(n) = sum d(i)`` for i = n-127 .. n, the correlation of the two halves when n is the last
  training symbol,
- ``E(n) = sum |zq(i)|^2`` for i = n-255 .. n, the energy of both halves.

All products use three real multiplies (``k1 = br(ar + ai)``, ``k2 = ar(-bi - br)``,
``k3 = ai(br - bi)``, real part ``k1 - k3``, imaginary part ``k1 + k2``).

The sums run in 22-bit two's complement, modulo 2^22. Per lane the update is
``d(n) - d(n-128)`` and ``|zq(n)|^2 - |zq(n-256)|^2``. An inclusive prefix sum across the P
lanes (Hillis-Steele, registered after every two levels) turns the updates into the window
values at every lane, and a carry register adds the value at lane P-1 of the previous word.
``d(n-128)`` is recomputed from ``zq(n-128)`` and ``zq(n-256)``, so only the quantized symbols
are stored. Two ``kd_ram_1r1w`` delay lines per output, 12P bits wide, hold them. They are 256/P
and 512/P words deep and are read 128/P and 256/P words back (9,216 bits per output). Words from before
the first write after reset read as zero on both sides of the sums, so the sums stay exact.

The test per position is

``16 (Cr'^2 + Ci'^2) >= E'^2`` and ``E' >= 64``, with ``Cr' = Cr >>> 5``, ``Ci' = Ci >>> 5``
(15-bit signed) and ``E' = E >> 5`` (15-bit unsigned),

which is a normalized correlation ``|C| / (E/2)`` of at least 1/2 in a window whose energy is at
least 2,048 (a mean ``|zq|^2`` of 8). The squares take a stage of their own, and the floor
compare is registered beside them. Random data reaches 1/2 with a probability near ``exp(-32)``
per position. A position also needs the word holding n and the 256/P words before it to be
clean.

The energy floor keeps a window without signal from passing. With all-zero symbols both sides of
the correlation test are 0, and close to zero the truncated sums alone can pass it (``Cr' = -1``
for every ``Cr`` from -32 to -1). The floor is 12 dB under a QPSK training (mean ``|zq|^2`` of
128), and at the floor one truncation step is 1/16 of the smallest ``|C'|`` that passes.

Peak rule:

- The first word with a position over the threshold opens a peak window. The window holds that
  word and the next 128/P words.
- The peak is the over-threshold position with the largest ``Cr'^2 + Ci'^2`` in the window.
  Within a word the lowest lane wins a tie, and a later word replaces the peak only when it is
  strictly larger.
- The coarse start is the peak position minus 255. After a report the detector ignores
  crossings for 256/P words, because the far slope of the same peak stays over threshold for up
  to 64 positions.

While searching, both outputs must report. A report is kept for 128/P + 2 words. When both are
held and their coarse starts differ by at most 8 symbols (modulo 16,384), the fine search is
armed on each output around its own coarse start. Otherwise both reports are dropped. The
search listens only while ``ctrl_all_seq.frame_search`` is high.

All positions in the unit are kept in a free-running 14-bit stream count (lane 0 of the word
at the MIMO output, +P every clock from reset), so a start found in one superframe is expected
at the same count in the next.

Fine search
-----------

For an expected start c the unit correlates 272 symbols, from c - 8 to c + 263. With the
differential symbol ``u(n) = (zq(n) conj(zq(n-1))) >>> 2`` (11-bit components) and the
reference step ``R(k) = t(k) conj(t(k-1)) / 2 = j^m(k)``, where ``t(k)`` is training symbol
k mod 128 of the X or Y table, the metric for candidate offset delta (-8..+8) and reference r is

``M(delta, r) = sum u(c + delta + k) j^-m_r(k)`` for k = 1 .. 255.

The step of the X and Y references is ``m(k) = q(k) - q(k-1) mod 4``, with ``q`` the quadrant of
the training symbol (0 for (+,+), 1 for (-,+), 2 for (-,-), 3 for (+,-)). The conjugate
references use ``-m(k)``. Multiplying by ``j^-m`` is a swap and negation, so there are no
multiplies. A frequency offset turns every term by the same angle, so it costs nothing.

The data are rotated across two words so that c - 8 lands on lane 0 (a log shifter, registered
after every two levels). Then each of the 68 metrics is a P-lane adder tree, registered after
every two levels, accumulated over 272/P words (rounded up) in 20-bit registers. The energy
``F = sum |zq(c + k)|^2`` for k = 1 .. 255 is summed alongside (21 bits).

Decision per output:

- The winner has the largest ``max(|Re M|, |Im M|) + min(|Re M|, |Im M|) / 2``, lowest index
  ``4 (delta + 8) + r`` on a tie, with r = 0 (X), 1 (Y), 2 (conj X), 3 (conj Y).
- It is over threshold when ``(Re M >>> 3)^2 + (Im M >>> 3)^2 >= (F >> 6)^2`` and
  ``F >> 6 >= 32``, again a normalized correlation of about 1/2 (``|M|`` in these units is
  ``F/4`` for a clean signal) over the energy floor of the detection (F at least 2,048).
- The result is clean when every word from the one holding c - 8 to the one holding c + 263 was
  clean.

A result of both outputs is evaluated once both have reported. The result is a hold when either
side is not clean. It is a good first confirmation when both are over threshold, the two
references are of different polarizations with the same conjugation, and the exact starts
``f = c + delta`` differ by at most 4 symbols. It is a good later confirmation when both are over
threshold, both offsets are 0, output X matches reference ``{conj, swap}`` and output Y matches
``{conj, not swap}``. Anything else is a miss.

Position and aligner
--------------------

At a good first confirmation with exact starts ``fX`` and ``fY`` and skew ``s = fX - fY``:

- ``align[Y] = (s + 1) >>> 1`` and ``align[X] = align[Y] - s``, both in -2..+2. A positive value
  delays that polarization by that many symbols, so both trainings then start at
  ``origin = fX + align[X]``.
- ``frame_mimo_pos`` is loaded so that it equals the superframe position of lane 0 of the word
  that ``mimo_frame_data`` shows one clock later, and it advances by P every clock from then on
  (valid or not). ``frame_mimo_pos_valid`` rises in the same clock.
- ``frame_demap_swap`` is set when output X carries the Y training, ``frame_demap_conj`` when
  the conjugate references win, and ``frame_cpr_ref_map`` is ``{swap, conj}``.

kd_mimo applies a new aligner setting a few words after it stamps the new position, so the first
few stamped words after a first confirmation can be a symbol or two off. Nothing in kd_frame
depends on when the setting takes effect, because the next training is expected at ``origin``
and the aligner has settled long before it. The aligner is only moved at a first confirmation
and is reset to 0 whenever the unit returns to search.

Lock
----

.. list-table:: Lock state per evaluated training
   :header-rows: 1

   * - State
     - Good
     - Miss
     - Not clean
   * - SEARCH
     - (paired coarse reports arm the fine search, go to FINE)
     -
     -
   * - FINE
     - set position, aligner, swap, conj, start the offset estimate, go to CONFIRM
     - go to SEARCH
     - stay, same window next superframe
   * - CONFIRM
     - lock, ``frame_ctrl_lock_gained`` for one clock, go to LOCKED
     - position invalid, aligner 0, go to SEARCH
     - stay
   * - LOCKED
     - miss count to 0
     - miss count +1, on the fourth miss in a row ``frame_ctrl_lock_lost`` for one clock,
       position invalid, aligner 0, go to SEARCH
     - no change to the miss count

A training that is not clean is therefore neither a good confirmation nor a miss.

The trainings alone can stay good on a link that delivers wrong bits, for example after the
timing loop has moved by T/2 under static taps, because each symbol then still holds about half
of two neighbours and the differential correlation can stay over its threshold. From the first
confirmation on, the unit therefore also checks the pilots at the phase-search output:

- The turn of a pilot is ``m_c - m_u`` modulo 4, where ``m_c`` is the quadrant of the kd_cpr
  output symbol and ``m_u`` that of its resolved reference ``u(s)`` (the reference of the noise
  estimate below). Quadrants count counter-clockwise from the first (0 for both signs positive,
  1 for a negative real part only, 2 for both negative, 3 for a negative imaginary part only).
- In QPSK a pilot counts when it is a change, that is, when its turn differs from the turn of
  the pilot before it on the same output. A right link keeps one turn, whatever its quadrant, so
  the check needs no initial quadrant and a slip costs one change.
- In 16QAM a pilot counts when it is lone, that is, when its turn differs from the turns of the
  pilots on both sides of it on the same output. It is counted when the later of the two
  arrives, in the group of that pilot. The modulation is the one of the configuration in use,
  loaded with the commit marker.
- The pilots are taken in groups of whole words. A group closes with the word that brings it to
  64 pilots or more, so at P = 128 a group can hold 65. A group is bad when either output has
  more than 16 changes (QPSK) or more than 15 lone pilots (16QAM) in it. The first pilots of a
  group are compared with the last pilots of the group before, unless that group was dropped.
- Groups count in CONFIRM and LOCKED, from 64 clocks after the last ``frame_foe_coarse_valid`` or
  ``frame_cpr_quadrant_valid`` pulse, so that the new offset and quadrant have reached the
  kd_cpr output. Before that, in any other state, and whenever a word with a pilot is not
  valid, not clean or frozen, the group in progress is dropped.
- A bad group in CONFIRM fails the confirmation, exactly as a missed training does. In LOCKED
  the second bad group in a row loses lock, with ``frame_ctrl_lock_lost`` for one clock as on
  the fourth training miss. A good group clears the count, and so does leaving LOCKED.

A failed confirmation or a loss of lock by the pilot check also drops the fine window in
progress, together with its words still in the adder trees and the decision pipeline, and a fine
result that reaches the unit in SEARCH is ignored. Both matter at P = 128, where a superframe is
128 clocks and the one group a confirmation can count closes about 20 clocks before the next
training reaches the MIMO output. The coarse detector pairs on that training and arms the fine
search again a few clocks after the failure. A result of the cancelled window still in flight
would then be taken for the new one, with its offset read against the new coarse start. The starts, the aligner and the position would come out a symbol or two off, and the
next confirmation would fail again.

A pulse on ``ctrl_all_seq.reacquire`` sends the unit to SEARCH from any state in the next clock,
clears the lock, the position and the aligner, and drops any window in progress. It does not
pulse ``frame_ctrl_lock_lost``, because the sequencer already knows. ``frame_demap_locked`` is
high in LOCKED only. The sequencer takes it as it is, and kd_lock gates it before it reaches
kd_demap and STATUS (see Lock at the output).

A reinitialization of the Y row (``adapt_frame_reinit``, the one-clock ``adapt_ctrl_reinit`` of
kd_adapt) also sends the unit to SEARCH from FINE, CONFIRM or LOCKED in the next clock, with the
same clears as a reacquire. A training found or confirmed on the old row says nothing of the new
one. From LOCKED this is a loss of lock, so ``frame_ctrl_lock_lost`` pulses. In SEARCH, or in the
clock of a reacquire, the pulse has no effect here.

``frame_ctrl_detected`` is high in FINE, CONFIRM and LOCKED. It rises in the clock after a
paired detection arms the fine search and stays high until the unit returns to SEARCH, which
is a failed confirmation, the fourth miss, a loss by the pilot check, a reinit or a reacquire. The sequencer ends CMA on it.

Sequencer launch
----------------

kd_ctrl pulses ``ctrl_all_seq.reacquire`` in the first clock of the acquisition when the
sequencer is launched from manual mode. The unit therefore starts every acquisition from
SEARCH, whatever state it reached in manual mode, where ``frame_search`` is 1.

Without that pulse, a unit that was in FINE, CONFIRM or LOCKED when the sequencer reached CMA
held ``frame_ctrl_detected`` high, and CMA ended as soon as ``frame_search`` rose. This looked
like an early pass of the convergence test. FOE then waited for ``frame_foe_coarse_valid``,
which the unit gives only at a first confirmation out of FINE, so FOE ran to its bound and the
sequencer reacquired once. We traced this in top16:acq_accuracy, case 2 on seed 2, with a
monitor on the unit in a build outside the suite. The unit paired the training about 600
clocks after reset, confirmed it during CD_SCAN and was in CONFIRM when CMA began. CMA ended
after 264 clocks and FOE on its bound. The other reacquiring cases of seeds 1 and 2 were not
traced, but they fit the same sequence. At P = 128 the scan over +/-1,600 ps/nm usually breaks
the trainings long enough for the unit to return to SEARCH before CMA, but a link with little
CD could reacquire in the same way.

With the launch pulse we ran acq_accuracy on the P = 16 top-level binary
(``+test=acq_accuracy +chain``, which the top16 list does not contain). Every case acquired
with no reacquisition, and every FOE ended on the coarse pulse after 1,040 clocks, against
1,086 or 1,089 on its bound before.

.. list-table::
   :header-rows: 1

   * - seed
     - case 0
     - case 1
     - case 2
     - case 3
     - REACQS
   * - 1
     - 4,310
     - 4,053
     - 3,797
     - 4,565
     - 0 in every case
   * - 2
     - 4,310
     - 5,077
     - 3,797
     - 4,565
     - 0 in every case

The figures are ``acq_dd_lock_clocks``. The target of that figure is judged at P = 128 only.

Limits of the pilot check
-------------------------

A right link changes turn on a pilot about twice as often as a pilot symbol is wrong, which is
under 5 % in QPSK at 8 dB Es/N0 with static taps, so more than 16 changes in 64 do not happen by
noise (below 1e-7 per group at 8 dB). A link off by T/2 changes on about 60 % of its pilots and a
wrong symbol position on about 75 %, so a group of such a link passes far less often than once in
10^7. Such a link is refused before lock. When a link goes that wrong in LOCKED, the group that
holds the change may still pass, but the next two are bad, so lock is lost within three groups
(12,288 symbols) of the change at the phase-search output, or 256 symbols more when a training
falls among them. Counted from the change at the ADC input, the port's ``locked`` bit then falls
within L plus those symbols plus kd_frame's own pipeline, for which the frame_wrong_link test
allows 32 clocks (921 clocks at P = 16 and 235 at P = 128). A conjugated 16QAM link is the
exception (below).

Changes do not work in 16QAM at low Es/N0. There the phase search slips many times per
superframe, and kd_cpr turns the output back on the second pilot that agrees on the slip, so a
slip turns two pilots and costs two changes. The double-precision receiver (``make snr_model``,
P = 16, static taps, 2^22 symbols per polarization) gives these pilot figures at 8 dB:

.. list-table::
   :header-rows: 1

   * - figure
     - QPSK
     - 16QAM
   * - slip corrections per superframe and output
     - 0.06
     - 16.0
   * - pilots off the common turn of their superframe
     - 1.4 %
     - 14.0 and 14.5 %
   * - changes per group, mean and largest of 1,008
     - 1.75 and 1.81, 12
     - 9.22 and 9.56, 23
   * - groups with more than 16 changes
     - 0
     - 27 and 39 of 1,008
   * - lone pilots per group, mean and largest of 1,008
     - 0.88 and 0.91, 7
     - 1.35 and 1.40, 9

With changes, 2.7 and 3.9 % of the receiver's 16QAM groups are bad at 8 dB, so two bad groups
in a row come about once per thousand groups, and the design's own pilots fare worse (below). A slip that kd_cpr turns back on the second pilot makes no lone pilot,
because each of its two pilots shares its turn with the other. Lone pilots come from noise that
folds a single pilot over an axis and from a phase error of the search that turns a single pilot
past 45 degrees.

The 16QAM limit follows from the lone-pilot probability. The receiver gives 0.022 per pilot at
8 dB, the lowest Es/N0 at which the block must report the SNR. We take twice that, 0.045, to
cover the larger phase error of the fixed-point search (its corner noise reads about 0.4 dB
worse than the receiver's at 8 dB), and count the pilots as independent, so the lone pilots of a
group of 64 are binomial. The limit is the smallest L for which more than L lone pilots in a
group have a probability of 1e-7 or less, the figure that QPSK meets:

.. list-table::
   :header-rows: 1

   * - L
     - 13
     - 14
     - 15
     - 16
   * - P(more than L), p = 0.045
     - 7.9e-7
     - 1.2e-7
     - 1.7e-8
     - 2.3e-9

So L = 15. A confirmation then fails by noise with a probability of about 7e-8 (four groups at
most), and two bad groups in a row come about once in 3e15 groups. On a wrong symbol position the
turns are random, so a pilot is lone with probability (3/4)^2 = 9/16, 36 per group on average,
and 15 or fewer in a group have a probability of 9.4e-8. A wrong symbol position is therefore
refused before lock and lost within three groups in 16QAM as in QPSK. A conjugated link is the
weak case. It turns each pilot a quarter turn one way or the other, as its reference decides, so
a pilot is lone with probability 1/4, 16 per group on average, and a group can pass.

Without noise the turns of a conjugated link follow from the pilot tables alone, because the
turn is one value for a reference in quadrant 0 or 2 and the other for quadrant 1 or 3. We
counted the lone pilots of every group start in the superframe from the tables of the model
(a program outside the repository). Output X gives 9 to 23 per group (17.5 on average) and
output Y 9 to 20 (15.8), so one output alone passes at 63 and 89 of the 252 starts. A group is
bad when either output is over the limit, and both pass together at only 16 starts. The groups
of a run advance by 64 pilots, so they visit 63 of the starts, and of those 3 to 6 pass. None
of these cycles holds two passing groups in a row, and none goes more than two groups without
two bad groups in a row. A noiseless conjugated
link is therefore refused by any confirmation that counts two groups or more, and lost within
three groups in lock. At P = 128, where a confirmation counts one group, it passes a
confirmation at 3 to 6 of 63 group positions and is then lost in LOCKED within three groups.

With noise this bound is not established. Noise adds lone pilots (about 1.4 per group and output
at 8 dB on the right link above) and can also remove them, and a conjugated group is over the
limit by a small margin (17 to 20 lone pilots in the kd_frame unit test), so noise can let a bad
group pass and delay the loss. In the frame_wrong_link test with ``:qam:conj`` at P = 16 the
port's ``locked`` bit fell 627 clocks after the change on seeds 1 to 9 at 20 dB. In probe runs
with a copy of that test that delays the change by 0 to 960 clocks (25 positions over one
superframe, 16 superframe phases of the transmitter, seeds 1 to 5, 14.1, 20 and 25 dB, 96 runs)
it fell 595 to 835 clocks after the change, within the test's 921. At one position every seed
and Es/N0 gave the same clock, so the noise of these runs never delayed the loss. Lower Es/N0 has not been run.

We counted changes and lone pilots offline from the pilot turns of the design, printed by a copy
of the top16:snr_estimate testbench outside the suite, over its 16QAM stretch at 8 dB on seeds
1 to 5 up to the loss of lock under the former check (56 groups per output in all). Between 16 and 21 % of the pilots were off the common turn, every
output averaged 10.3 to 13.1 changes per group (at most 22) and 1.2 to 2.6 lone pilots (at most
8). The design's lone-pilot rate of about 0.03 lies below the 0.045 taken for the limit.

The higher turn rate of the design comes from the test, not from the fixed-point phase search.
top16:snr_estimate loads its static taps once at 20 dB and then steps the channel down to 8 dB.
The static taps are designed for the Es/N0 at which they are loaded, and the ingest gain
control lowers its gain by about 8 % as the noise grows, so at 8 dB the constellation reaches
kd_cpr about 8 % below the grid that the phase search measures against. The bit-exact data path
(``bitexact_ber``, built by ``make loss``, P = 16, 16QAM at 8 dB, 2^18 symbols per
polarization, seeds 2 and 3) shows this:

.. list-table::
   :header-rows: 1

   * - Taps and channel up to the count
     - off the initial turn
     - changes per 64 pilots
     - lone pilots per 64
   * - 8 dB (``--esn0 8``), seed 1 and 2^19 symbols
     - 13.2 and 13.8 %
     - 8.98 and 9.12
     - 1.25 and 1.28
   * - 11 dB (``--tap-esn0 11``)
     - 14.6 to 15.6 %
     - 9.66 to 10.01
     - 1.28 to 1.75
   * - 20 dB (``--tap-esn0 20``)
     - 16.7 to 17.8 %
     - 10.75 to 11.77
     - 1.55 to 2.15

With taps for 8 dB the bit-exact path gives the figures of the double-precision receiver, and
with taps for 20 dB it gives those of the design in the test. The count over the design stretch
also ended at a loss of lock, so it holds the two bad groups that caused each loss.

The check needs a constant turn, so a frequency residual that kd_cpr follows costs nothing. The
phase search takes one phase per block of 16 symbols, and a residual of w rad/symbol leaves at
most 8 w inside a block (0.04 rad at 0.005 rad/symbol, the largest error of the coarse offset).
A residual that nothing follows would be another matter, because the constellation then turns
through the quadrant edges, where noise flips the turn of pilot after pilot.

Coarse frequency offset
-----------------------

The offset is taken at a good first confirmation from two correlations of the same training:

- The step ``a1`` is the angle of the sum of the two winning fine metrics (21 bits). It is the
  phase advance per symbol over +/-pi.
- The halves angle ``a128`` is the angle of ``Hx + Hy``, where ``H`` is the detector window of
  one output at the position ``c + 255`` of its own fine search (``c`` is the expected start),
  that is ``sum zq(n) conj(zq(n-128))`` over the second training half, shifted right by 5 as for
  the threshold test (15 bits each). It is 128 times the phase advance, modulo 2*pi.

Both angles come from one 18-step vectoring CORDIC, two steps per stage, on successive clocks.
A vector in the left half plane is first turned by pi, and step i turns by ``atan(2^-i)`` from a
table in NCO units (2*pi = 2^24) towards the positive real axis. With the angles in NCO units
and 24-bit wrap-around,

``r = a128 - (a1 << 7)`` and ``inc = a1 + (r >>> 7)``,

where ``r`` is read as a signed 24-bit value. The increment leaves on ``frame_foe_coarse_inc``
with a one-clock ``frame_foe_coarse_valid``, 14 clocks after the decision. kd_foe removes this
phase (it multiplies by ``exp(-j 2 pi phase / 2^24)``). The range is +/-pi per symbol. The
half-plane turn and the steps run in ``kd_frame_cordic_pipe``, which kd_foe shares. Every stage
register is inside it, so the two dependent adds of a stage get the whole period. The two adds of
``r`` and ``inc`` take a stage each.

We use the halves because the step alone is biased while the equalizer still mixes the
polarizations. An output ``a x + b y`` correlated against the steps of ``x`` adds the steps of
``y`` and the cross terms of the two training tables, which do not average out over 255
symbols, so the angle moves with the phase of ``b`` against ``a``. On the training tables,
crosstalk of -10 dB moves the step by up to 1.4e-2 rad/symbol, -15 dB by up to 4.7e-3 and
-20 dB by up to 1.7e-3, over every phase of the crosstalk and delays of -1 to +1 symbol. A static equalizer repeats the training with period 128 whatever it
mixes, so ``z(n) conj(z(n-128))`` is ``|z(n)|^2`` turned by 128 steps and the halves angle has
no such bias. Its noise is also lower, because it spans 128 symbols. The step still picks the
turn of the halves angle, so the estimate is right as long as the step lies within pi/128
(0.0245 rad/symbol) of the offset. The largest step error we have seen in the same-algorithm
receiver is 1.68e-2.

The window at ``c + 255`` is exact for a start ``c``. When the start is off by ``d`` symbols
(the coarse start of the detector, before the fine search), ``d`` of the 128 terms pair data
with training, which adds about ``sqrt(d) / 128`` rad of noise to ``a128``, or 1e-4 rad/symbol
at ``d = 2``. The window lies inside the fine window, so a clean fine result means a clean
window. Each ``kd_frame_detect_test`` slice keeps its window when its lane and word are picked,
and a ``kd_frame_tree`` of P inputs forms the picked value, because every other input is zero.
The value is held until the next superframe. It must be in place before the fine decision,
which it is because the fine window runs 8 symbols further and the fine pipeline is deeper than
the detector. A value from an earlier superframe would put the load far off the reference, and
the kd_frame unit test at P = 16 matches the reference on every load. At P = 128 this has not
been run.

Results of the same-algorithm receiver (``accuracy_check --trace``, P = 128, 16QAM at
14.39 dB, CMA held 800, 1,200 or 2,048 clocks, offsets 0 and +/-2.5 GHz, one seed and one SOP
drawn uniformly on the Poincare sphere per run):

.. list-table:: Coarse load error in rad/symbol
   :header-rows: 1

   * - Runs
     - step alone, rms and largest
     - with the halves, rms and largest
   * - 294 without phase noise
     - 1.5e-3, 1.68e-2
     - 7.7e-5, 3.0e-4
   * - 297 with 500 kHz linewidth
     - 1.1e-3, 6.9e-3
     - 5.6e-4, 1.9e-3

With 500 kHz linewidth the halves angle carries the phase walk over 128 symbols (about 0.09 rad
rms), which sets its floor. The kd_foe note traces the large errors of the step alone. The
accuracy baseline of the same receiver (``make accuracy``) moved from 14.110 to 14.098 dB
with static taps and from 14.341 to 14.338 dB with adaptation.

Initial quadrant
----------------

Every superframe each phase-search output is correlated with its resolved training reference
(polarization ``o xor swap``, conjugated when ``conj``) over the 256 training symbols, using the
position stamped in ``cpr_frame_sb``: ``Q = sum c(k) conj(t(k))`` in 24 bits. The quadrant is
0 when ``|Re Q| >= |Im Q|`` and ``Re Q >= 0``, 2 when ``|Re Q| >= |Im Q|`` and ``Re Q < 0``, and
otherwise 1 for ``Im Q >= 0`` and 3 for ``Im Q < 0``. Quadrant q means the training appears
turned by ``q * 90`` degrees, so kd_cpr adds q to its quadrant state. The first result after
lock that is clean on both outputs is driven on ``frame_cpr_quadrant`` with a one-clock
``frame_cpr_quadrant_valid``.

Lock at the output
------------------

Lock is declared on a training at the MIMO output, and the quadrant is measured on that training
or a later one at the phase-search output, so a polarization can stay turned for some words after
``frame_demap_locked`` rises. kd_lock, a small module in kd_top beside the path, keeps those words
out of the lock that the stream and the registers show. It waits for a run of pilots that confirms
the phase of both polarizations (interface specification, Lock indication).

- kd_cpr flags every pilot it measures, each one that is off its known symbol, and each
  correction (kd_cpr note, Pilot slip correction). The flags of the first batch that carries the
  initial quadrant come ``QUADRANT_PILOT_DEPTH`` clocks (4) after ``frame_cpr_quadrant_valid``,
  and kd_lock counts from there while ``frame_demap_locked`` is high.
- The run needs ``LOCK_PILOTS`` measured pilots per polarization, with no correction and at most
  ``LOCK_WRONG_MAX`` wrong. A correction or one wrong pilot too many clears the counts. Under
  the sequencer the counts are also held at zero until ``ctrl_lock_acquired`` is high in the DD
  state, which is DD state time 256. The constants are in ``kd_cpr_pkg``.
- The lock at the kd_demap input rises in the clock after the run completes and stays high with
  ``frame_demap_locked``. It falls in the clock ``frame_demap_locked`` falls, and the next lock
  waits for its own quadrant and run.
- kd_demap carries this lock with the word as the TUSER ``locked`` bit. kd_lock registers the bit
  as it leaves kd_demap, which gives STATUS.LOCKED the value on the port, and forms the
  LOCK_GAINED event in the clock before it rises.

Nothing is added to the data path, and the latency stays 105 clocks. A pilot comes every 64
symbols, so the run lasts at least 128 clocks at P = 128 and 256 at P = 16, and the first locked
word always carries the initial quadrant, which kd_cpr puts on every block of the output word 10 clocks (9
at P = 16) after the pulse. The bound checker ``dv/bind/kd_lock_checker.sv`` counts the run
itself and holds the lock at the kd_demap input against it, the rise against the quadrant, the
port against the kd_demap input, and STATUS.LOCKED against the port.

Two causes of wrong words after lock are closed by the run. The quadrant is added about 10
clocks after its training has left kd_cpr, so a quarter-turn slip of kd_cpr's unwrap in those
clocks is kept until the pilots correct it, and that correction starts the run again. A phase
search that keeps slipping on an equalizer still in manual CMA makes corrections and wrong pilots
and keeps the run from completing. Under the sequencer, the phase search slips more often in the
steps from RDE through the pilot step to DD than in the settled link, so the run waits for the
end of acquisition. kd_ctrl sends the sequencer's ACQUIRED flag to kd_lock for this
(``ctrl_lock_acquired``). The pilot step adapts on decisions as well as on the known symbols
(kd_adapt note, Errors), which keeps the slips after ACQUIRED close to
the settled rate (verification notes, Words after lock).

A quadrant pulse before ``frame_demap_locked`` rises would leave the run closed until the next
lock. kd_frame pulses only out of LOCKED, so ``frame_demap_locked`` is high in the clock before
every pulse, and the bound checker asserts that.

Noise and SNR estimate
----------------------

Once per superframe the unit measures the noise on each phase-search output ``q`` against the
252 pilots, after phase recovery, so K = 252. Every pilot is a corner point. With ``c`` the
kd_cpr output symbol we sum

- ``R = sum (|Re(c)| + |Im(c)|)``, the projection of each pilot on the corner of the quadrant
  it lies in (21 bits),
- ``S = sum round(|c|)``, the magnitude of each pilot rounded to an integer (20 bits),
- ``E = sum (Re(c)^2 + Im(c)^2)`` (32 bits).

All three sums are unsigned and exact over the pilots of one superframe, because every symbol
that leaves the MIMO output clamp has a magnitude of at most 4,073 (kd_mimo note), and the
rotations of kd_foe and kd_cpr keep that magnitude up to their rounding. Their largest values
are then about 252 x 5,760 for ``R``, 252 x 4,073 for ``S`` and 252 x 16,588,800 for ``E``, each
below the maximum of its width. A window that runs on past its superframe in a pathological acquisition state (a
position that steps back before the last pilot) can pass them. Each sum therefore saturates at
its maximum where it is formed, and a window in which any sum saturated is not clean, so it is
not used.

For known symbols ``a u + n`` with noise variance ``sigma^2`` per real dimension, ``R`` is
close to ``2 K a`` and ``504 E - R^2`` close to ``4 K^2 sigma^2``. That corner noise counts both
axes, and with them the phase error of the search. A pilot turned by an angle ``d`` adds
``a^2 d^2`` to it, because ``E`` does not change and ``R`` falls with the cosine of the angle.
A pilot that a slip turned by a quarter turn before its correction still lies on a corner, so it
counts at its full amplitude and not as noise. Noise folds a pilot over an axis only when it
exceeds the corner's distance to it, which happens about 4e-4 of the time per axis in 16QAM at
8 dB and 6e-3 in QPSK at 8 dB. By our reckoning that raises the reading by a few hundredths of a
dB at most.

The spread of the magnitude, ``252 E - S^2``, is close to ``K^2 sigma^2`` and does not see the
phase at all. It measures one axis only, so one reading scatters more (0.40 to 0.45 dB against
0.30 to 0.33 dB for the corner noise in the double-precision receiver). The unit takes the
corner noise, held to at most 4.5 times the radial noise:

``W = min(max(504 E - R^2, 0), floor(4.5 max(252 E - S^2, 0)))``.

On AWGN the corner noise and four times the radial noise differ by about 6 % RMS, so the margin
of 1/8 is about two standard deviations of that difference. Where the phase error of the search
is small, ``W`` is the corner noise in almost every superframe. Where the phase error adds more
than the margin, ``W`` sits 0.51 dB above four times the radial noise. The corner noise is never
negative for exact sums, because ``(|x| + |y|)^2 <= 2 (x^2 + y^2)`` for every pilot, so its clamp
acts only on saturated sums, which are not used. The radial noise can fall below 0 because each
magnitude is rounded. With every pilot at one magnitude it is 0, so a constellation that is only
turned reads as noiseless. The signal term is ``504 E - W``, which is ``R^2`` whenever ``W`` is
the corner noise. Then

- the noise variance is ``sigma^2 = W / 504^2`` in LSB squared of the kd_cpr output,
- the SNR of the known symbols is ``rho = (504 E - W) / W``, which does not depend on the gain
  of the path,
- the data Es/N0 is ``rho`` in QPSK and ``5 rho / 9`` in 16QAM, because 16QAM known symbols are
  corner points at 1.8 times the mean data power.

The training is left out of the sums. In 16QAM its symbols are corner points among corner points,
so the residual ISI of the equalizer on them is 1.8 times that on the data, and the pilots, whose
neighbours are data, see what the data sees. With training and pilots pooled, 16QAM read about
0.5 dB below QPSK at 20 dB with static taps (top16:snr_estimate, 17.79 against 18.33 dB).

The SNR leaves on ``frame_ctrl_snr`` (registers SNR_X and SNR_Y) as an unsigned linear ratio in
Q10.6, so a value ``v`` means ``10 log10(v / 64)`` dB. It reads 0 when the signal term is 0 and
0xFFFF when it would exceed 0xFFFF (about 30.1 dB) or ``W`` is 0. ``frame_ctrl_snr[0]`` is the
polarization that kd_demap emits as X, that is phase-search output ``swap``, and
``frame_ctrl_snr[1]`` the other one.

A superframe is used only when all of the following hold, and otherwise the previous values
stay in force:

- every kd_cpr output word holding one of its pilots is valid, clean and not frozen, and no
  pilot sum saturated,
- the unit is LOCKED from its training to its last pilot,
- the initial quadrant was driven before its training, so the superframe that sets the
  quadrant after lock is never used.

The modulation is the unit's own copy of MODE.MODE_16QAM, which it loads when the commit marker
is at the kd_cpr output, on the same word as kd_demap.

LLR scale
---------

The scale per phase-search output is

``scale = min(0xFFFF, floor(L * 2^23 * 504^2 / W))``, with ``L = 1`` in QPSK and ``L = 2`` in 16QAM,

and 0xFFFF when ``W`` is 0. kd_demap multiplies the metric ``D`` by ``scale / 16384``, so an
LLR is ``L * 512 * D / sigma^2``, which is ``L`` times the max-log LLR in nats for the measured
noise variance on the nominal grid. One LLR step is therefore 1 nat in QPSK and 1/2 nat in 16QAM.
At the usual operating points (QPSK near 9 dB, 16QAM near 14 dB) this puts the typical LLR at
about half of the 6-bit range. ``frame_demap_scale[q]`` carries the scale of phase-search output
``q``, which is the index kd_demap expects. The scale follows the same ``W``, so where the
phase error of the search dominates (16QAM near 8 dB) it counts that error only up to the
margin. MODE.LLR_SCALE_AUTO selects it in kd_demap, and
LLR.SCALE applies otherwise.

No divide is used. ``W`` is normalized to a 16-bit mantissa ``m`` in [1, 2) and an exponent,
and ``1 / m`` comes from a 16-entry seed table and two Newton steps
``y <= y (2 - m y)``. The truncated mantissa can put ``1 / m`` up to 2^-15 (relative) above the
reciprocal of ``W``, so the second step uses ``2 - 2^-14 - m y``. Both the scale and the SNR are
truncated, and each lies within 0.1 % plus one LSB below the formula.

Both values measured over superframe ``n`` take effect together on the word at the kd_demap
input that holds symbol 0 of superframe ``n + 2``, and ``frame_ctrl_snr`` changes in the same
clock. The scale is therefore constant over every word that lies wholly inside one superframe.
The reset values are 0x0100 for the scale and 0 for the SNR. Neither changes on a loss of lock
or a reacquire, but a result that has not yet taken effect is dropped when the unit leaves
LOCKED.

The estimate counts everything that is not the known symbol times one gain as noise, which
includes the residual ISI of the equalizer. With AWGN only and static matched-filter taps
(EVM about -25 dB), every reading over 8 to 20 dB Es/N0 must lie within -2.0 dB and +0.8 dB of
the channel Es/N0, in QPSK and 16QAM. The spread of one reading is about 0.31 dB (K = 252), and
the low side allows for the ISI, which cost 1.7 dB at 20 dB in top16:snr_estimate.

We measured the estimates in the double-precision receiver with ``make snr_model`` (AWGN,
static MMSE taps, the frequency loop held, 2^22 symbols per polarization and 256 superframes per
point), which runs the two-stage search, the unwrap and the pilot correction of the design. Its ``known`` column takes the pilots before the search against their references
under a phase smoothed over 17 pilots, which leaves out the search's own error. The figures are
means over both outputs in dB.

.. list-table:: Pilot estimates in the double-precision receiver at P = 16
   :header-rows: 1

   * - Es/N0 (dB)
     - corner
     - radial
     - combined (W)
     - known
     - W differs from the corner noise
   * - QPSK 8
     - 8.11
     - 8.17
     - 8.11
     - 8.06
     - 5 %
   * - QPSK 11
     - 10.97
     - 11.02
     - 10.97
     - 11.03
     - 6 %
   * - 16QAM 8
     - 6.55
     - 8.05
     - 7.49
     - 8.06
     - 99 %
   * - 16QAM 11
     - 10.39
     - 10.96
     - 10.54
     - 10.98
     - 53 %
   * - 16QAM 14
     - 13.89
     - 13.88
     - 13.89
     - 13.89
     - 4 %
   * - 16QAM 20
     - 19.62
     - 19.56
     - 19.62
     - 19.55
     - 2 %

The radial column is the bias-corrected ``(4 S^2 - 504 E) / (4 (252 E - S^2))``, which the unit
does not form. In 16QAM at 8 dB the search is far below its working point (BER 0.16, about 15
pilot corrections per superframe and output), and its phase error cost the corner estimate
1.5 dB, all of which the radial and known estimates recover. One reading of the radial estimate scatters by
0.40 to 0.45 dB against 0.30 to 0.33 dB for the corner estimate, and in QPSK at 8 dB the radial
readings ranged up to +1.53 dB over 512 of them, which is why the unit uses the radial noise only
as a limit. With the limit, 16QAM at 8 dB reads 7.49 dB (scatter 0.41 dB, lowest of 512 readings
6.39 dB). Elsewhere the limit acted in 2 to 6 % of the superframes and moved the mean reading
by 0.01 dB at most.

.. list-table:: top16:snr_estimate, seed 1, readings of SNR_X and SNR_Y in dB
   :header-rows: 1

   * - Es/N0
     - QPSK
     - 16QAM
   * - 20
     - 18.15, 18.09
     - 18.30, 18.44
   * - 17
     - 16.00, 16.48
     - 15.83, 16.42
   * - 14
     - 13.31, 13.58
     - 13.59, 13.78
   * - 11
     - 10.62, 10.68
     - 10.31, 10.39
   * - 8
     - 7.75, 7.85
     - 6.85, 6.65

Every reading lies inside the tolerance. The test also prints, at each point, the three estimates
from the pilot sums of the superframes it used (three per point), averaged in dB over them. In
16QAM at 8 dB the corner noise alone read 6.23 and 6.12 dB, the radial noise alone 7.89 and
7.91 dB, and ``W`` 7.33 and 7.35 dB. The radial estimate, which does not see the phase, is
within 0.11 dB of the channel there, so the phase error of the search accounts for 1.7 dB of
the 1.8 dB that the corner estimate loses in the design as well. Before the limit, the same test read
6.02 and 5.72 dB at 8 dB and 10.13 and 9.25 dB at 11 dB in 16QAM. The single readings at 8 dB lie
0.5 and 0.7 dB below the mean of ``W``, which is within the scatter of one reading.

On seeds 2 to 5 the same test used to lose superframe lock in 16QAM at 8 dB, so the registers
kept the readings of 11 dB and the test failed. On each of them the same printed counts showed
the pilot check dropping lock by two groups in a row with more than 16 changes, because it
counted changes in 16QAM as well (see Limits of the pilot check).
With lone pilots counted in 16QAM, the test passes on seeds 1 to 5 and holds lock at every
point, with every reading inside the tolerance. At 8 dB it reads:

.. list-table:: top16:snr_estimate at 8 dB, SNR_X and SNR_Y in dB
   :header-rows: 1

   * - seed
     - QPSK
     - 16QAM
   * - 1
     - 7.78, 7.87
     - 6.91, 6.89
   * - 2
     - 7.93, 8.17
     - 7.25, 7.07
   * - 3
     - 8.22, 8.78
     - 7.33, 8.52
   * - 4
     - 8.04, 7.94
     - 7.83, 6.92
   * - 5
     - 8.11, 7.99
     - 7.98, 7.63

The seed-1 figures differ from the table above, which was not run again.

Same-polarization report
------------------------

``frame_adapt_same_pol`` pulses for one clock when a fine result that is clean on both outputs
has both outputs over threshold with winning references of the same polarization (both X or
both Y, either conjugation), in FINE, CONFIRM or LOCKED. This is the frame report of one
training sequence on both outputs that kd_adapt uses to reinitialize the Y row. The lock state
treats the result as before (a failed confirmation in FINE and CONFIRM, a miss in LOCKED).

Reset
-----

Every flop of kd_frame that holds control state has the asynchronous reset. This includes the
registered starts, skew and position base that the fine decision reads (``found_start_q``,
``found_skew_q``, ``skew_close_q``, ``position_base_q``), the pilot slot flags of
``kd_frame_pilot`` and the training mask and conjugation select of ``kd_frame_quadrant``. Their
reset values are zero, and each is loaded in every clock, so the outputs after the first clock
out of reset do not depend on them.

The flops without reset hold data only: symbols, sums, products, the CORDIC operands and the
pipeline of the noise estimate. Two groups are worth naming:

* ``staged_scale`` and ``staged_snr``, which hold a noise result until the superframe start.
  They load in the same clock that sets ``staged``, which is reset, and they reach
  ``frame_demap_scale`` and ``frame_ctrl_snr`` only while ``staged`` is high. A register read
  before the first estimate therefore returns the reset values of those outputs (0x0100 and 0);
* the pilot sums passed to the noise estimate (``known_corner``, ``known_magnitude``,
  ``known_energy``), which it reads only at ``noise_start``, a reset flop.

Pipeline and size
-----------------

The unit has no fixed depth against the path budget, because its outputs are control. Its
internal latencies grow with log2(P) through the prefix sums, trees and rotations. A fine
result of both outputs is evaluated within about 25 clocks after the word holding c + 263 has
left the MIMO. These times do not limit anything, because the next use is one superframe away.

Storage behind wrappers is the two detector delay lines per output. Everything else is
pipeline, the 136 fine accumulators and control. The fine search dominates the area. It has
136 P-lane adder trees of 11-bit terms per output, which is about 2,000 adders per output at
P = 16.

The noise estimate adds, per output, P/64 pilot slots (one below P = 64), each a lane mux with
its own squarer, a rounded square root (``kd_frame_magnitude``, two root bits per stage over six
stages and a rounding stage, each step a compare and subtract of at most 15 bits), sign check
and counter for the pilot agreement, and a 19-stage arithmetic pipeline that runs once per
superframe. Its multiplies are 11 x 11, 10 x 10, 16 x 18, 18 x 18 and 19 x 16 bits, each in a
stage of its own. The magnitude sum runs seven clocks behind the other two, and the result is
ready about 31 clocks after the word holding the last pilot.

Slices and timing
-----------------

Everything that repeats per lane, position or metric sits in a slice module with one body for
all its instances, and the cross-lane reductions (prefix sums, adder trees, argmax and the
rotation) keep their own modules, registered after every two levels. ``make synth`` therefore
maps each of these once.

.. list-table::
   :header-rows: 1

   * - module
     - instances per output
     - content
   * - ``kd_frame_quantize``
     - P
     - rounded 6-bit copy of one symbol
   * - ``kd_frame_detect_lane``
     - P
     - delay-line masks, the two lag products and the energies, then the window updates
   * - ``kd_frame_detect_test``
     - P
     - window sums from the carry and the prefix, squares, threshold test
   * - ``kd_frame_fine_lane``
     - P
     - differential product and energy of one lane, and the same lane one word earlier
   * - ``kd_frame_fine_candidate``
     - 17
     - the terms of one candidate offset against the four references on every aligned lane,
       the first two adder levels of their eight trees, registered, and the remaining levels
   * - ``kd_frame_fine_metric``
     - 68
     - accumulation and ranking magnitude of one metric
   * - ``kd_frame_fine_energy``
     - 1
     - training energy of the aligned lanes, its adder tree and the window sum
   * - ``kd_frame_quadrant_lane``
     - P
     - training correlation term of one lane at the phase-search output
   * - ``kd_frame_magnitude``
     - P/64 (one below P = 64)
     - rounded square root of one pilot energy

The timing stage of ``make synth`` inlines a module without a clock into its parent, so the
fine-search terms sit inside the clocked ``kd_frame_fine_candidate`` and not in
``kd_frame_fine`` itself. One slice per candidate takes the aligned word once for all four
references, so the word fans out 17 times and not 68. That matters because the timing stage
gives every port bit of a cut instance a flop of its own. Within the slice the terms are a loop
over the lanes and not a module each, because 68 P copies of a small module made the merge of
identical copies in ``make synth`` take longer than the mapping of the whole search.
``kd_frame_fine`` keeps the window control, the reference columns, the rotation and tree
control, the argmax and the decision. The columns of the conjugate references are the X and Y
columns with their steps negated, which ``kd_frame_fine`` forms once per column after the
rotation stages, so every candidate slice takes plain steps.

Each window update of the detector is two levels of two-input adds, with the sum of the two new
terms and the sum of the two old terms formed side by side before their difference. No stage
holds a four-input add in a chain.

The lock decision does not add the fine offsets and skews in the clock in which it uses them.
The exact start of output X, the skew of the two starts, the skew range test and the position
base (the stream count plus 3P minus the start of X) are registered every clock from the fine
results. Both results are held from their done pulses, and ``result_ready`` rises at least one
clock after the later one, so the registers always hold the final values when the decision reads
them. The decision itself adds only the 3-bit aligner values to the start and to the position
base. Every output keeps its clock.

The pilot slots of the noise estimate stay inside ``kd_frame_pilot``, because there are at most
two per word.

``kd_frame_agree`` hands out its verdicts from its own flops: a group that closed bad, the bad
group before it in LOCKED, and the end of the settling hold-off. kd_frame applies the lock state,
a new coarse offset or quadrant and the reacquire of the same clock, so the lock decision sees
the same failure and loss in the same clock as before, and no path runs from an input of the
slice straight to an output. The cancel of ``kd_frame_fine`` is formed from the same terms and
the reacquire, and it is registered in kd_frame, so no gate sits between the two slice ports.
``kd_frame_fine`` therefore drops its window one clock after the failure. A result of that window
can still leave the fine search in that clock, but it reaches the unit in SEARCH, where it is
ignored.

``kd_frame_quadrant`` registers the symbols, the reference bits decoded from the sideband
position, the training mask and the conjugation at its input. Each ``kd_frame_quadrant_lane``
has no clock and forms its terms behind those flops, so the position decode ends at a register
and the terms still reach the trees one clock after the symbols enter the module.
``kd_frame_fine_energy`` registers its lane select ahead of its tree and delays the add and
restart to match. The energy sum closes one clock after the metric sums, and the decision copies
it six clocks later, so the result does not change.

We compared every output of the unit and the initial-quadrant results clock by clock with the
design before these three registers were added, in the kd_frame unit test at P = 16 with seeds 1
to 3 (157,652 clocks each). They were identical in every clock. The fine cancel came one clock
later, and no fine result left the fine search in a cancel clock in those runs. The comparison is
not kept in the repository.

Four modules were run alone through the synthesis and timing script of ``make synth``
(``syn/synth.sh 128 DIR MODULE``) at P = 128, before placement at the slow corner. The script
prints no summary for a module without submodules, so the figures of the slices are read
from its ``stat.txt`` and ``timing.txt``. A module run alone gives its ports 30 % of the period
instead of the half period of a cut. The unit as a whole has not been synthesized since
``kd_frame_fine`` was split into candidate slices. ``kd_frame_agree`` was run before it took
the 16QAM count of lone pilots, which adds a second compare per pilot and output in the same
stage, and has not been run since.

.. list-table::
   :header-rows: 1

   * - slice
     - cells
     - worst slack
   * - ``kd_frame_detect_lane``
     - 2,498
     - +640 ps (from the delay-line mask input)
   * - ``kd_frame_fine_metric``
     - 1,044
     - +1,285 ps
   * - ``kd_frame_cordic`` with ``kd_frame_cordic_pipe``
     - 10,873
     - +640 ps (from the pipe input to the half-plane register, at the half period of a cut)
   * - ``kd_frame_agree``
     - 263
     - +1,222 ps (from the pilot flags), at least +701 ps against a cut, and no port-to-port
       path

``make synth UNITS=kd_frame_fine`` at P = 128 maps ``kd_frame_fine`` with its slices in about
9 minutes and times its nine unique modules in one batch. The whole run took 931 s with a
peak of 1.98 GB, and no register path fails. Before the candidate slices, the timing stage held
656,069 cells in ``kd_frame_fine``, most of them its inlined terms, and did not finish.

.. list-table:: kd_frame_fine at P = 128, cells of each module once and slack before placement
   :header-rows: 1

   * - module
     - cells
     - worst register path
     - worst port-to-port path
   * - ``kd_frame_fine`` (own cells)
     - 8,072
     - +683 ps (from the argmax index)
     - -142 ps (one cell from the rotation to the candidate slices)
   * - ``kd_frame_fine_candidate``
     - 44,248
     - none (its registers are in the trees)
     - -485 ps (aligned word through the terms to the trees)
   * - ``kd_frame_fine_energy``
     - 1,796
     - +791 ps
     - -166 ps (energy enable through the select to the tree, before the select was registered)
   * - ``kd_frame_rotate``
     - 88,210
     - +879 ps
     - none
   * - ``kd_frame_fine_lane``
     - 1,159
     - +218 ps
     - none

The run counts 2,162,774 cells for one ``kd_frame_fine`` with every instance. In that run the
terms of a candidate lay between the rotation register and the first two adder levels of the
trees, which were a ``kd_frame_tree`` of their own, so they showed as a port-to-port path in
the slice. The slice now forms the first two adder levels itself and registers them where the
tree did, and the remaining levels are a ``kd_frame_tree`` of P/4 inputs with the same register
levels, so every sum and its clock are unchanged and the terms end at a register of the slice.

We checked the restructure against the previous ``kd_frame_fine`` in a side-by-side
simulation at P = 16 and P = 32, with random words, trainings at random offsets, random arms
and cancels, and every output and all 68 sums compared in every clock (five seeds at P = 16,
three at P = 32, all 68 metrics winning over threshold). The comparison is not kept in the
repository, because it holds a copy of the old module.

With the registers above, ``kd_frame_quadrant``, ``kd_frame_fine_energy`` and ``kd_frame_fine``
were run alone at P = 128 (``make synth UNITS=<module>``), with 30 % of the period at the module's
ports and the half period at the cuts inside it. The cancel path sits in kd_frame itself and is
timed only in a run of the whole unit, which has not been made with it.

.. list-table:: Modules run alone at P = 128 after the registers
   :header-rows: 1

   * - module
     - cells with its submodules
     - worst register path
     - worst port-to-port path
     - time, peak memory
   * - ``kd_frame_quadrant``
     - 77,189
     - +593 ps (input flops through the lane terms to a tree), trees +651 ps, window +1,136 ps
     - none
     - 46 s, 561 MB
   * - ``kd_frame_fine_energy``
     - 12,433 (3,333 of its own)
     - +659 ps (the tree), +871 ps in its own cells
     - none
     - 12 s, 270 MB
   * - ``kd_frame_fine``
     - 2,236,706
     - +218 ps (``kd_frame_fine_lane``), ``kd_frame_fine_energy`` +871 ps
     - -142 ps (one buffer from the rotation to the candidate slices), -95 ps in
       ``kd_frame_fine_candidate`` (a wire), none in ``kd_frame_fine_energy``
     - 748 s, 2,118 MB

Unit testbench
--------------

``dv/unit/kd_frame/tb_kd_frame.sv`` drives the unit with symbols made at the decision grid,
with superframes (training, pilots and PRBS31 data), an unknown start, a constant carrier phase
per output, a frequency offset, AWGN, swap, conjugation and a skew between the outputs. It
models kd_mimo's aligner (new setting four words after it is driven) and stamps the sideband
position as kd_mimo does. A phase-search output is modelled as the transmitted symbols turned by a
chosen quadrant, with its own gain and AWGN, and delayed by the FOE and CPR depths. The model
removes the quadrant that the unit reports, as kd_cpr does. The expected values come from the
channel that the testbench built, not from the design:

- every stamped position is compared with the superframe symbol that lane 0 carries, on both
  outputs, which also checks the start and known-symbol flags derived from it,
- the first confirmation must follow the second training and lock the third,
- swap, conjugation, reference map and quadrant must match the channel,
- the coarse offset must lie within 0.001 rad/symbol of the same estimate formed in double
  precision from the same noisy symbols (the differential correlation of the training and the
  correlation of its halves), and within 0.003 rad/symbol of the true offset, also with the
  other polarization leaking into each output at -10 dB in the 16QAM scenario,
- three corrupted trainings must not lose lock, four counted misses with a not-clean corrupted
  training between them must lose it within a superframe of the fourth miss, and reacquire
  must drop lock at once without ``lock_lost``,
- with the symbols before the training equal to the end of the first half, the coarse start
  must be one (or two) symbols early and the position still exact,
- the scale and the SNR must change only on the word that holds a superframe start, must
  match the formulas above evaluated in double precision on the symbols that the testbench
  sent two superframes earlier (0.1 % plus one LSB below, at most), must be updated at every
  superframe start but one in steady lock, and every SNR reading must lie within 0.8 dB of the
  Es/N0 set at the phase-search output,
- with X on both outputs the unit must report the same polarization at least twice in six
  superframes and never confirm, and with both polarizations present it must never report it,
- ``frame_ctrl_detected`` must rise before the first confirmation, be high whenever the
  position is valid, and be low after a loss of lock or a reacquire,
- with QPSK at 9.18 dB at the phase-search output and a wrong link there (the symbols
  conjugated, one symbol late, or half of each neighbour as after a T/2 timing error), while the
  MIMO side stays right, the unit must confirm at least twice in eight superframes, drop every
  confirmation within a superframe and never lock,
- the same wrong links switched on in lock must lose it within three 65-pilot groups plus the
  training gap and the CPR delay (836 clocks at P = 16, 140 at P = 128),
- a right link with a residual of +/-0.005 rad/symbol, which kd_cpr leaves as a sawtooth of
  +/-0.04 rad over each block of 16 symbols, must lock and hold lock for six superframes,
- with 16QAM at 8 dB at the phase-search output, a right link that is turned by a quarter turn
  over two pilots from every fourth pilot on, as slips that kd_cpr turns back (32 changes and no
  lone pilot per group), must lock and hold lock for six superframes, and the three wrong links
  above must be refused before lock and lost within the same bound in lock.

``dv/unit/kd_frame_noise/tb_kd_frame_noise.sv`` drives the arithmetic pipeline on its own with
the sums of 200 superframes of pilots at 0 to 30 dB (half of them with up to 20 degrees RMS of
phase error), 400 random triples of sums over the full input ranges and 18 triples at the limits,
each in QPSK and 16QAM. The limits are the largest sums of one superframe (every pilot at the
clamp, on its corner and turned onto an axis), the corner noise at and around 0, the radial noise
at and below 0, the corner noise at and on either side of 4.5 times the radial noise, every sum
at its saturated value, the energy alone at its maximum (where the limit needs 43 bits), and
empty sums. Every result must lie within 0.1 % plus one LSB below the formulas above with their
clamps, evaluated in double precision.

The same testbench drives ``kd_frame_pilot`` with every symbol on a corner at the clamp. Over
one superframe the three sums must equal their largest values exactly and the window must be
clean. In a second window the position steps back from 8,192 to 4,096 three times before the
last pilot, so 444 pilots are summed. Every sum must then read its maximum and the window must
not be clean. A normal superframe after it must again give the exact sums and a clean window.

The bound checker ``kd_frame_checker`` asserts that the position advances by P, the aligner
setting stays in range and steady while the position is valid, the pulses last one clock,
lock rises one superframe or more after the first confirmation and falls only on a loss or
reacquire (a loss no sooner than three superframes after lock), the scale and SNR change only
while locked on the clock before a superframe start reaches the CPR output, the same-polarization
report is a pulse, the detected flag is high with a valid position and low after a loss or a
reacquire, every fine result comes at least ``FINE_WORDS + 8`` clocks after its window was armed
and after the last cancel, and no output is unknown.

.. list-table:: Unit test results
   :header-rows: 1

   * - Scenario
     - P = 16
     - P = 128
   * - QPSK, 12 dB, +0.2 rad/symbol, swap and conj, Y one symbol ahead, loss and reacquire
     - pass
     - pass
   * - 16QAM, 18 dB, -0.3 rad/symbol, conj, Y two symbols behind, -10 dB crosstalk until lock
     - pass
     - pass
   * - QPSK noiseless, coarse start one symbol early
     - pass
     - pass
   * - QPSK noiseless, coarse start two symbols early, swap, Y one symbol behind
     - pass
     - pass
   * - Noise estimate, QPSK at 9 dB with gain 0.9 (in the first scenario)
     - pass, SNR 8.66 to 9.56 dB
     - pass, SNR 8.70 to 9.34 dB
   * - Noise estimate, 16QAM at 16 dB with gain 1.05 (in the second scenario)
     - pass, SNR 15.78 to 16.30 dB
     - pass, SNR 15.92 to 16.24 dB
   * - QPSK, 15 dB, noise estimate at 20 dB with gain 0.8
     - pass, SNR 20.16 to 20.64 dB
     - pass, SNR 19.89 to 20.22 dB
   * - X on both outputs, same-polarization report
     - pass, 3 reports
     - pass, 2 reports
   * - 16QAM, 8 dB at the phase-search output, slips over two pilots from every fourth pilot
     - pass
     - not run
   * - 16QAM, 8 dB at the phase-search output, conjugated, one symbol late and T/2 links, before
       lock and in lock
     - pass, every confirmation refused, lock lost 562 clocks after each fault (bound 836)
     - not run

The P = 16 column was run again with the radial limit of the noise estimate and with the 16QAM
pilot count, and the P = 128 column was not. With the former count of changes in 16QAM, the
slip scenario never locked. In a copy of the testbench outside the suite that printed the
counts, the wrong links in 16QAM gave 17 to 20 lone pilots per group conjugated, 13 to 27 at T/2
and 22 to 47 one symbol late, against the limit of 15. The conjugated link therefore passes the
check by a small margin, because its turns take only two values (see the limits above).

With the halves in the coarse offset the P = 16 run (seed 1) gave 39 loads within 5.4e-5
rad/symbol of the double-precision reference and within 3.0e-4 of the true offset. The
differential correlation alone, formed in double precision on the same symbols, was up to
3.7e-3 off the true offset, and with the -10 dB crosstalk of the 16QAM scenario it was 1.1e-3
off where the load was 1e-6 off. The P = 128 column predates this change. The test takes about 12 s to run at P = 16 and 20 s at P = 128. The test was also run from random initial state (``--x-initial unique`` with three
seeds) at P = 16. It was not run in a four-state simulator.
