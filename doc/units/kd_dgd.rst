kd_dgd DGD monitor
==================

kd_dgd estimates the differential group delay of the link from the equalizer taps in use and
holds the result for the DGD register. It sits beside the data path, reads ``adapt_mimo_taps``,
``adapt_mimo_taps_load`` and the aligner settings ``frame_mimo_align`` only, and adds no clock
to the path. The engine is sequential: one estimate takes 818 clocks and uses four 12 x 16
multipliers, four 19 x 18 multipliers, one iterative CORDIC and one bit-serial square root. The
tap transform sits in ``kd_dgd_dft``.

Estimate
--------

The equalizer approximates the inverse of the channel's Jones matrix. With ``W(f)`` the 2 x 2
response of the equalizer (the taps and the aligner, below), the matrix ``W(fb) W(fa)^-1`` is similar to the channel's
``H(fa)^-1 H(fb)``. For a first-order DGD element between any two SOP rotations its eigenvalues
differ in phase by ``2 pi (fb - fa) tau``. A common gain, a common delay, a flat PDL, residual CD
and the frequency offset all cancel, because they are the same on both eigenvalues or sit
outside the similarity.

The equalizer is the taps followed by kd_mimo's aligner, which delays output ``r`` by ``d_r``
symbols. Blind CMA adapts each row on its own, so with a large DGD the two rows can settle
whole symbols apart, and kd_frame then sets ``d_X`` and ``d_Y`` to bring the outputs back
together. The taps alone then hold a delay that differs between the rows. Unlike a common
delay, it does not cancel. It acts as a second DGD element along the output X/Y axis, and the
taps alone read the vector sum of the two. We therefore take ``W`` as the taps with row ``r``
moved by ``2 d_r`` T/2 samples.

On the channel of the top-level adapt_dgd test (1.475 T, SOP theta 147.5 and phi 39.3 degrees,
16QAM at 30 dB) the double-precision receiver shows the effect at both sizes:

.. list-table::
   :header-rows: 1

   * - P and set
     - aligner X, Y
     - taps alone
     - taps with the aligner
   * - 16, last set under CMA
     - -1, +1
     - 0.969 T
     - 1.494 T
   * - 16, under DD
     - -1, +1
     - 1.000 T
     - 1.489 T
   * - 128, under DD
     - 0, +1
     - 0.79 T
     - 1.46 T

The row centres of the P = 128 set are 6.95 and 7.05 taps. The RTL read 16.2 to 16.3 ps
(0.80 T) from the taps alone in the same test at P = 128. Over twelve random SOPs at
P = 16 the taps alone read 0.76 T to 2.21 T, and the taps with the aligner 1.477 T to 1.489 T.
In the top-level adapt_dgd test at P = 16 (seed 1) the RTL settles with the same aligner
settings (-1, +1) and reads 241.1 ps to 243.5 ps under CMA and 240.7 ps to 240.9 ps under DD
against 240.0 ps. On the set it held under CMA, the taps alone give 0.992 T in double precision.

The taps of a real equalizer are not a pure delay per principal state. Fifteen T/2 taps cut the
tails of the pulse, and the cut differs between the two states when they sit at different taps,
so the differential delay of the tap set ripples across the band. The matched-filter taps of the
top-level monitors test for a DGD of one symbol, for example, have at the first timing root a
differential delay of 1.16 T at DC, 0.81 T at 0.15/T and 1.22 T at 0.3/T. A single pair of
frequencies samples that ripple, and at +/-1/(8T) the same taps give 1.037 T (168.7 ps against
162.8 ps at P = 16).

We therefore average over the band. Seven frequencies ``fk = 0.15 k / T`` (k = -3 to 3) cut
+/-0.45/T, the flat part of the 0.1 roll-off spectrum, into six segments of 0.15/T. Each segment
gives its eigenvalue phase difference ``phi_s`` as below, and the estimate is the weighted mean

.. code-block:: text

   DGD = sum(v_s phi_s) / (2 pi x 0.15/T x sum(v_s)),   v = 1, 2, 3, 3, 2, 1

The weights are the sum of three nested symmetric spans (+/-0.15, +/-0.3 and +/-0.45), which
tapers the average and suppresses the ripple better than a flat mean. On the monitors test taps
the estimate is 0.998 T and 1.006 T at the two timing roots.

For tap ``t`` (0 to 14) of entry ``w[r][c]`` and the aligner setting ``d_r`` of output ``r``
the response is

.. code-block:: text

   W(fk)[r][c] = sum w[r][c][t] exp(-j pi 0.15 k (t + 2 d_r))

No inverse is formed. With ``a, b, c, d`` the entries XX, XY, YX and YY, index 1 at ``fa`` and
2 at ``fb``, the segment uses ``M = W2 adj W1``:

.. code-block:: text

   trace = a2 d1 - b2 c1 + d2 a1 - c2 b1
   diff  = a2 d1 - b2 c1 - d2 a1 + c2 b1        (M00 - M11)
   upper = b2 a1 - a2 b1,  lower = c2 d1 - d2 c1
   A     = trace^2,  B = diff^2 + 4 upper lower  (= trace^2 - 4 det M)

The eigenvalues of ``M`` are ``(trace +/- sqrt(B)) / 2``. For a unitary response (up to a gain)
``sqrt|A|`` and ``sqrt|B|`` are proportional to ``|cos(phi/2)|`` and ``|sin(phi/2)|``, so

.. code-block:: text

   phi_s / 2 = atan2(sqrt|B|, sqrt|A|)          in 0 .. pi/2

``B`` is formed from the small entries of ``M`` and not as ``A - 4 det1 det2``. The difference of
two large rounded products would leave only the square root of the rounding error for a small
phase, about 0.012 T on the centre spike.

Each segment folds at a differential delay of ``1 / (2 x 0.15/T)``, so the reading covers 0 to
3.33 T (67.8 ps at P = 128, 542.5 ps at P = 16).

Run schedule
------------

The engine is idle after reset. A run starts in a cycle ``c`` in which the engine is idle and
``adapt_mimo_taps_load`` is high, or was high in any cycle while the last run was busy. The run
copies ``adapt_mimo_taps`` at the end of ``c``, which is the set kd_mimo takes in the same clock,
and ``frame_mimo_align`` of the same cycle, with settings outside -2 to +2 clamped to the nearer
end as kd_mimo clamps them. kd_mimo applies a setting four clocks after it is presented, so a run
that starts within four clocks of an aligner change pairs the taps with the new setting a little
early. The aligner moves only at a first confirmation of kd_frame.
The result is on ``dgd_ctrl_value`` from cycle ``c + 818``, and the engine is idle again in that
cycle, so a load in ``c + 818`` starts the next run at once. Loads during a run are merged into
one pending start, and the next run copies the taps in use when it starts.

During adaptation the taps load nearly every clock, so the register follows the taps with a new
value every 818 clocks (2.1 us). With static taps the register changes only after a tap load
over APB. The reset set is the centre spike, which reads 0.

Arithmetic
----------

.. list-table::
   :header-rows: 1

   * - clocks
     - work
   * - 1 to 243
     - four passes over XX, XY, YX, YY, one tap per clock: products with Q1.14 twiddles
       (``cos(k pi/20)`` as 16384, 16182, 15582, 14598, 13255, 11585, 9630, 7438, 5063, 2563, 0),
       pass k accumulating ``W(-fk)`` and ``W(+fk)`` exactly in 31 bits (pass 0 gives ``W(0)``).
       The twiddle phase of an entry of row ``r`` starts at ``6 k d_r`` (modulo 40) instead of 0
   * - 244, 245
     - one common right shift that brings the 28 complex sums to 18 bits, applied as each sum is
       fetched
   * - 246 + 95 s, 15 clocks
     - segment ``s`` (0 to 5): complex multiply-accumulate, twelve steps for ``trace``, ``diff``,
       ``upper`` and ``lower`` (40 bits)
   * - 2 clocks
     - normalization of the four to 18 bits with one common shift
   * - 6 clocks
     - ``A`` and ``B`` (40 bits)
   * - 2 clocks
     - normalization of ``A`` and ``B`` to 24 bits with one common shift
   * - 17 clocks
     - vectoring CORDIC gives ``K |A|`` (16 steps, ``K`` = 1.647)
   * - 17 clocks
     - the CORDIC gives ``K |B|`` while the square root of ``K |A|``, shifted up to 32 bits,
       gives a 16-bit root
   * - 18 clocks
     - square root of ``K |B|``, then the root register ahead of the CORDIC input select
   * - 17 clocks
     - vectoring CORDIC on ``(sqrt(K|A|), sqrt(K|B|))`` for the angle, in 2^-24 turns
   * - 1 clock
     - angle in 2^-16 turns times ``v_s`` added to the sum
   * - 816, 817
     - sum times the scale, rounded into the register

``make synth UNITS=kd_dgd`` (P = 128, slow corner, before placement) gives 45,169 cells and a
worst register path slack of +308 ps (in ``kd_dgd_cordic``). One CORDIC and one square root serve
both magnitudes in turn, which costs 17 clocks per segment and saves 681 cells against a copy of
each (47,156 cells in an earlier run at P = 16). The root of ``K |B|`` passes a register in
``kd_dgd`` before the CORDIC input select, so the select starts from a flop on both of its root
inputs. This costs one clock per segment (812 to 818 clocks per estimate). Before that register
the flow listed -164 ps from the root's output through the select. The one port-to-port path it
lists now is -95 ps in ``kd_dgd``, the wire from the CORDIC magnitude output to the radicand input
of the square root, with no cell on it.

Every shared shift and the CORDIC gain cancel in the ratio, so the normalizations only set the
precision. A normalization shifts right only, so small values stay exact. A multiplier with an
operand over 12 bits has a stage of its own, and no stage holds more than one wide add.

The register value is ``round(sum x S / 2^24)`` with ``sum`` the weighted sum of the segment
angles in 2^-16 turns and ``S = round(200,000,000 / (27P))``, which is ``T / (0.9 x 2^16)`` times
2^24 in units of 0.1 ps (57,870 at P = 128 and 462,963 at P = 16). A segment angle just below
zero from the last CORDIC step counts as 0, and so does a segment with ``A`` and ``B`` both zero.

Accuracy
--------

The unit testbench builds tap sets from a known DGD. Each principal state gets a 15-tap
Hann-windowed sinc fractional delay (window half-width 8 T/2 samples) centred at tap 7 plus a
random offset of up to half a T/2 sample, the two delays being one DGD apart. The pair sits
between two random SOP rotations, followed by PDL of 0 to 2 dB on the input side, a random gain
of 0.5 to 1.2 and a random common phase. As in an adapted set, each output row is then moved by
the whole symbols that bring its energy centre nearest tap 7 (-1, 0 or +1), and its aligner
setting undoes the move. A common aligner offset of -1, 0 or +1 is added to both settings. The
taps are rounded to Q1.10.

The testbench also reads two files written by ``make dgd_cases``. The first holds the static tap
sets of the top-level monitors test at both timing roots (``kd_dgd_monitor_taps.txt``, from the
channel model with that test's settings). The second holds the sets that the double-precision
receiver adapts on the channel of the top-level adapt_dgd test at P = 16, the last set under CMA
and the set under DD, with their aligner settings (``kd_dgd_adapted_taps.txt``). It checks every
reading against the DGD the set was built for and against a double-precision computation of the
weighted mean of the eigenvalue phase differences of the same rounded taps with the same aligner
settings, written separately from the engine's formula. Two sets with aligner settings of 3 and 2,
and of -2 and -4, check the clamp.

The limits are 0.025 T against the built DGD (0.51 ps at P = 128) and 0.01 T against the
double-precision estimate (0.2 ps at P = 128), over 0 to 1.475 T (0 to 30 ps at P = 128).

Results of the unit test (``kd_dgd:default`` as ``make unit`` runs it, with ``+seed=`` 1 to 3) at
P = 16:

.. list-table::
   :header-rows: 1

   * - seed
     - 300 random sets, worst error against the DGD and against the double estimate
     - monitors test taps, reading at the two roots
     - adapted taps, reading under CMA and under DD
     - near-singular sets from 0.25 T, worst distance from 5/3 T
   * - 1
     - 0.0050 T and 0.0035 T
     - 0.9984 T and 1.0064 T
     - 1.4936 T and 1.4875 T
     - 0.0016 T
   * - 2
     - 0.0033 T and 0.0029 T
     - 0.9984 T and 1.0064 T
     - 1.4936 T and 1.4875 T
     - 0.105 T
   * - 3
     - 0.0020 T and 0.0012 T
     - 0.9984 T and 1.0064 T
     - 1.4936 T and 1.4875 T
     - 0.0027 T

The same testbench built with the P = 128 file list gave 0.0049 T and 0.0037 T on the random
sets of seed 1 before the aligner input, and has not been run since. One register step is
0.0049 T at P = 128, so the rounding alone can reach 0.0025 T there.

The adapted sets read 0.0190 T and 0.0129 T above the 1.475 T of the channel, and the double
estimate of the same taps agrees within 0.0003 T. The excess is in the taps, which a 15-tap
equalizer adapted by CMA cannot make an exact inverse of 1.475 T of DGD.

The monitors test taps at the second timing root read 1.0064 T at P = 16. The double-precision
eigenvalue estimate of those taps is 1.0003 T, and the engine's formula evaluated in double
precision gives 1.0066 T. The 0.006 T between the two is the
formula's assumption of eigenvalues of equal magnitude. At that root the two truncated matched
filters change in amplitude differently across each segment, and the eigenvalue magnitudes of a
segment differ by 5 to 18 percent. The fixed-point loss on that set is 0.0002 T.

Limits
------

- The estimate assumes that the taps, with the aligner settings, invert the channel over
  +/-0.45/T. Before CMA has converged, and with the taps at the wrong T/2 position, the reading
  has no meaning.
- A near-singular tap matrix (both outputs on one polarization) reads far above its DGD. With
  the Y row a copy of the X row one symbol later and a DGD of 0.25 T or more, every segment has
  ``det M`` close to zero, so ``B`` is close to ``A``, and the register reads 5/3 T (33.9 ps at
  P = 128) within 0.4 T. Below 0.25 T the trace vanishes as well and the reading lies anywhere
  above T. The unit testbench checks both on 40 such sets per run. The 0.4 T is not a bound. It
  holds on the draws of seeds 1 to 3, but another draw of the same construction gave 2.34 T for
  a set at 0.448 T.
- Under CMA the taps of 16QAM never come to rest. At the reset step size they change by about
  5 % per 1,024 clocks at P = 128 and 6 to 12 % at P = 16, in the RTL and in the double-precision
  receiver alike. On the adapt_dgd channel the double-precision receiver's estimates under CMA
  then scatter by 0.007 T (one standard deviation) about a mean 0.011 T above the channel at
  P = 16 and 0.011 T below it at P = 128, and 1 to 2 % of them lie outside 0.025 T. Under DD at
  P = 16 the scatter is 0.0014 T.
- Higher-order PMD is averaged over the 0.9/T between the outer frequencies, with the weights
  above.
- PDL that sits between DGD sections makes the response non-unitary, and the reading then
  departs from the first-order DGD. The channel model puts its PDL after the DGD, where it
  cancels. Taps whose two principal states differ in amplitude across a segment have the same
  effect on a smaller scale, as the monitors test taps show above.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - use
   * - ``adapt_dgd_taps``
     - in
     - taps in use (``adapt_mimo_taps``), indexed ``[out][in][tap]``
   * - ``adapt_dgd_taps_load``
     - in
     - whole-set load pulse (``adapt_mimo_taps_load``)
   * - ``frame_dgd_align``
     - in
     - aligner setting per output polarization (``frame_mimo_align``), 3-bit two's complement
   * - ``dgd_ctrl_value``
     - out
     - DGD in 0.1 ps at the symbol rate of the build, unsigned 16 bits

Reset
-----

The sequencer, the pending start, the pipeline valid bits and ``dgd_ctrl_value`` are reset, and
the register reads 0 until the first run ends. The operation and destination of every step in
the MAC pipeline, and the first-tap flag, entry and pass that travel down the DFT pipeline, are
reset with the valid bits beside them. The snapshot of the taps and the aligner settings and the
arithmetic registers are not reset, because they are data that a run loads before it reads
them, and a reset during a run drops the run.

Verification
------------

The unit testbench (``dv/unit/kd_dgd``) runs, besides the 300 random sets, the file sets, the
clamp sets and the 40 near-singular sets above, a centre spike, a load on every clock for three
run times followed by a last set that must be read within two run times, a reset in the middle
of a run (the value must clear and the run must not finish), and a load in the first clock after
reset. It checks that the value never changes before the run time of 818 clocks after a load in
idle, and that under the loads on every clock it changes exactly every 818 clocks, so each run
ends with a load pending and the next run starts at once. The bound checker ``kd_dgd_checker`` rebuilds the run
schedule from the ports and asserts that the value moves only at the end of a run, that a load in
idle starts a run and that the value is never unknown.
