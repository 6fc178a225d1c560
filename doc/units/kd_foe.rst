kd_foe frequency offset NCO
===========================

kd_foe removes the carrier frequency offset with a 24-bit NCO that advances one increment per
symbol. Lane ``k`` of a word is turned back by ``phi0 + k * inc``, and ``phi0`` moves by
``P * inc`` from one word to the next. The unit is exactly 6 clocks deep.

The increment comes from one of two places. With MODE.FOE_TRACK_ENABLE at 0 it is the FOE
register (FOE.INC), as a fixed setting. With FOE_TRACK_ENABLE at 1 it comes from a frequency
loop. The loop is loaded with the coarse estimate of kd_frame and then tracks the residual offset
with a fourth-power differential-phase estimator on the derotated output. The estimator and the
loop sit beside the data path and add no clock to it.

One NCO step is ``2*pi / 2^24`` rad per symbol, which is 2,929.7 Hz at P = 128 (49.152 GBd) and
366.2 Hz at P = 16 (6.144 GBd). An offset of 2.5 GHz is 0.32 rad per symbol, or about 853,000
steps.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input register, the NCO holds ``phi0`` and ``inc`` of this word
   * - 2
     - lane offsets ``k * inc``
   * - 3
     - lane phase and table index
   * - 4
     - table lookup, pre-add ``re + im``
   * - 5
     - three multiplies, alone in their stage (operands up to 14 bits)
   * - 6
     - quarter turn, rounding and saturation

Structure
---------

The unit is built from slice modules, so that hierarchical synthesis maps each datapath once
however large P is. The per-lane and per-symbol work sits in two slices, and the top level keeps
the NCO, the loop, the lane offsets and the sideband. Every slice takes its lane constant
through a port (the lane offset ``k * inc`` is formed at the top level as a fold of at most four
shifted increments and registered there in stage 2), so all instances of a slice share one body.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
     - Instances at P = 128
   * - ``kd_foe_phase``
     - lane phase, table index and lookup, stages 3 and 4
     - 128
   * - ``kd_foe_rotate``
     - input register, pre-add, three multiplies, quarter turn, rounding and saturation of one
       symbol, stages 1 to 6, and the quadrant register of stage 5
     - 256
   * - ``kd_foe_detect_term``
     - one estimator term, estimator stages 1 to 5
     - 32
   * - ``kd_foe_detect_sum``
     - sum of the 32 terms of one component, estimator stages 6 to 8
     - 2
   * - ``kd_frame_cordic_pipe``
     - half-plane turn and the 16 CORDIC steps, two per stage, estimator stages 9 to 17
     - 1

The estimator has 32 terms at every P. The saturation flags of all symbols are ORed at the top
level into ``foe_ctrl_sat``.

Three registers sit where they do for timing, and none of them changes a value or a latency:

- The lane offsets are registered at the top level, so ``kd_foe_phase`` takes them from a flop.
  Before, the sums of up to four shifted increments ran into the slice port, where the synthesis
  budget leaves half the period.
- The quadrant is registered inside ``kd_foe_rotate``, so the saturation flag starts at flops of
  the slice. Before, it ran from the quadrant input through the turn and the clip to the flag
  output, which is a path from a port straight to a port.
- Every CORDIC stage register sits in one module, ``kd_frame_cordic_pipe``, which kd_frame uses
  too. The two dependent 25-bit adds of a stage then run between two flops of that module and
  get the whole period, where a module per stage left them half of it.

NCO
---

``phi0`` resets to 0. It advances on every clock, whether the word is valid or not, because the
carrier keeps turning while the data is invalid:

``phi0(n+1) = (phi0(n) + P * inc(n)) mod 2^24``

where ``inc(n)`` is the increment of word ``n``, the word in stage 1. ``foe_adapt_phase`` is
``phi0`` of the word leaving the unit, and ``foe_adapt_inc`` and ``foe_ctrl_inc`` are its
increment, all three aligned with ``foe_cpr_data``. ``foe_ctrl_inc`` is the increment in use,
signed, in NCO steps (Hz per LSB as above).

The unit keeps active copies of FOE.INC, MODE.FOE_TRACK_ENABLE, FOE_LOOP.KP_SHIFT and
FOE_LOOP.KI_SHIFT (reset 0, 0, 14, 14). They are loaded from the pending set in the clock when
``mimo_foe_sb.commit`` is high at the input. Below, a value "next" is the value the active copy
takes in that clock, that is the pending value on a commit word and the held value otherwise.

The increment register ``inc`` (reset 0) belongs to the word in stage 1. In every clock

* ``inc <= INC_next`` when FOE_TRACK_ENABLE_next is 0,
* ``inc <= sat24(floor(freq / 2^16) + prop)`` when FOE_TRACK_ENABLE_next is 1,

where ``freq`` and ``prop`` are the loop registers below and ``sat24`` clips to
``[-2^23, 2^23 - 1]``. With tracking off, the marker word is therefore the first one turned with
a new FOE.INC, as before. With tracking on, a change of ``freq`` or ``prop`` in clock ``t``
reaches the word in stage 1 in clock ``t + 2``.

Frequency loop
--------------

The loop state is ``freq`` (40 bits signed, 16 fraction bits, in NCO steps), ``rate``
(48 bits signed, 32 fraction bits, in NCO steps per update) and ``prop`` (24 bits signed), all
reset to 0, and a hold-off counter ``blank`` (reset 0). In every clock the first matching rule
applies:

.. list-table::
   :header-rows: 1

   * - Condition
     - ``freq``
     - ``rate``
     - ``prop``
     - ``blank``
   * - FOE_TRACK_ENABLE_next = 0, or ``ctrl_all_seq.reacquire``
     - ``INC_next * 2^16``
     - 0
     - 0
     - 24
   * - ``frame_foe_coarse_valid``
     - ``frame_foe_coarse_inc * 2^16``
     - 0
     - 0
     - 24
   * - ``blank`` > 0
     - hold
     - hold
     - hold
     - ``blank - 1``
   * - update (below)
     - ``sat40(freq + floor(e * 2^16 / 2^KI_SHIFT) + floor(rate / 2^16))``
     - ``sat48(rate + e * 2^(31 - 2 * KI_SHIFT))``
     - ``floor(e / 2^KP_SHIFT)``
     - 0
   * - otherwise
     - hold
     - hold
     - hold
     - 0

``sat40`` and ``sat48`` clip to the 40-bit and 48-bit signed ranges. Both sums are formed
exactly before the clip, and the ``freq`` sum uses ``rate`` from before the update. An update
takes place in a clock when the estimate ``e`` of an eligible word arrives,
``ctrl_all_seq.foe_track`` is 1 and ``ctrl_all_seq.freeze`` is 0. A word is eligible when its
own output sideband and that of the word before it have ``clean`` set. Tracking off keeps
``freq`` equal to the increment in use, so switching it on starts the loop from the increment
the NCO already has. The coarse estimate is ignored while tracking is off, and a reacquire
returns the loop to FOE.INC.

``blank`` drops the estimates that were measured, in full or in part, with the increment from
before a load. A load in clock ``t`` first reaches the estimate that arrives in clock ``t + 25``,
so the estimates of clocks ``t + 1`` to ``t + 24`` are dropped.

The estimator measures a frequency error, so ``freq`` and ``rate`` form a second-order loop on
the frequency. ``freq`` removes a constant offset, and ``rate`` removes the standing lag that a
linear sweep would otherwise leave (``2^KI_SHIFT`` times the change of the offset per update).
With the frequency gain ``K1 = 2^-KI_SHIFT`` and the sweep gain ``K1^2 / 2`` the damping is
0.707 at every KI_SHIFT. The natural frequency is ``K1 / sqrt(2)`` per update, and after the
start of a sweep the error peaks at about 0.65 of the old standing lag and then decays. The
estimates arrive about 24 clocks after the increment they measure, which keeps the loop stable
down to KI_SHIFT = 6.

``prop`` adds ``e / 2^KP_SHIFT`` of the last estimate, which is white jitter on the increment
and turns into phase noise at the output, because at P = 128 a word moves ``phi0`` by
128 increments. The fourth power over only 32 terms is noisy in 16QAM, and we expect single
estimates to scatter by roughly 0.3 rad per symbol. At KP_SHIFT = 6 that would put a random
phase step of the order of 0.5 rad on every word at P = 128, so KP_SHIFT resets to 14 and the
integral paths do the work. The error decays at ``K1 * s / 2`` per update, where ``s`` is the
slope of the estimator, so the loop time constant is ``2^(KI_SHIFT+1) / s`` updates. The slope
falls below 1 in noise and at large offsets, because the noise wraps around +/-pi/4.

Loop gain in 16QAM
------------------

KI_SHIFT resets to 14. The estimate of one word is close to noise in 16QAM at the Es/N0 of the
accuracy target, and the integral path turns that noise into a random walk of the increment.
A walk of 1e-2 rad per symbol turns the 33-symbol window of kd_cpr by 0.33 rad end to end, which
16QAM at that Es/N0 does not survive without loss. At the former reset value of 12 the
top128:accuracy:fo_ghz=0 test on seed 2, then run at 14.12 dB, ended 1.05e-2 rad per symbol off
with a BER of 1.31e-2 against the 1.1e-2 it allows.

We measured the walk on the unit with 16QAM at 14.12 dB, no offset and no coarse load. This is
the walk part of the unit test, seed 1, two runs of 60,000 words at P = 16, which updates once
per clock as at P = 128.

.. list-table::
   :header-rows: 1

   * - KI_SHIFT
     - rms walk (rad/symbol)
     - peak walk (rad/symbol)
   * - 12
     - 6.4e-3
     - 2.2e-2
   * - 13
     - 4.5e-3
     - 1.3e-2
   * - 14
     - 2.5e-3
     - 6.6e-3
   * - 15
     - 1.1e-3
     - 3.0e-3

The rms walk follows ``2^(-KI_SHIFT/2)``, as a walk driven by white estimator noise should, up
to KI_SHIFT 14. At 15 the time constant is longer than the run. Seeds 2 and 3 at KI_SHIFT 14
gave an rms of 3.1e-3 and 3.4e-3 and peaks of 6.9e-3 and 7.7e-3.

We compared three ways to a quieter loop in the same-algorithm double receiver at 14.12 dB with
static taps over seeds 1 to 10. That receiver has no sweep integrator.

.. list-table::
   :header-rows: 1

   * - Variant
     - Mean BER
     - Worst BER
   * - KI_SHIFT 12, 16 lanes per polarization (former reset)
     - 1.029e-2
     - 1.137e-2
   * - KI_SHIFT 13
     - 0.998e-2
     - 1.020e-2
   * - KI_SHIFT 14
     - 0.989e-2
     - 0.996e-2
   * - KI_SHIFT 12, all 128 lanes
     - 0.986e-2
     - 0.990e-2
   * - KI_SHIFT 12, 64 lanes
     - 0.990e-2
     - 0.993e-2
   * - ``H`` summed over 8 words, one update per 8 words at KI_SHIFT 9
     - 1.005e-2
     - 1.039e-2

All 128 lanes give the best figure, but the estimator costs eight multiplies per term, so it
would grow from 256 to 2,048 multiplies at P = 128, nearly three times the derotation itself.
Summing ``H`` over several words costs no multiplies, but at the same loop bandwidth it gained
less than KI_SHIFT 14 in the double receiver, and it changes the meaning of KI_SHIFT, the
blanking after a load and the bit-exact model. A gain that depends on the modulation would
hide a second loop behaviour behind MODE. The slower reset value gives nearly all of the gain
of the full estimator with no hardware, so we chose it. Software that runs QPSK or needs a
faster loop can commit a smaller KI_SHIFT.

On the design, top128:accuracy:fo_ghz=0 (``build/top128/Vtb +test=accuracy +fo_ghz=0
+seed=<n>``) gave at 14.12 dB, on an earlier tree:

.. list-table::
   :header-rows: 1

   * - Seed
     - KI_SHIFT 12
     - KI_SHIFT 14
   * - 1
     - 1.041e-2, increment 1.3e-3 off
     - 1.002e-2, 1.2e-3 off
   * - 2
     - 1.314e-2, 1.05e-2 off
     - 1.027e-2, 4.3e-3 off
   * - 3
     - 1.046e-2, 8.2e-3 off (earlier build)
     - not run to the end

The increment error is FOE_INC_MON against the channel at the end of the run. On seed 2 the
increment still drifts upwards through the run, to 4.8e-3 rad per symbol at the most, but the
bit errors of both polarizations per 8,192 symbols stay near 624 on average (615 in the first
quarter). At KI_SHIFT 12 they climbed from 608 to 969 over the run.

The slower loop was checked against what it must still do:

- Acquisition does not wait for the loop. The sequencer leaves FOE on the coarse pulse, tracking
  is off until FRAME, and the coarse estimate loads ``freq`` directly.
- The loop does not remove a coarse error within a run. Any error inside the +/-pi/4 range of
  the estimator is pulled in at every KI_SHIFT, but at KI_SHIFT 14 the time constant is
  32,768 clocks (85 us) divided by the slope, so the error stays for the whole of a run of
  2^20 symbols at P = 128 (8,192 clocks). The accuracy therefore rests on the coarse estimate
  (see the next section).
- A linear sweep leaves no standing lag at any KI_SHIFT, because of the sweep integrator. Only
  the transient after the start of a sweep grows with ``2^KI_SHIFT``, so top16:foe_sweep
  commits KI_SHIFT 8.
- top16:foe_offset at +/-2.5 GHz starts from the coarse load and must stay within 3e-3 rad per
  symbol, which the slower loop makes easier.

Coarse offset error
-------------------

The kd_frame unit test holds the coarse estimate within 0.001 rad per symbol of the same
estimate formed in double precision from the same symbols, and within 0.003 rad per symbol of
the true offset, with -10 dB crosstalk in one scenario. We moved the coarse load of the
same-algorithm receiver by a fixed error (``accuracy_check --fo-ghz -2.5 --esn0 14.39
--cma-hold 2048 --coarse-error E``) and counted 2^20 symbols per polarization at P = 128.

.. list-table::
   :header-rows: 1

   * - Coarse error E (rad/symbol)
     - Seed 1 BER, slips
     - Seed 2 BER, slips
   * - 0
     - 0.981e-2, 1
     - 0.971e-2, 0
   * - +0.005
     - 1.060e-2, 5
     - 1.028e-2, 1
   * - +0.0075
     - 1.133e-2, 6
     - 1.101e-2, 5
   * - +0.0105
     - 1.318e-2, 22
     - 1.260e-2, 10
   * - -0.0105
     - 1.134e-2, 5
     - not run

At 14.39 dB the BER therefore stays within the 1.1e-2 of the accuracy target only while the
coarse error stays below about 0.006 rad per symbol (16,000 NCO steps). At 13.903 dB, the
Es/N0 of the target, the tests miss 1.1e-2 at 0 Hz too, and so does the same-algorithm receiver
(verification notes, Accuracy and tracking), so 0.006 rad per symbol is the bound the load is
held to rather than a margin that keeps the target. Without an added error, and with CMA holds
of 1,920 to 2,304 clocks that put the first confirmation on four successive trainings of seed 2, the
receiver loaded the offset within 1.3e-3 rad per symbol.

top128:accuracy_adapt at -2.5 GHz on seed 2 (``+fo_ghz=-2.5 +seed=2``), run at 14.39 dB on an
earlier tree, ran into this. Its
increment was 1.03e-2 rad per symbol above the offset at the end of the first window of the
count and 0.78e-2 at the end, a decay with a time constant of about 30,000 clocks, as above. It
read a BER of 1.30e-2 with 17 slip corrections during the count (31 before it). The other four
seeds at -2.5 GHz started the count between -2.6e-3 and -1e-4 rad per symbol and read 0.978e-2
to 1.004e-2. The error was already present when tracking started at FRAME. Over the roughly 960
updates up to the first window, the estimator scatter (about 0.3 rad per symbol per estimate)
moves the increment by about 6e-4 rad per symbol rms at KI_SHIFT 14, and a drift of 1e-2 would
need a mean estimate of 0.18 rad per symbol. The coarse load was therefore about 1.05e-2 rad per
symbol (28,000 NCO steps) off, against the 1.3e-3 of the double-precision receiver on the same
bits and noise. The load depends on the state of the equalizer at the training. The same
seed acquired at 20 dB (``+acq_esn0=20``, CMA for 1,686 clocks) started the count 1.2e-3 rad per
symbol off and read 0.988e-2, and with CMA held for 2,048 clocks in manual mode
(``+cma_hold=2048``) it started 5.8e-3 off and read 1.011e-2. In the failing run the convergence
test ended CMA after 1,938 clocks.

The same-algorithm receiver made such loads too, with the differential correlation alone. With
the 500 kHz linewidth of the tracking test at 0 Hz it once loaded 1.31e-2 rad per symbol off
with the SOP of tracking seed 5 and 1.80e-2 off with that of seed 3. The receiver of the
present tree no longer repeats these two draws (0.8e-3 and 1.1e-3), but a sweep over random
SOPs does (below). The large errors come from the coarse algorithm at some equalizer states, not
from the fixed-point path.

We traced them in that receiver. Every load more than 3e-3 rad per symbol off came with an SOP
within 4 degrees of theta = 90 on the Poincare sphere, where both polarizations arrive with
equal power and CMA leaves the most crosstalk at the training. The differential correlation
of an output that still carries the other polarization picks up the steps of the other training
table and the cross terms between the tables, which do not average out over 255 symbols. The
kd_frame note gives the size of this bias. The correlation of the second training half with
the first has none, because a static equalizer repeats the training with period 128 whatever it
mixes.
kd_frame now takes the fine part of the estimate from that correlation (see the kd_frame note,
Coarse frequency offset). The design run above has not been traced, because the testbench does
not print ``frame_foe_coarse_inc``.

Draws of the sweep (``accuracy_check --esn0 14.39 --symbols 1048576 --trace``) show the
effect, with the load error and the BER at P = 128:

.. list-table::
   :header-rows: 1

   * - Draw
     - differential correlation alone
     - with the halves
   * - ``--seed 549 --fo-ghz 0 --cma-hold 800 --linewidth 500e3 --sop 86.2398,332.1781``
     - 6.86e-3 off, BER 1.098e-2, 8 slips
     - 2.8e-4 off, BER 1.002e-2, 1 slip
   * - ``--seed 549 --fo-ghz -2.5 --cma-hold 800 --sop 86.2398,332.1781``
     - 3.98e-3 off, BER 1.012e-2
     - 9.0e-5 off, BER 0.973e-2
   * - ``--seed 331 --fo-ghz -2.5 --cma-hold 1200 --sop 90.8796,310.4854``
     - 1.68e-2 off
     - 4.2e-5 off

The last draw also leaves the Y output of the equalizer broken (MER about 3 dB, BER near 0.2
with either load), which is a weakness of the adaptation and not of the load. The load errors
over 591 such draws are in the kd_frame note. On the design with the halves, top16:foe_offset
(seed 1) read the increment 6e-5 rad per symbol off at lock at +2.5 GHz and 3e-5 at -2.5 GHz.
top128:accuracy_adapt at -2.5 GHz on seed 2 (``+fo_ghz=-2.5 +seed=2``), run at 14.34 dB on an
earlier tree, started the count with the increment less than 1e-4 rad per symbol off, stayed
within 8e-4 of the offset over the count and read a BER of 1.004e-2 with no slip correction
during the count (one before it). DD with lock came after 1,229 clocks with no reacquisition.
The start move also changed this run since the failing one above, so the two runs differ in
more than the coarse load. At 13.903 dB the same run reads 1.3232e-2 (verification notes,
Accuracy and tracking).

A faster loop is no remedy in 16QAM. The same run with ``+foe_ki=10`` started the count at the
same error, then walked between -1.07e-2 and +2.33e-2 rad per symbol and read 2.49e-2 with 319
slip corrections. Removing 1e-2 rad per symbol to within 2e-3 from estimates that scatter by
0.3 rad per symbol takes over 20,000 of them, which is longer than the count at any gain.

Estimator
---------

The estimator takes the derotated output. For every word it uses lanes 0 to 15 of each
polarization, and the symbol before lane 0 is lane ``P-1`` of the previous output word. For
symbols ``z(k) = a + jb`` and ``z(k-1) = c + jd`` (13 bits each) and ``k = 0..15``, per
polarization:

#. ``D = z(k) conj(z(k-1))``, exactly: ``D.re = a*c + b*d``, ``D.im = b*c - a*d``.
#. ``x = clip12(floor(D / 2^10))`` per component, ``clip12`` to ``[-2048, 2047]``.
#. ``x^2`` exactly: ``Q.re = (x.re + x.im)(x.re - x.im)``, ``Q.im = 2 * x.re * x.im``.
#. ``y = clip12(floor(Q / 2^11))`` per component.
#. ``y^2`` exactly as in step 3, giving ``F``.
#. ``h = floor((F + 128) / 2^8)`` per component (17 bits). This step rounds, because a floor
   here would bias the estimate by about -2e-3 rad per symbol.

The 32 values of ``h`` of both polarizations are summed exactly (22 bits) into ``H``. For any
QPSK or 16QAM symbols the mean of ``H`` lies on the positive real axis turned by ``4 * dphi``,
where ``dphi`` is the residual phase step per symbol, so the range is +/-pi/4 per symbol (about
+/-6 GHz at P = 128).

The angle of ``H`` comes from a 16-step vectoring CORDIC in NCO units (``2*pi = 2^24``). When
``H.re < 0`` the vector is first negated and the angle starts at ``2^23``, otherwise it starts at
0 (``x = H.re``, ``y = H.im``, 25-bit coordinates). Step ``i = 0..15`` does

* for ``y >= 0``: ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)``, ``angle = angle + A(i)``,
* for ``y < 0``: ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``angle = angle - A(i)``,

with ``A(i) = floor(2^24 * atan(2^-i) / (2*pi) + 0.5)`` and the angle kept modulo ``2^24``.
The estimate is ``e = floor(angle_s / 4)``, where ``angle_s`` is the final angle read as a
signed 24-bit value, so ``e`` lies in ``[-2^21, 2^21)`` NCO steps.

A word that is on ``foe_cpr_data`` in clock ``c`` delivers its estimate in clock ``c + 17``. An
increment that the word in stage 1 first uses in clock ``x`` is fully contained in the estimate of
clock ``x + 23``.

.. list-table::
   :header-rows: 1

   * - Estimator stage
     - Work
   * - 1
     - four multiplies alone (13-bit operands)
   * - 2
     - the two sums of ``D``, scale and clip, pre-add for the square
   * - 3
     - two multiplies alone (13-bit operands)
   * - 4
     - scale and clip, pre-add
   * - 5
     - two multiplies alone
   * - 6 to 8
     - sum of 32, two adder levels per stage
   * - 9
     - CORDIC half-plane turn
   * - 10 to 17
     - CORDIC steps, two per stage

Derotation
----------

For lane ``k`` with ``phi = (phi0 + k * inc) mod 2^24`` we round the phase to 10 bits,

``i10 = floor(((phi + 8192) mod 2^24) / 16384)``

and split it into a quadrant ``q`` (bits 9:8) and a table entry ``e`` (bits 7:0). The generated
table (``rtl/gen/gen_kd_foe_table.py``) holds, for ``e = 0..255``,

``C(e) = floor(2048 * cos(pi * e / 512) + 0.5)`` and
``S(e) = floor(2048 * sin(pi * e / 512) + 0.5)``

stored as ``C``, ``C + S`` and ``C - S``. ``C(0) = 2048`` fits because the table entries are
unsigned. The same generator writes the CORDIC angles ``A(i)``.

For a symbol ``a + jb`` (13 bits each) the exact products are

* ``R = a*C + b*S``
* ``I = b*C - a*S``

which the hardware forms with three multiplies, ``K1 = C*(a+b)``, ``K2 = a*(C+S)`` and
``K3 = b*(C-S)``, as ``R = K1 - K3`` and ``I = K1 - K2``. The quarter turn by ``(-j)^q`` is
applied to the exact sums:

.. list-table::
   :header-rows: 1

   * - q
     - turned real part
     - turned imaginary part
   * - 0
     - R
     - I
   * - 1
     - I
     - -R
   * - 2
     - -R
     - -I
   * - 3
     - -I
     - R

Each turned part ``x`` leaves as ``floor((x + 1024) / 2048)``, saturated to [-4096, 4095].
Rounding happens once, after the quarter turn, so it is the same in every quadrant. With
``inc = 0`` and ``phi0 = 0`` the entry is 0 and the output equals the input bit for bit.

The phase is resolved to 2*pi/1024. On a 16QAM corner point (1,086 LSB) the worst-case error is
3.3 LSB from the phase step, 0.4 LSB from the table and 0.7 LSB each from input and output
rounding.

Saturation
----------

Only the final clip can saturate. It needs a symbol outside the circle of radius about 4,094,
which no symbol inside the kd_mimo clamp (magnitude at most 4,073) reaches. ``foe_ctrl_sat`` is high for a valid word in
which any component of either polarization was clipped, and it is low for invalid words. The
clips inside the estimator are not counted, because they only limit the weight of a few large
symbols in the estimate.

Synthesis and timing
--------------------

``make synth UNITS=kd_foe`` (P = 128, slow corner, before placement) gives 1,244,987 cells and no
failing register path.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst register path slack
   * - ``kd_foe``
     - +195 ps, from the estimator error input (24 cells)
   * - ``kd_foe_detect_term``
     - +202 ps
   * - ``kd_foe_rotate``
     - +237 ps, from the cosine input
   * - ``kd_frame_cordic_pipe`` (the 25-bit instance of the estimator)
     - +609 ps
   * - ``kd_foe_detect_sum``, ``kd_foe_phase``, ``kd_foe_detect``
     - +693 ps and more

Two paths run from a module input straight to an output, both wires with no cell: the quadrant
from one ``kd_foe_phase`` to its two ``kd_foe_rotate`` in ``kd_foe`` and a symbol to the two
estimator terms that read it in ``kd_foe_detect`` (-100 ps each). Each has a fanout of two, so we
left them as they are.

The same flow on the unit before the three register moves above gave 1,250,033 cells with two
failing register paths, -70 ps from the increment register through the lane offset sum to the
``kd_foe_phase`` offset port, and -3 ps through the CORDIC steps 14 and 15. It also listed the
quadrant input of ``kd_foe_rotate`` through the turn and the clip to the saturation flag output
(23 cells) as a port-to-port path.

Verification
------------

The unit testbench (``dv/unit/kd_foe``) checks every output bit against a model of the
arithmetic above, written in SystemVerilog real and integer arithmetic with its own copy of the
table formula. It runs 3,600 words at P = 16 in four parts, all with FOE_TRACK_ENABLE at 0:

* random full-range symbols with ``inc = 0``, which must pass bit for bit,
* 16QAM points turned by a known ramp of 0.1 rad per symbol, then of -0.32 rad per symbol (the
  2.5 GHz offset at full rate), with 10 % invalid words in the stream, where the output must sit
  on one fixed rotation of the grid within 5.2 LSB,
* symbols at the rails turned by 45 degrees per symbol, which must raise ``foe_ctrl_sat``,
* a reset of three clocks in mid-traffic, after which ``phi0`` and the increment restart at 0.

The sideband, ``phi0`` and the increment are checked on every word. The bound checker
(``dv/bind/kd_foe_checker.sv``) holds the sideband depth, the NCO step between successive
words, increment changes only on a commit word while tracking is off, saturation only on valid
words and known control outputs.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - P = 16
     - pass, worst ramp error 4.58 LSB, 179 saturated words, run 0.03 s
   * - P = 128
     - pass, worst ramp error 4.54 LSB, 176 saturated words, build 11 s, run under 1 s

These results predate the frequency loop, which the unit testbench checks in two more parts,
both at P = 16 with tracking on and against the channel rather than a model:

* QPSK at 14 dB and 0.3 rad per symbol (2.3 GHz at the full rate) at KI_SHIFT 12: pull-in from
  0, a coarse pulse 20,000 steps low that must appear exactly on ``foe_ctrl_inc`` for the 25
  words it is held, pull-in from it, a sweep down to -0.3 rad per symbol over 60,000 words, and a
  reacquire that must return the increment to FOE.INC. The increment must lie within 4e-3 rad
  per symbol of the channel over the last 2,000 words of each step.
* 16QAM at 14.12 dB with no offset at the reset gains, two runs of 60,000 words, where the
  increment must stay within 1e-2 rad per symbol of the channel (the walk above).

The bit-exact test (``dv/bitexact/tb_bx_foe.sv``) compares every output word and the increment,
and so ``freq``, ``rate`` and ``prop`` through it, with the C model of the rules above, including
the sweep integrator. Its stimulus is random symbols with random coarse pulses, reacquires,
freezes and loop gains. A loop unit test with offsets of +/-2.5 GHz and a noisy sweep checked
against that model is not written yet.

At the top level (``make test``, top16:foe_sweep, seed 1) the loop with the sweep integrator
followed a sweep from -2.5 to +2.5 GHz over twelve superframes at KI_SHIFT 8 with a worst
increment error of 0.0130 rad per symbol against the test's limit of 0.0163, no bit error and no
loss of lock. The loop without it lagged by 0.0175 rad per symbol in the same test.

For the first 6 clocks after reset the sideband is the reset value, and the data,
``foe_adapt_phase`` and the increment outputs are undefined.
