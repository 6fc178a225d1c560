kd_adapt
========

kd_adapt owns the equalizer taps and adapts them. It takes one 16-symbol block per polarization
from every MIMO output word, forms an error for each symbol of the block, correlates the errors
with the T/2 input samples that produced those symbols, and adds the scaled gradient to wide
tap accumulators. The new set goes to kd_mimo whole. The unit also steers the timing loop from
the energy centre of the taps (COG) and reinitializes the Y row when both outputs converge on
one polarization.

The loop from a tap set taking effect in kd_mimo to the first set that contains the gradient of
a symbol filtered with it is 44 clocks at every P and in every mode.

Cycle numbering
---------------

All timing in this note is counted from the cycle ``L`` in which a word is on
``timing_adapt_data``. A value "in cycle ``c``" is on a port or a register output during that
cycle. The same word is on ``mimo_adapt_data`` in ``L + 9``, its NCO phase is on
``foe_adapt_phase`` in ``L + 15``, and its block phases are on ``cpr_adapt_phase`` in
``L + 31``.

Samples are counted as in the kd_mimo note. Sample ``i`` of the word in cycle ``L`` is
``x_c[i]`` for input polarization ``c`` (0 = X, 1 = Y), and a negative index ``i`` means sample
``2P + i`` of the word that was on the port in cycle ``L - 1``. Tap ``t`` from input ``c`` to
output ``r`` is ``w[r][c][t]``.

Tap store
---------

Every tap component is held in a 26-bit signed accumulator ``acc`` with 14 fraction bits below
the tap LSB. The tap in use is

.. code-block:: text

   tap = acc >>> 14                                 (12-bit, always in -2047 .. 2047)

and ``adapt_mimo_taps`` shows the taps in use at all times. A shadow set of 60 12-bit taps holds
what software writes. Addresses are as before, ``(out_pol * 2 + in_pol) * 15 + tap``, giving
XX (0 to 14), XY (15 to 29), YX (30 to 44) and YY (45 to 59). XY is the tap from input Y to
output X. Addresses 60 to 63 are not mapped.

Both sets reset to a centre spike, 1024 + j0 on tap 7 of XX and YY and zero elsewhere, with all
fraction bits 0. This is also kd_mimo's reset set.

Block choice
------------

A block index ``b`` resets to 0 and steps by one modulo P/16 on every clock after reset,
whatever the data. The word on ``timing_adapt_data`` in a cycle uses the index of that cycle,
and its gradient block is lanes ``16b`` to ``16b + 15`` of its MIMO output word, on both
output polarizations.

- At P = 128 the index runs 0, 1, ..., 7, 0, ..., so every lane position is used once in eight
  words.
- At P = 16 there is one block and ``b`` is always 0.

Input window
------------

In cycle ``L`` we copy a 53-sample window per input polarization into the delay line:

.. code-block:: text

   win_c[i] = x_c[32b - 21 + i]          i = 0 .. 52, c = 0, 1

For ``b = 0`` the first 21 samples come from the previous word, so the unit keeps the last 21
samples of every word. The window covers all 15 taps of all 16 symbols for every aligner setting
from -2 to +2. It waits in a ``kd_ram_1r1w`` delay line (2,120 bits a word) until the errors of
its block are ready.

The aligner setting of each output polarization, ``d_r``, is the value on
``frame_adapt_align[r]`` in cycle ``L + 5`` (three-bit two's complement), clamped to -2 .. +2 as
kd_mimo clamps it. That is the setting kd_mimo applies to the word leaving it in ``L + 9``.
Symbol ``l`` (0 to 15) of the block of output ``r`` was then filtered from

.. code-block:: text

   u_rcl[t] = win_c[2l + 18 - 2 d_r - t]           t = 0 .. 14

so the aligner offset moves the window index by two samples per symbol.

Configuration and run condition
-------------------------------

The unit keeps an active copy of MODE_16QAM, ADAPT_ENABLE and every ADAPT and ADAPT_RATE field (reset values
from the register package). The copy is loaded from ``ctrl_all_cfg`` in the cycle in which
``mimo_adapt_sb.commit`` is high, and that word is the first one to use it.

Everything that decides the fate of a word is taken in ``L + 9`` from the word's sideband, the
active copy and ``ctrl_all_seq`` in that cycle, and travels with the word:

- mode: ``adapt_force ? adapt_force_mode : ctrl_all_seq.adapt_mode``,
- MODE_16QAM, the step shift ``mu`` of that mode (MU_CMA, MU_RDE, MU_PILOT or MU_DD, with
  MU_CMA_TRACK in place of MU_CMA past the gear shift below) and LEAK_SHIFT,
- the rate shift ``rho`` and the rate leak ``kappa`` (see the tap rate below):

  .. list-table::
     :header-rows: 1

     * - mode
       - ``rho``
       - ``kappa``
     * - CMA before the gear shift
       - MU_CMA + 7, or 0 when that is above 15
       - 8
     * - CMA past the gear shift
       - 0
       - 8
     * - RDE
       - 0
       - RATE_LEAK
     * - pilot and DD
       - ADAPT_RATE.RATE_SHIFT
       - RATE_LEAK

- ``pos`` and ``pos_valid``, and ``frame_adapt_ref_map``,
- the run bit, ``valid AND clean AND ADAPT_ENABLE AND adapt_run AND NOT freeze``. For the pilot
  mode ``pos_valid`` must also be 1.

The word updates the taps when its run bit is 1, and in the pilot and DD modes
``cpr_adapt_phase_valid[b]`` is also 1 in ``L + 31``. A reacquire pulse in cycle ``c`` cancels
every word with ``L + 9`` in ``c - 33`` to ``c``, so no gradient from before a reacquire lands
on the reloaded set.

Rotation to the carrier frame
-----------------------------

The pilot and DD errors are formed on the output turned back by the full carrier phase, which
is the kd_foe NCO phase plus kd_cpr's raw block estimate. With ``phi0`` and ``inc`` the values on
``foe_adapt_phase`` and ``foe_adapt_inc`` in ``L + 15`` and ``j = 16b + l``:

.. code-block:: text

   i10_l = floor(((phi0 + j * inc + 8192) mod 2^24) / 16384)
   k_rl  = (i10_l + cpr_adapt_phase[r][b]) mod 1024     (phase in L + 31)

``k`` is split into the quadrant ``q = k[9:8]`` and the entry ``e = k[7:0]``, and ``C = C(e)``,
``S = S(e)`` are the kd_foe table values (1.0 = 2048). The symbol ``y = a + jb`` of output ``r``
is turned back exactly as kd_foe turns its symbols:

.. code-block:: text

   R = a*C + b*S,  I = b*C - a*S
   (re, im) = (R, I), (I, -R), (-R, -I), (-I, R)   for q = 0, 1, 2, 3
   z = clamp(floor((x + 1024) / 2048), -2048, 2047)   per component

The raw estimate is only the phase modulo pi/2, so ``z`` sits on the grid up to a quarter turn.
The DD slicer does not care. The pilot path resolves the quarter turn per block (see below).

Errors
------

Every error ``eps`` is a complex value with 12-bit components clamped to -2047 .. 2047. A clamp
of an error is ordinary limiting during acquisition and is not a saturation event.

CMA and RDE. With ``m = a^2 + b^2`` (exact, 26 bits):

.. code-block:: text

   g   = R2 - m
   g1  = clamp(g >>> 10, -2047, 2047)
   eps = clamp(floor((y * g1 + 256) / 512), -2047, 2047)     per component

.. list-table::
   :header-rows: 1

   * - mode
     - QPSK
     - 16QAM
   * - CMA
     - R2 = 524288
     - R2 = 865075
   * - RDE
     - R2 = 524288
     - R2 = 131072 for m < 393216, 655360 for m < 917504, else 1179648

The 16QAM CMA modulus is 13.2 x 256^2, rounded down. The RDE radii are the three 16QAM rings
at 256 per level, and a value of ``m`` on a boundary takes the outer ring.

DD. Each component of ``z`` is sliced to a level ``L(v)`` in units of 256:

- QPSK: +2 for ``v >= 0``, else -2,
- 16QAM: +3 for ``v >= 512``, +1 for ``0 <= v < 512``, -1 for ``-512 <= v < 0``, -3 below.

This gives ``(alpha, beta) = (L(z.re), L(z.im))``.

Pilot. A symbol is known when ``pos_valid`` is 1 and its superframe position
``s = (pos + 16b + l) mod 16384`` is a training symbol (``s < 256``, sequence index
``s mod 128``) or a pilot (``s >= 256`` and ``s mod 64 = 0``, pilot index ``s / 64 - 4``). With
``frame_adapt_ref_map = {swap, conj}``, output ``r`` uses the sequences of polarization
``r XOR swap``, the same map kd_frame gives kd_cpr. The two bits ``c0``, ``c1`` of the symbol
come from kd_seq_pkg (bits ``2k`` and ``2k + 1``) and give

.. code-block:: text

   sr = 1 - 2 c0,  si = (1 - 2 c1) * (conj ? -1 : 1)
   (alpha_s, beta_s) = A * (sr, si)     A = 2 (QPSK) or 3 (16QAM corner)

The quarter turn of the block is found from the known symbols of that output alone. Per known
symbol we take

============  =========  =========
(sr, si)      u          v
============  =========  =========
(+1, +1)      z.im       z.re
(+1, -1)      z.re       -z.im
(-1, +1)      -z.re      z.im
(-1, -1)      -z.im      -z.re
============  =========  =========

which are ``(Re c + Im c) / 2`` and ``(Re c - Im c) / 2`` of ``c = z conj(sr + j si)``. With
``U`` and ``V`` their sums over the known symbols of the block, the quarter turn ``qp`` is 0 for
``U >= 0, V >= 0``, 1 for ``U >= 0, V < 0``, 2 for ``U < 0, V < 0`` and 3 for ``U < 0, V >= 0``.
That is the nearest quarter turn of the known symbols against the turned output, and the known
symbol in the carrier frame is ``(alpha, beta) = (alpha_s + j beta_s) * j^qp``. A block with a
single pilot resolves the turn from that pilot alone, so its error equals a corner decision.
Training blocks resolve it from all 16 symbols.

The other symbols of a pilot word are decided as in DD, and their decisions skip the quarter
turn (``qp`` is taken as 0), because the slicer leaves no quadrant to resolve.

Turning back. For DD and pilot symbols the decision goes back to the frame of ``y``:

.. code-block:: text

   (alpha', beta') = (alpha + j beta) * j^q
   X.re = alpha' * C - beta' * S
   X.im = alpha' * S + beta' * C
   eps  = clamp(floor((X + 4) / 8) - y, -2047, 2047)     per component

Gradient and update
-------------------

The gradient of a word, for every ``r``, ``c`` and ``t``, is the exact sum

.. code-block:: text

   G[r][c][t] = sum over l = 0 .. 15 of eps_rl * conj(u_rcl[t])        (27-bit signed)

Each product is formed with three multiplies (``k1 = a (e.re + e.im)``, ``k2 = e.im (a - b)``,
``k3 = e.re (a + b)`` for ``u = a + jb``, real part ``k1 - k2``, imaginary part ``k1 - k3``).
That is exact, so a model may use the plain product in any order.

Each component of each accumulator then takes, with ``mu``, ``rho``, ``kappa`` and
``lambda = LEAK_SHIFT`` carried by the word:

.. code-block:: text

   delta = G >>> mu
   acc   = clamp(acc - (acc >>> lambda) + delta + (v' >>> 8),
                 -2047 * 2^14, 2047 * 2^14 + 2^14 - 1)
   v     = clamp(v - (v >>> kappa) + ((G * 2^8) >>> rho), -(2^24 - 1), 2^24 - 1)    (rho > 0)

``v`` is the tap rate of that component, a 25-bit signed register with 8 bits below the
accumulator LSB. ``v'`` is the rate as it stood in the cycle before the update, so one update
adds the rate from before the update ahead of it. With ``rho`` = 0 the term ``v' >>> 8`` is 0
and the rate holds, which is the first-order update. The term is also 0 when a rate clear (see
the loads below) happened in the cycle before. The right-hand sides use the values before the
update.

Leakage is applied on every update, also when the gradient is zero. A clamp of any accumulator
component sets ``adapt_ctrl_sat`` for one clock, in the clock in which the new set is on the
port. A clamp of a rate is ordinary limiting and is not a saturation event.

A gradient component is below 2^26 in magnitude, so with a step shift of 3 one update moves a
tap by at most 512 LSB.

Step sizes
----------

The step shifts are set from the signal levels at the unit's ports. kd_ingest holds a mean power
of 4096 per real component, so a T/2 sample has ``|u|^2`` of about 8192. A unit-gain set
multiplies by 8 (kd_mimo drops 7 bits from a tap of 1024), so the symbols have ``|y|^2`` of about
2^19, which is the QPSK modulus R2 and the power of the QPSK decisions at 256 per level. The CMA
error is then close to ``y (1 - |y|^2 / R2)`` and the LMS error is ``d - y``, both in symbol
units.

We normalize taps to 1024, symbols to 724 and samples to 90.5. Because 724 x 90.5 / 2^24 is
2^-8 within 0.1 %, one update changes a normalized tap by

.. code-block:: text

   dw = 2^-(mu + 8) * sum over the 16 symbols of e * conj(u)        (normalized e, u)

which is a step of 2^-(mu + 4) on the mean gradient of the block. Near convergence the gain
error of a row then shrinks by ``g * 2^-(mu + 4)`` per update, with ``g`` = 1 for the LMS
errors, 2 for QPSK CMA and ``2 R2 / 2^19`` = 3.3 for 16QAM CMA. The fastest modes are about twice
as fast, because the signal fills only half of the T/2 band and its spectrum there is about 2.

The update loop carries 44 clocks of delay. A first-order loop with gain ``k`` per update and
delay ``D`` is stable for ``k D`` below pi/2 and rings little below about 0.7. That bounds the
shifts from below, and the reset values sit at that bound for the DD and CMA modes:

.. list-table::
   :header-rows: 1

   * - field
     - reset
     - gain per update
     - time constant (clocks)
     - fastest mode, ``k D``
   * - MU_CMA
     - 4
     - 1/128 (QPSK), 1/78 (16QAM)
     - 128, 78
     - 0.69, 1.1
   * - MU_RDE
     - 4
     - about 1/100
     - about 100
     - 0.9
   * - MU_PILOT
     - 2
     - 1/64
     - 64
     - 1.4
   * - MU_DD
     - 3
     - 1/128
     - 128
     - 0.69

The gradient always takes one 16-symbol block per clock, so these figures hold in clocks at every
P. The pilot step is twice the DD step and lies between the ringing bound and the stability
bound. It lasts only 64 clocks (128 in QPSK) before DD, and it takes out most of the lag that
the taps build up behind a turning SOP through RDE, so the DD mode starts close to its settled
error. The verification notes (Words after lock) give the figures.

MU_CMA_TRACK (reset 8) is the CMA step after the gear shift below. Its time constant is about
1,250 clocks in 16QAM and 2,048 in QPSK.

Leakage removes ``acc >>> lambda`` on every update. Against the gradient of a converged row it
leaves a gain error of ``2^(mu + 4 - lambda) / g``, which is 0.4 % (0.03 dB) for DD and QPSK CMA
at the reset values, and it pulls taps that the signal does not constrain (the response of the
T/2 taps outside the signal band) towards zero with a time constant of 2^lambda updates.

Tap rate
~~~~~~~~

An SOP rotation at 500 krad/s on the Poincare sphere turns the Jones matrix by about 250 krad/s,
or 6.5e-4 rad per clock. The first-order DD loop (time constant 128 clocks) lags such a ramp by
its time constant plus the 44-clock delay, about 0.1 rad, and that lag mixes the two outputs. A
larger step cannot close it, because ``k D`` is already 0.69. The pilot and DD updates therefore
carry a second integrator per tap component, the rate ``v``, which integrates the gradient and
is added to the tap on every update. Without a leak of the rate the loop is of type 2 and
follows a steady ramp with no lag. The rate reaches the accumulator one clock later than the
step, which keeps every input of the accumulator sum in registers of the tap.

In normalized units the rate gain is ``b = 2^-(rho + 4)`` per update against the step
``a = 2^-(mu + 4)``, so RATE_SHIFT 13 with MU_DD 3 gives ``b = a / 2^10``. We placed it with the
roots of the loop with the 44-clock delay (no leak):

.. list-table::
   :header-rows: 1

   * - ``b / a``
     - slowest root, ``a`` = 1/128
     - slowest root, ``a`` = 1/64
     - slowest root, ``a`` = 1/32
   * - 2^-6
     - 1,115 clocks
     - 4,246 clocks
     - unstable
   * - 2^-8
     - 201 clocks
     - 186 clocks
     - 1,722 clocks
   * - 2^-9
     - 344 clocks
     - 445 clocks
     - 754 clocks
   * - 2^-10
     - 882 clocks
     - 958 clocks
     - 992 clocks

``a`` = 1/128 is the DD loop at the reset MU_DD and 1/64 its fastest modes. From 2^-9 down the
loop stays stable with four times the DD gain. Slow modes (small ``a``) are less damped.

The rate has a leak of its own, ``v >>> kappa`` per update. Without it the common phase of each
output row drifts at a steady speed, because the phase search takes up that phase and nothing
holds it, and with frequency tracking on the rate and the frequency loop share the offset in any
split. The taps then keep moving under DD (verification notes, section "Tracking and the SOP
draw"). With the leak the rate follows only what the gradient keeps asking for.

The leak means the loop is type 2 only over spans shorter than ``2^kappa`` updates. On a steady
ramp it leaves ``1 / (1 + b / (a 2^-kappa))`` of the first-order lag, a third at the reset
values. A rotation at constant rate does not move a tap along a ramp, though. The tap follows a
sinusoid of 6.5e-4 rad per clock at 500 krad/s, and there the leak hardly matters. For the
linear loop with ``a`` = 1/128 and the 44-clock delay, the tracking error at that frequency is

.. list-table::
   :header-rows: 1

   * - update
     - error, fraction of the tap motion
   * - first order
     - 8.3 %
   * - RATE_SHIFT 13, no rate leak
     - 4.8 %
   * - RATE_SHIFT 13, RATE_LEAK 11 (reset)
     - 4.3 %
   * - RATE_SHIFT 12, RATE_LEAK 15
     - 2.7 %

so the reset pair halves the lag that mixes the outputs, within the same 44-clock delay, rather
than removing it. The same-algorithm receiver puts the worst orientation at 1.192e-2 against
1.534e-2 first order. RATE_SHIFT 9 is unstable there. The reset pair (13, 11) was chosen
against both the tracking target and the tap motion on the adapt_dgd channel, and its margin
on the worst seed is about 4 %.

CMA rate. Blind convergence is slow for a reason of its own. CMA on 16QAM pulls the gain of a
row about four times harder than it pulls apart two sources or a symbol and its neighbour
(second derivatives of the cost ``4 kappa_s`` against ``2 (2 - kappa_s)`` with the 16QAM
kurtosis ``kappa_s`` = 1.32), and the fast gain mode holds MU_CMA at 4 through the 44-clock
loop. MU_CMA 3 diverges in the same-algorithm receiver. CMA before the gear shift therefore also
carries a rate, with ``rho = MU_CMA + 7`` and ``kappa = 8``. In normalized units that is
``b = a / 128`` with a leak over 256 updates, which triples the gain of modes slower than about
256 clocks and leaves the fast modes almost as they were. ``rho`` = MU_CMA + 6 rang and diverged
on some draws, and MU_CMA + 8 gave less. Past the gear shift the rate is not added and holds
(``rho`` = 0), and the clear at the end of CMA empties it before RDE.

A rate of 0.67 tap LSB per update carries a tap of 1024 at 500 krad/s. The clamp at
``2^24 - 1`` is 4 tap LSB per update, which leaves room for full-scale taps and faster rotation.
The rate saturates symmetrically and never wraps.

Interaction with leakage. The accumulator leak (LEAK_SHIFT) is unchanged and acts on every
update. On a constrained tap the rate takes up part of the pull of that leak. Taps that the
signal does not constrain decay to zero as before, and the rate leak keeps the rate from
integrating their gradient noise without bound. RATE_LEAK 0 empties the rate on every update,
which with RATE_SHIFT above MU_DD is close to the first-order update.

Interaction with the COG steer. The steer measures the taps in use, not the rates, and it moves
the timing over thousands of updates. The taps follow a steered timing through both terms, and
the rate shortens their lag behind a steady timing drift. A row centre step and the steer
accumulator are not touched by a rate clear. The steer moves more with the rate: top16
adapt_cog (seed 1) read a steer term of 130 with a spread of 113 and a centre of 7.007 (spread
0.007), where the README gives -104 with a spread of 19 for the first-order update. The test
passes, and the larger spread has not been traced.

Clears. Every rate is cleared at the end of the cycle of a software load, a reacquire, a start
move or a taken reinit, and in the cycle in which the first word decided outside CMA reaches
the gradient stage (the word decided in ``c - 33`` is not in CMA and the one decided in
``c - 34`` is, for example at the entry to RDE or, in QPSK, to the pilot mode). The last CMA
word's update then leaves no rate behind, so pilot and DD adaptation start from a zero rate. A
clear at the decision itself would let the CMA words still in the loop build the rate up again. The first update after a clear adds no rate. A reinit clears the rates of
both rows, because the mirrored Y row starts afresh and the link is then being rebuilt anyway.

CMA gear shift
~~~~~~~~~~~~~~

CMA on 16QAM never reaches a zero error, because the symbols lie on three rings and the error
pushes each one towards the single modulus R2. That self-noise makes a converged set wander at
the acquisition step. After a long CMA run the step therefore drops to MU_CMA_TRACK.

A counter takes every word whose mode is CMA and whose run bit is 1 in ``L + 9``. It is reset to
0 by the reset, a reacquire, a software load (``ctrl_adapt_tap_load``), a start move and a taken
reinit, in the cycle of the event, and it holds at 4,096. A word decided while the counter is at 4,096 in
``L + 9`` carries MU_CMA_TRACK as its ``mu``, and every other CMA word carries MU_CMA. Words
already in flight keep the step they were given.

The count equals the 4,096 clocks of the acquisition target, so a sequencer pass that meets the
target never reaches it and acquisition runs at MU_CMA throughout. The shift acts on CMA held by
FORCE or in manual mode, and on a pass that has overrun the target. After a reinit the Y row
adapts at MU_CMA again.

We measured the tap motion with the same-algorithm receiver (``accuracy_check --tap-change``) at
P = 16 on the channel of the top-level adapt_dgd test (16QAM at 30 dB, 1.475 T of DGD), with CMA
held and the change of the set over 1,024 clocks measured as that test measures it. The table
gives the mean over 17 spans from clock 6,144 on.

.. list-table::
   :header-rows: 1

   * - configuration
     - change per 1,024 clocks
   * - 16QAM, MU_CMA 4, no gear (the design before the gear shift)
     - 6.0 %
   * - the same at 60 dB
     - 6.0 %
   * - the same without the COG steer
     - 6.0 %
   * - the same without leakage
     - 5.2 %
   * - QPSK, MU_CMA 4, with and without leakage
     - 2.0 %, 0.75 %
   * - 16QAM, MU_CMA 5, 6, 7 and 8 throughout
     - 4.0 %, 2.8 %, 2.4 %, 2.5 %
   * - 16QAM, gear to MU_CMA_TRACK 7 or 8 after 4,096 words
     - 2.0 %, 1.8 %
   * - the same without leakage
     - 1.2 %, 0.7 %

The motion does not change with the noise or the steer and falls by about the square root of
two per step halving, which makes it CMA self-noise. At the small steps the leakage adds most of
what is left, and that part is the slow settling of taps that only the leakage holds. With the
gear and LEAK_SHIFT 15 the change falls from 2.2 % at 6,144 clocks to 1.2 % at 40,960, and
with LEAK_SHIFT 13 it falls to 1.0 % by 25,000 clocks. Past about 20,000 clocks of CMA in 16QAM the COG steer walks to its clamp and
single spans then reach 4 %, which the gear shift does not address. The figures are the same at
P = 128 and for other SOPs.

Pipeline and update delay
-------------------------

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - L
     - window of block ``b`` into the delay line
   * - L + 5
     - aligner settings sampled
   * - L + 9
     - block symbols, mode, run bit, position and reference map taken
   * - L + 15
     - lane phase indices ``i10``
   * - L + 31
     - block phases added, table lookup, squares for CMA and RDE
   * - L + 32 to L + 33
     - turning back (three multiplies, then round to ``z``), ``g1``
   * - L + 34 to L + 36
     - slice and known-symbol sums, quarter turn, turning back, error
   * - L + 37 to L + 41
     - window select and pre-add, three multiplies, adder tree (two levels per stage)
   * - L + 42
     - step shift, rate added to the step, rate step shift
   * - L + 43
     - accumulators written at the end of the cycle
   * - L + 44
     - new set on ``adapt_mimo_taps``, ``adapt_mimo_taps_load`` high

kd_mimo takes the set at the end of ``L + 44``. The update delay is therefore 44 clocks: the
set that filtered the word of cycle ``L`` was taken in ``L`` and the first set that contains that
word's gradient is taken in ``L + 44``. The 44 clocks are MIMO and aligner 9, FOE 6, CPR block
estimate 16, slice and error 6, gradient 5 and update 2. The CMA and RDE errors are ready
earlier and wait, so the delay is the same in every mode.

.. list-table::
   :header-rows: 1

   * - P
     - update delay (clocks)
   * - 16, 32, 64, 128
     - 44

Block symbols wait for the CPR estimate in a second ``kd_ram_1r1w`` delay line (2 x 16 symbols
per word). The 16 lane phase indices wait in registers.

Structure
---------

Every datapath that repeats per symbol, sample or tap is a slice module in a generate loop, and
every selection or sum across the word, the block or the taps sits in a module of its own. The
block index picks its 16 symbols and 53 window samples per polarization through one small mux per
element, so no variable part-select spans the word.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Work
   * - ``kd_adapt_block_pick``
     - 2 x 16 at the MIMO output, 2 x 53 in the window
     - one element of the gradient block from the P/16 candidates of the word, without a
       register
   * - ``kd_adapt_window``
     - 1
     - tail of the previous word and the window delay line (cycle ``L``)
   * - ``kd_adapt_known``, ``kd_adapt_known_lane``
     - 1, 16
     - position, training or pilot lookup of one lane on both polarizations (``L + 9`` to
       ``L + 11``)
   * - ``kd_adapt_error``
     - 1
     - mode and known-symbol delays, the symbol delay line
   * - ``kd_adapt_error_phase``
     - 16
     - NCO phase index of one lane and its wait for the block phase (``L + 15`` to ``L + 31``)
   * - ``kd_adapt_error_symbol``
     - 2 x 16
     - carrier rotation, decision, turning back and error of one symbol (``L + 31`` to
       ``L + 36``)
   * - ``kd_adapt_error_pilot``
     - 2
     - known-symbol sums and the quarter turn of one polarization (``L + 34`` to ``L + 36``)
   * - ``kd_adapt_gradient``, ``kd_adapt_gradient_sample``
     - 1, 2 x 2 x 45
     - aligner offset and pre-adds of one row sample (``L + 37``)
   * - ``kd_adapt_gradient_tap``
     - 60
     - three multiplies and adder tree of one tap (``L + 38`` to ``L + 41``)
   * - ``kd_adapt_tap_store``, ``kd_adapt_tap``
     - 1, 60
     - step shift, rate step, rate part and leak parts of one tap (``L + 42``), its
       accumulator, rate, shadow, step and clamps (``L + 43``), and its start set
   * - ``kd_adapt_mirror``
     - 30, one in each Y-row tap
     - mirror select of one Y-row tap for a reinit
   * - ``kd_adapt_mirror_source``
     - 1
     - source row of the mirror, new every 148 clocks
   * - ``kd_adapt_tap_read``
     - 1
     - register read-back mux over the 60 taps
   * - ``kd_adapt_cog``, ``kd_adapt_cog_tap``
     - 1, 15
     - squares, row energies and weights of one tap position (measure stages 1 to 3)
   * - ``kd_adapt_singular``, ``kd_adapt_singular_symbol``
     - 1, 16
     - coarse cross and power products of one X and Y symbol pair (``L + 10``)
   * - ``kd_adapt_start``
     - 1
     - start measure, samples registered (``L``), pair powers and Stokes components
       (``L + 1``), Stokes squares and group sums (``L + 2``), word sums (``L + 2``, ``L + 3``),
       window sums (``L + 4``) and the verdicts (``L + 5``)

The tap and gradient slices get their position as wiring or as a constant input (the tap
address, the tap offset from the centre) rather than as a parameter. Every copy then has the same
body, and ``make synth`` maps and times it once. Only the reset value and the mirror of the Y row
split ``kd_adapt_tap`` into four bodies. The lane slices of ``kd_adapt_error_phase`` and
``kd_adapt_known_lane`` still take their lane as a parameter, 16 bodies each.

``make synth`` gives each side of a cut between two modules half the period, so no logic may run
from an input of a module to one of its outputs, and logic from an input must finish in half a
period. The registers therefore sit in the module that holds the logic after them:

- ``kd_adapt_tap`` takes the step shift of the gradient and the leak part ``acc >>> lambda`` of
  the next update in ``L + 42``. The leak part is taken from the value the accumulator will hold
  in ``L + 43``, so the update and its clamp flag start from registers of the tap. The rate step
  (a shift of the gradient, limited to twice the rate range by a check of its top bits), the
  rate part ``v' >>> 8`` and the rate leak part are registered in ``L + 42`` in the same way.
  The accumulator sum in ``L + 43`` has four operands instead of three, which adds one
  carry-save level ahead of the 29-bit add and its clamp. The rate sum is a 27-bit three-operand
  add with its clamp and is shorter than the accumulator path. No multiplier is added.
- ``kd_adapt_cog_tap`` registers its row distances from the centres the rows will hold in the
  next cycle, so its weights start from its own registers.
- ``kd_adapt_error_symbol`` holds the known-symbol flags from ``L + 34`` on, and
  ``kd_adapt_error_pilot`` its pilot-mode flag for ``L + 36``.
- The singularity request is registered in ``kd_adapt``, next to the reinit decision that
  restarts the measure in the same cycle.

None of these moves changes a value or a cycle at the ports.

The split changed no register and no stage, so the ports behave exactly as in the flat form. On
the split form the unit test of ``make unit`` (with its bound checker) compares every cycle with
the model without a mismatch, and the ``make top16`` entries smoke_qpsk, adapt_blind,
adapt_same_pol, adapt_align, adapt_sop_track and adapt_cog pass with no mismatch in the chained
bit-exact check. The adapt_cog figures are the same as before the split.

Loads, reinit and reacquire
---------------------------

Events that change the accumulators, by priority, in one cycle ``c``:

.. list-table::
   :header-rows: 1

   * - event in cycle ``c``
     - accumulators at the end of ``c``
   * - ``ctrl_all_seq.reacquire`` or ``ctrl_adapt_tap_load``
     - every tap from the shadow set as it stood in ``c``, fraction bits 0; an update and a
       reinit of the same cycle are lost
   * - start move (see below)
     - every tap from the start set, formed from the shadow set as it stood in ``c - 1``; an
       update and a reinit of the same cycle are lost
   * - reinit taken
     - Y row from the mirror of the source row in use in ``c``; the X row takes its update of
       ``c`` if there is one
   * - update
     - every accumulator and, for a word with ``rho`` > 0, every rate as given above

``adapt_mimo_taps_load`` is high in ``c + 1`` after any of these, whether or not a value
changed, and never otherwise. The set on ``adapt_mimo_taps`` changes only at the edge that
raises it.

- A software load meeting an update wins, and the update's gradient is lost. Updates that
  land after the load add to the loaded set. Words in flight are not cancelled by a load.
- A write to the shadow in the load cycle is not part of the load.
- Reads return the taps in use (``acc >>> 14``), never the shadow or the fraction bits.
  ``adapt_ctrl_tap_rdata`` in ``c + 1`` is the tap at the address of cycle ``c`` as it stood in
  ``c``. Unmapped addresses read zero, and read data is zero in reset.
- With ADAPT_ENABLE at 0, ``adapt_run`` at 0 or ``freeze`` at 1, no update happens and the taps
  stay as they are until a load or reacquire.
- A reacquire also clears the COG accumulator, the singularity window, the hold-off and the
  edge detector of ``frame_adapt_same_pol``.
- A load, reacquire, start move or taken reinit in cycle ``c`` also clears every rate at the end
  of ``c`` (tap rate above).

Start set
---------

The start set is the shadow set (the centre spike after reset) moved and turned by two verdicts
of a measure at the head of CMA.

Spike parity. The timing detector settles at one of two lock points a T/2 sample apart. At one
of them the centre tap samples the symbol centres, and at the other it samples halfway between
symbols, where the centre spike gives an output SINR near -1 dB. CMA leaves that symmetric start
slowly (about 1,700 clocks at 14.4 dB Es/N0), while a spike one tap away starts near the
signal's own SINR. The summed power of both polarizations is largest at the symbol centres,
whatever the SOP or the frequency offset, so the measure compares the power of the two parities.
In the same-algorithm receiver at 14.39 dB Es/N0 with AWGN only, the odd parity read 1.10 to
1.13 times the even one where the spike sat between symbols (P = 128, seeds 1 to 7) and 0.88 to
0.91 where it sat on them (P = 16, seeds 1 to 8). With about a symbol of DGD the two principal
states put their centres on the same parity and the ripple still points to it. Near 1.5
symbols of DGD the ripple fades, and then neither parity is better.

Polarization axis. A spike gives each output the input polarization as it arrives. Where the
SOP sends each transmitted polarization evenly into both inputs (X of the output near a polar
angle of 90 degrees), each output starts as an even mix of the two. That is a saddle of CMA, and
the rows leave it only as fast as noise and the slow modes of the update let them. The Stokes
vector ``S = (|x|^2 - |y|^2, 2 Re(x y*), 2 Im(x y*))`` of the input samples spreads least along
the axis of the transmitted polarizations. For 16QAM its variance along that axis is 0.64 and
across it 2, in units of the squared power. The measure sums the square of each component and
turns the start set onto the coordinate axis of least spread. It does not need the carrier or
the timing, and it is blind to the common phase. A coordinate axis is at most 55 degrees from
the true one on the sphere, which is far enough from the saddle.

In every cycle ``L`` with ``ctrl_all_seq.start_pick`` high, the word on ``timing_adapt_data``
is measured when its ``valid`` and ``clean`` bits are set, and counts as zero otherwise. With
``x_c[i]`` its samples and ``v' = v >>> 2`` per component:

.. code-block:: text

   E  = sum over k = 0 .. 15 and c = 0, 1 of |x'_c[2k]|^2         (even, the centre-tap parity)
   O  = sum over k = 0 .. 15 and c = 0, 1 of |x'_c[2k + 1]|^2     (odd)
   s1 = |x'_0[i]|^2 - |x'_1[i]|^2
   s2 = 2 (x'_0[i].re x'_1[i].re + x'_0[i].im x'_1[i].im)
   s3 = 2 (x'_0[i].im x'_1[i].re - x'_0[i].re x'_1[i].im)
   Q_a = sum over i = 0 .. 31 of (s_a >>> 4)^2                    (a = 1, 2, 3)

Sample ``2k`` is on the parity of tap 7 for every output lane and aligner setting. The first
cycle of a run of ``start_pick`` (high, and low in the cycle before or the first cycle after
reset) replaces the five window sums by its ``E``, ``O`` and ``Q_a``, and every later cycle of
the run adds them. The sums are 32 bits and saturate. The verdicts are the shift ``O > E`` and
the axis, S3 when ``Q_3`` is below both other sums, otherwise S2 when ``Q_2 < Q_1``, otherwise
S1.

A start load is ``ctrl_all_seq.start_load`` high in cycle ``c``. It takes the verdicts of the
window sums as they stood after the words of cycles up to ``c - 7``. It moves the set when the
shift is 1 or the axis is not S1, ADAPT_ENABLE of the active copy (before any load in that
cycle) is 1 and adaptation is held (``adapt_run`` low or ``freeze`` high). Otherwise the start
load has no effect. The move loads every accumulator from the shadow set as it stood in
``c - 1``. With ``a`` the shadow tap of the same row and ``b`` the one of the other output row
(same input and position), both one position higher with the shift and zero past tap 14:

.. list-table::
   :header-rows: 1

   * - axis
     - X-row accumulator
     - Y-row accumulator
   * - S1
     - ``a * 2^14``
     - ``a * 2^14``
   * - S2
     - ``(a + b) * 11585``
     - ``(a - b) * 11585``
   * - S3
     - ``(a - jb) * 11585``
     - ``(a - jb) * 11585``

per component, clamped to the accumulator range. 11585 is ``2^14 / sqrt(2)`` rounded, so a
centre spike turned onto S2 reads 724 on both taps of the X row at tap 7 (tap 6 with the shift).
The taps form the set in every cycle from the shadow and the verdicts of that cycle, one cycle
ahead of the load, so the load itself only selects a register. A software write to the shadow in
``c - 1`` or ``c`` is not part of the move.

A software load or a reacquire in the same cycle wins over the move. A reinit is taken only
while adaptation runs, so it never meets a move. The verdicts and the start load meet only
inside the tap store and the taps, so no logic sits between two submodules. The move raises
``adapt_mimo_taps_load`` in ``c + 1`` like any load, does not touch the shadow, and leaves the
COG accumulator, the row centres and the singularity window as they are.

The sequencer holds ``adapt_run`` low while it measures, gives the start load five clocks after
the last measured word and raises ``adapt_run`` twelve clocks after the load, so no word
filtered by the old set updates the moved one (kd_ctrl note). The load reads 63 of the 64
measured words. The window sums do not clear on a reacquire, because the next run of
``start_pick`` replaces them.

The move goes towards tap 0 only. Both neighbours of tap 7 sit on the symbol centres, and the
COG row centre follows the spike to -1 within a few clocks.

Blind convergence. We ran the same-algorithm receiver (``cma_check``, P = 128, 16QAM at 16 dB,
30 ps DGD, CMA held up to 1,856 clocks) on the draws of ``dv/tests/cases/cma_draws.txt`` and on
random draws of the acquisition target's conditions (CD and offset signs, SOP1 and SOP2 uniform,
sampling phase in [0, 1)). The figure is the CMA state time at which a model of the kd_ctrl
convergence test first passes on both outputs, in steps of its 64-clock window. The draws that
stay above 1,000 clocks are slow for the DGD rather than the SOP. Their outputs start as the two
principal states about 0.7 symbols either side of the sampling point, which no single-tap start
set removes.

.. list-table::
   :header-rows: 1

   * - start and update
     - draws G, H, J, K, L (noise seed 1)
     - 48 random draws, seed 3, median and worst
   * - centre spike with the parity shift, no CMA rate
     - 1,407, 575, 895, 1,919 (past the hold), 1,343
     - 767 and 1,919, 17 draws above 1,000
   * - with the CMA rate and the start axis
     - 319, 447, 767, 511, 319
     - 447 and 1,343, 3 draws above 1,000

These figures hold for a link whose CD the receiver removes exactly. The design starts CMA on
the result of the CD scan, and CMA slows where that result is off by 200 ps/nm or more, because
the taps then have to build a dispersive response across the span from a single spike. The
receiver takes an error on the CD in use (``--cd-error``, or a Gaussian error per random draw
with ``--scan-rms``). With 76 ps/nm RMS the 48 random draws give a median of 511 and a worst of
1,279 clocks, 4 draws above 1,000 (``make cma_converge``). The table gives the scan results that
the P = 128 acquisition draws read (``acq_draw``, suite seed 1) and the receiver on each link with
that error over its noise seeds 1 to 8.

.. list-table::
   :header-rows: 1

   * - draw
     - scan result (ps/nm)
     - CD error (ps/nm)
     - first CMA visit at P = 128 (clocks)
     - receiver at that error (clocks)
     - receiver with no error (clocks)
   * - D
     - -1,384
     - +216
     - 2,247
     - 1,023 to 1,535
     - 575 to 767
   * - G
     - -1,512
     - +88
     - 507
     - 383 to 639
     - 255 to 383
   * - H
     - -1,528
     - +72
     - 588
     - 447 to 575
     - 447 to 511
   * - J
     - -1,376
     - +224
     - 1,386
     - 1,023 to 1,791
     - 639 to 895
   * - K
     - 1,584
     - -16
     - 693
     - 511 to 703
     - 511 to 703
   * - L
     - 1,544
     - -56
     - 582
     - 319 to 383
     - 255 to 319

The P = 128 figure is the whole visit up to the detection that ends it, and the receiver's is
the state time of the first pass of the test. The two slow draws have the largest scan errors,
above the largest of the kd_cdcomp note's estimate (187 ps/nm). On draw J the design lies inside
the receiver's spread at that error. On draw D the design's test first passes at 2,096 clocks of
CMA, about 560 above the receiver's spread, and the remainder has not been traced. A larger CMA
step at the head of the visit, a smaller one, other rate shifts and leaks, and other COG shifts
did not shorten the visit in the receiver at these errors, so the step and rate stay as they are.

Centre of gravity
-----------------

The timing detector locks on one of two roots a T/2 sample apart and cannot be held more than
half a sample away from its root. A row whose energy sits a whole tap or more off tap 7 is still a
valid equalizer, for example one polarization a symbol behind the other (taken up by the
aligner) or DGD near an odd number of T/2 samples. The steer therefore measures each row against
an integer centre of its own, ``n_x`` and ``n_y`` (-7 to 7), and trims only the fraction of a tap
that the timing loop can serve.

In every cycle ``c`` we measure the set in use. Per tap ``t``

.. code-block:: text

   Ex(t) = |w[0][0][t]|^2 + |w[0][1][t]|^2,   Ey(t) = |w[1][0][t]|^2 + |w[1][1][t]|^2
   Rx    = sum (t - 7 - n_x) Ex(t),  Ry = sum (t - 7 - n_y) Ey(t)    (33-bit signed)
   R     = Rx + Ry                                                  (34-bit signed)
   Dx    = sum (t - 7) Ex(t)                                        (32-bit signed)
   Ex    = sum Ex(t),  Ey = sum Ey(t)                               (28-bit unsigned)

from the 12-bit taps, all exact. ``n_x`` and ``n_y`` are the centres as they stand in cycle
``c + 2``, and the results of the set of cycle ``c`` are ready in ``c + 5``. A positive ``R``
means the energy sits on older samples than the centres, which means late sampling.

Row centres. Both reset to 0 and are not touched by loads, reinits or reacquires. At the end of
every cycle ``c + 5`` from the sixth cycle after reset on, each centre takes the value used for
the set of cycle ``c`` moved by one tap when that set's residual passes half a tap:

.. code-block:: text

   n' = n + 1   if 2 Rx > Ex and n < 7        (the same for Y with Ry, Ey)
   n' = n - 1   if 2 Rx < -Ex and n > -7
   n' = n       otherwise

An empty row keeps its centre. The three sets that read a centre before an earlier set's step
lands see the same residual and make the same step, so the centre moves by one tap at a time.

Steer. When the set of cycle ``c`` came from an update (``adapt_mimo_taps_load`` high in ``c``
after an update), the COG accumulator takes at the end of ``c + 5``

.. code-block:: text

   cog = clamp(cog + (R >>> COG_SHIFT), -2^23, 2^23 - 1)       (25-bit signed)

with COG_SHIFT from the active copy of ``c + 5`` (a commit marker in ``c + 5`` counts), and
``adapt_timing_cog = cog >>> 9`` from the next cycle on. The output is in kd_timing's unit
(2^-16 of a T/2 sample) and sign, so a late centre moves the sampling earlier. The clamp holds
the steer within a quarter of a T/2 sample, so the detector stays well inside its half sample
even when the steer cannot centre the rows. A residual of a quarter tap on both rows of a
unit-gain set (``R`` about 2^19) moves the steer by 4 LSB per update at the reset COG_SHIFT of
8, so the steer settles over thousands of updates, well behind the tap loop (128 clocks). The
steer never shifts the taps. The accumulator clamp is not a saturation event. The COG
accumulator resets to 0, clears on a reacquire and holds whenever no update happens.

Singularity
-----------

Two sources raise a reinit request:

- kd_frame: ``frame_adapt_same_pol`` high in cycle ``c`` and low in ``c - 1`` requests in
  ``c + 1``.
- The output measure. Every word with ``valid``, ``clean`` and not ``freeze`` in ``L + 9`` and
  outside the hold-off is measured on its gradient block. With ``y' = y >>> 4`` per component
  (9 bits), 64 measured words are summed:

  .. code-block:: text

     C  = sum y'_X conj(y'_Y)          (29-bit signed per component)
     EX = sum |y'_X|^2,  EY = sum |y'_Y|^2     (28-bit unsigned)

  At the 64th word, with ``C' = C >>> 9`` and ``E' = E >> 9``, the window is singular when
  ``2 (C're^2 + C'im^2) >= EX' EY'`` and ``EX' >= 256`` and ``EY' >= 256``. That is a normalized
  cross-correlation of at least 1/2 with nothing divided. Independent outputs give about 1/1024.
  The request comes 8 cycles after the 64th word was on ``mimo_adapt_data``, and the next
  window starts with the following measured word.

A request is taken when, in the request cycle, ADAPT_ENABLE of the active copy (before any
load in that cycle) is 1, ``adapt_run`` is
1, ``freeze`` is 0, no load or reacquire happens and the hold-off count is 0. Otherwise it is
dropped. A taken request writes the Y row at the end of its cycle ``c``, and
``adapt_ctrl_reinit`` is high for exactly the cycle ``c + 1``, together with
``adapt_mimo_taps_load``. The hold-off then counts 32 clocks (``c + 1`` to ``c + 32``) in which
no request is taken and no word is measured, and the measure window starts empty after it, so
the new taps have reached the outputs before they are judged. Reinit pulses are therefore at
least 33 clocks apart unless a reacquire comes between them.

A taken reinit in cycle ``c`` empties the window and drops the words in the measure pipeline, so
the next window holds only words with ``L + 9`` after ``c + 32``. A reacquire in cycle ``c`` does
the same for words with ``L + 9`` up to ``c``, and also drops a decision in progress.

Mirror. The centre offset ``n`` of the X row is the even integer nearest to ``Dx / Ex``, from
the measure of the set in use in ``c - 6`` and without a divide:

====================  ====
condition             n
====================  ====
Ex = 0                0
Dx < -5 Ex            -6
Dx < -3 Ex            -4
Dx < -Ex              -2
Dx < Ex               0
Dx < 3 Ex             2
Dx < 5 Ex             4
otherwise             6
====================  ====

The first matching row wins. The Y row is mirrored about tap ``7 + n`` from the source row ``s``
in use in ``c`` (see below), for ``t = 0 .. 14`` with ``m = 14 + 2n - t``:

.. code-block:: text

   w[1][1][t] = (s[0][m].re, -s[0][m].im)       if 0 <= m <= 14, else 0
   w[1][0][t] = (-s[1][m].re, s[1][m].im)       if 0 <= m <= 14, else 0

which is ``w_yy(n) = conj(s_xx(-n))`` and ``w_yx(n) = -conj(s_xy(-n))`` about the X row's centre.
The source taps are clamped to +/-2047, so the negation never wraps. The Y accumulators take
these taps with fraction bits 0.

Mirror source
-------------

The mirror conjugates, so any phase that the X row removes from both polarizations alike reaches
the Y row with the opposite sign. A plain mirror of the X row would start the Y row with twice
the CD that the scan left, of the wrong sign. The common phase of a row is not visible tap by tap,
but its curvature across frequency is. For a row ``(H_xx(f), H_xy(f))`` that inverts a unitary
field with first-order DGD, the sum ``C(f) = H_xx(f) conj(H_xx(f + d)) + H_xy(f) conj(H_xy(f + d))``
has a phase that varies with ``f`` only through the common phase, so the phase of
``C(f) conj(C(f + d))`` is its second difference. A residual CD gives a parabola, and
``kd_adapt_mirror_source`` keeps a copy of the X row with that parabola reversed, so its mirror
starts with the right sign of CD.

The unit runs in cycles of 148 clocks from reset, made of two rounds of 74. At the end of cycle
phase 0 it copies the X row in use. In the first round eight complex lanes compute the bins of
the estimate from that copy, and in the second round the same lanes filter the copy with the
kernel whose index was latched at the end of phase 74. That index comes from the estimate of the
copy before, because the estimate of a copy ends at phase 99. The source register takes the
result at the end of phase 136. A reinit therefore mirrors an X row taken 137 to 284 clocks
earlier, filtered with the curvature of a row 148 clocks older still. After reset the source is
the reset set's X row.

The steps below use ``x[e][t]`` for the copied row (``e`` = 0 for ``w_xx``, 1 for ``w_xy``).
Every shift floors.

.. list-table::
   :header-rows: 1

   * - step
     - value
     - width
   * - bins
     - ``H[e][m] = (sum_t x[e][t] W^(m t)) >>> 12`` for ``m`` = 0 .. 15, then 0 and 1 again, with
       ``W^k`` = ``(cos, -sin)(2 pi k / 16)`` in Q1.10 (1024, 946, 724, 392, 0)
     - 16 bits
   * - neighbour products
     - ``C[m] = (sum_e H[e][m] conj(H[e][m+1])) >>> 8``, ``m`` = 0 .. 16
     - 22 bits
   * - curvature sum
     - ``S = sum_m (C[m] conj(C[m+1]) >>> 8)``, ``m`` = 0 .. 15, each term shifted before the add
     - 40 bits
   * - angle
     - ``a``, the angle of ``S`` in 2^-16 turns by vectoring CORDIC: a quarter-turn pre-rotation
       when ``S.re < 0`` (``+16384`` for ``S.im >= 0``, else ``-16384``), then 14 steps of
       ``atan(2^-i)`` = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, each
       turning towards ``y = 0`` and taking ``y >= 0`` as positive
     - 42 bits
   * - kernel index
     - ``k = (a + 64) >>> 7``, clamped to +/-64
     - 8 bits
   * - source
     - ``s[e][t] = (sum_n g_k[n] x[e][t - n] + 512) >>> 10`` over ``n`` = -14 .. 14, with ``x``
       zero outside the row, clamped to +/-2047
     - 30 bits

The kernels ``g_k`` are the 29 central taps, in Q1.10 rounded half away from zero, of the all-pass
response ``exp(-j 2 q_k f^2)`` for ``f`` in cycles per T/2 sample, with ``q_k = 1.10 x 128 x
(2 pi k / 512)``. The factor 1.10 makes up for the curvature that a 15-tap row reads low. A row
without common curvature gives ``k = 0``, whose kernel is the unit tap, so its source is the X
row itself.

Each kernel is even in ``n``, and ``g_-k`` is the conjugate of ``g_k``, so the table holds only
``k`` = 0 .. 64 and ``n`` = 0 .. 14 (975 words of 24 bits). ``rtl/gen/gen_kd_adapt_mirror_table.py``
checks both symmetries on the rounded values and writes the table into ``kd_adapt_mirror_table_pkg``
and into the header of the bit-exact model. The package nests the table in cases by ``n``, by the
upper five index bits and by the lower two, so synthesis infers no memory from it.

The schedule within a cycle is as follows.

.. list-table::
   :header-rows: 1

   * - phases
     - work
   * - 1 to 72
     - one lane group a clock: taps 0 to 7 and 8 to 14 of ``e`` = 0, then of ``e`` = 1, for bins
       0 .. 17, each lane multiplying a tap by its twiddle
   * - 3 to 84
     - lane products summed in halves, then per bin. Each pair of bins gives ``C[m]`` over the
       next four clocks on two multipliers, and each pair of ``C`` gives a term over two more
   * - 75 to 134
     - four groups of eight output taps (in the order of the bin groups), each over ``n`` = 0 .. 14.
       The lanes multiply the kernel word ``g_k[n]`` by ``x[t - n] + x[t + n]`` (by ``x[t]``
       alone for ``n`` = 0), taken from two lines that shift one tap a clock and reload at the
       start of every group
   * - 85 to 99
     - CORDIC, the quarter turn and then one step a clock
   * - 136
     - rounding of the last group, and the whole row into the source register

The source corrects only the common phase that the X row shows as curvature, and the kernel is
centred on zero frequency rather than on the carrier. Any other common phase still reaches the
new row reversed, and CMA has to remove it.

The zero-lag measure does not see two outputs that carry the same polarization several symbols
apart. That case is left to kd_frame's report.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - use
   * - ``timing_adapt_data``, ``timing_adapt_sb``
     - in
     - T/2 samples on kd_mimo's input, for the input window
   * - ``mimo_adapt_data``, ``mimo_adapt_sb``
     - in
     - aligned MIMO output, position and commit marker
   * - ``foe_adapt_phase``, ``foe_adapt_inc``
     - in
     - NCO phase and increment of the word leaving kd_foe
   * - ``cpr_adapt_phase``, ``cpr_adapt_phase_valid``
     - in
     - raw block phases 16 clocks after kd_cpr's input
   * - ``frame_adapt_same_pol``, ``frame_adapt_align``, ``frame_adapt_ref_map``
     - in
     - singularity report, aligner settings, known-symbol map
   * - ``ctrl_all_cfg``, ``ctrl_all_seq``
     - in
     - pending configuration and sequencer control, with the start measure and the start load
   * - ``ctrl_adapt_tap_*``, ``adapt_ctrl_tap_rdata``
     - in, out
     - register port of the tap store
   * - ``adapt_mimo_taps``, ``adapt_mimo_taps_load``
     - out
     - taps in use and the whole-set load pulse
   * - ``adapt_timing_cog``
     - out
     - COG steer, signed 16 bits
   * - ``adapt_ctrl_reinit``, ``adapt_ctrl_sat``
     - out
     - one-clock reinit and accumulator-clamp events

Reset
-----

The accumulators, rates, shadow, active configuration, run bits of every pipeline stage, COG
accumulator, row centres, singularity window, hold-off, block index, start window sums and
start verdict are reset, and so are the aligner settings, the word modes of the error pipeline
and the swap, conjugation and position-valid flags of the known symbols. Data registers and the
two delay lines are not, and every value read from them is gated by a run bit that is reset. The
row centres wait five clocks after reset for the first measured set. The copies of the row
centre that travel with the COG measure (``centre_used_q``) are data of that measure and have no
reset, because the tracker reads none of them before the first measured set.

Verification
------------

The bound checker ``kd_adapt_checker`` rebuilds from the ports alone which words must update the
taps: the run condition of each word at the MIMO output with its own copy of the configuration
and block index, the block phase valid bit 22 clocks later, and the reacquire pulses that drop
words in flight. It asserts that

- ``adapt_mimo_taps_load`` is high exactly after a load or reacquire command or a start move,
  with a reinit pulse, or 44 clocks after the input cycle of a word that updates, which holds the update delay
  constant (a static check keeps it at most 48),
- the taps change only with the load pulse, a load or reacquire hands over the shadow set, and
  no tap of a set made by an update or a reinit reaches -2048 (software may load -2048),
- a reinit pulse lasts one clock, comes with a load pulse, is at least 33 clocks after the last
  one unless a reacquire came between, never follows a load or reacquire command or a held adaptation, and leaves a Y row that is
  the mirror of the source row of the cycle before about an even centre offset, and no source
  tap reaches -2048,
- a start load moves the shadow set one tap exactly when the checker's own window sums, taken
  from ``timing_adapt_data``, give ``O > E``, ADAPT_ENABLE is 1 and adaptation is held,
- a saturation event comes only with an update, the COG steer moves only six clocks after an
  update or after a reacquire,
- read data is the set in use at the address of the cycle before, and no output is unknown.

The rates are not visible at the ports, so the checker does not see them. The unit testbench
compares every tap set with the bit-exact model, which carries the rates, and its "tap rate"
phase drives them with an SOP step under DD, into their clamp with RATE_SHIFT 3, and through the
clears at the end of CMA, by a software load and by a reacquire. The test fails unless rates
moved, clamped and were cleared while moving, among them at least once at the end of CMA.

The bit-exact model and the unit testbench are written separately from this note.
