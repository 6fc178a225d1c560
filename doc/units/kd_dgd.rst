kd_dgd DGD monitor
==================

kd_dgd estimates the differential group delay of the link from the equalizer taps in use and
holds the result for the DGD register. It sits beside the data path, reads ``adapt_mimo_taps``
and ``adapt_mimo_taps_load`` only, and adds no clock to the path. The engine is sequential: one
estimate takes 139 clocks and uses four 12 x 16 multipliers, four 19 x 18 multipliers, two
iterative CORDICs and two bit-serial square roots.

Estimate
--------

The equalizer approximates the inverse of the channel's Jones matrix. With ``W(f)`` the 2 x 2
response of the taps, the matrix ``W(f2) W(f1)^-1`` is similar to the channel's
``H(f1)^-1 H(f2)``. For a first-order DGD element between any two SOP rotations its eigenvalues
differ in phase by ``2 pi (f2 - f1) tau``. A common gain, a common delay, a flat PDL, residual CD
and the frequency offset all cancel, because they are the same on both eigenvalues or sit
outside the similarity.

We take ``f1 = -1/(8T)`` and ``f2 = +1/(8T)``, which are 1/16 of the T/2 sample rate (6.144 GHz
at P = 128) and lie well inside the passband. For tap ``t`` (0 to 14) of entry ``w[r][c]``:

.. code-block:: text

   W1[r][c] = sum w[r][c][t] exp(+j pi t / 8)
   W2[r][c] = sum w[r][c][t] exp(-j pi t / 8)

No inverse is formed. With ``a, b, c, d`` the entries XX, XY, YX and YY:

.. code-block:: text

   det1 = a1 d1 - b1 c1,  det2 = a2 d2 - b2 c2
   tr   = a2 d1 - b2 c1 - c2 b1 + d2 a1          (trace of W2 adj W1)
   A    = tr^2,  B = tr^2 - 4 det1 det2

The eigenvalues of ``W2 adj W1`` are ``(tr +/- sqrt(B)) / 2``. For a unitary response (up to a
gain) ``sqrt|A|`` and ``sqrt|B|`` are proportional to ``|cos(phi/2)|`` and ``|sin(phi/2)|``, where
``phi`` is the eigenvalue phase difference, so

.. code-block:: text

   phi / 2 = atan2(sqrt|B|, sqrt|A|)          in 0 .. pi/2
   DGD     = phi / (2 pi (f2 - f1)) = (phi / 2) x 8T / (2 pi)

The reading covers 0 to 2T (40.7 ps at P = 128, 325.5 ps at P = 16). A DGD between 2T and 4T
folds back and reads as ``4T - DGD``.

Run schedule
------------

The engine is idle after reset. A run starts in a cycle ``c`` in which the engine is idle and
``adapt_mimo_taps_load`` is high, or was high in any cycle while the last run was busy. The run
copies ``adapt_mimo_taps`` at the end of ``c``, which is the set kd_mimo takes in the same clock.
The result is on ``dgd_ctrl_value`` from cycle ``c + 139``, and the engine is idle again in that
cycle, so a load in ``c + 139`` starts the next run at once. Loads during a run are merged into
one pending start, and the next run copies the taps in use when it starts.

During adaptation the taps load nearly every clock, so the register follows the taps with a new
value every 139 clocks. With static taps the register changes only after a tap load over APB. The
reset set is the centre spike, which reads 0.

Arithmetic
----------

.. list-table::
   :header-rows: 1

   * - clocks
     - work
   * - 1 to 63
     - one tap per clock over XX, XY, YX, YY: products with Q1.14 twiddles (``cos(k pi/8)`` as
       16384, 15137, 11585, 6270, 0), then both frequencies accumulated exactly in 31 bits
   * - 64, 65
     - block normalization of the 16 components to 18 bits with one common right shift
   * - 66 to 76
     - complex multiply-accumulate, eight steps for ``det1``, ``det2`` and ``tr`` (40 bits)
   * - 77, 78
     - normalization of ``tr``, ``det1`` and ``det2`` to 18 bits with one common shift
   * - 79 to 83
     - ``A`` and ``B`` (40 bits)
   * - 84, 85
     - normalization of ``A`` and ``B`` to 24 bits with one common shift
   * - 86 to 102
     - two vectoring CORDICs give ``K |A|`` and ``K |B|`` (16 steps, ``K`` = 1.647)
   * - 103 to 119
     - bit-serial square roots of both magnitudes, shifted up to 32 bits, giving 16-bit roots
   * - 120 to 136
     - vectoring CORDIC on ``(sqrt(K|A|), sqrt(K|B|))`` for the angle, in 2^-24 turns
   * - 137, 138
     - angle in 2^-16 turns times the scale, rounded into the register

The same synthesis flow as ``make synth`` (``P=16 UNITS=kd_dgd`` in ``syn/``) gives 40,027 cells
and a worst setup slack of +1,290 ps at the slow corner before placement.

Every shared shift and the CORDIC gain cancel in the ratio, so the normalizations only set the
precision. A normalization shifts right only, so small values stay exact. A multiplier with an
operand over 12 bits has a stage of its own, and no stage holds more than one wide add.

The register value is ``round(angle x S / 2^24)`` with ``angle`` in 2^-16 turns and
``S = round(160,000,000 / (3P))``, which is ``80 T / 2^16`` times 2^24 in units of 0.1 ps
(416,667 at P = 128 and 3,333,333 at P = 16). An angle just below zero from the last CORDIC step
reads 0, and so does a set with ``A`` and ``B`` both zero.

Accuracy
--------

The unit testbench builds tap sets from a known DGD. Each principal state gets a 15-tap
Hann-windowed sinc fractional delay (window half-width 8 T/2 samples) centred at tap 7 plus a
random offset of up to half a T/2 sample, the two delays being one DGD apart. The pair sits
between two random SOP rotations, followed by PDL of 0 to 2 dB on the input side, a random gain
of 0.5 to 1.2 and a random common phase. The taps are rounded to Q1.10. The testbench checks
every reading against the DGD the set was built for and against a double-precision computation
of the eigenvalue phase difference of the same rounded taps, written separately from the
engine's formula.

The limits are 0.025 T against the built DGD (0.51 ps at P = 128) and 0.01 T against the
double-precision estimate (0.2 ps at P = 128), over 0 to 1.475 T (0 to 30 ps at P = 128).

Results of ``make unit`` (``kd_dgd:default``) at P = 16, and of the same testbench built with
the P = 128 file list, 302 estimates per run:

.. list-table::
   :header-rows: 1

   * - P
     - seed
     - worst error against the DGD
     - worst error against the double estimate
   * - 16
     - 1
     - 0.0109 T (0.22 ps at P = 128)
     - 0.0031 T (0.06 ps)
   * - 16
     - 2
     - 0.0091 T (0.19 ps)
     - 0.0049 T (0.10 ps)
   * - 16
     - 3
     - 0.0081 T (0.17 ps)
     - 0.0025 T (0.05 ps)
   * - 128
     - 1
     - 0.0100 T (0.20 ps)
     - 0.0049 T (0.10 ps)

Most of the error against the built DGD is the fractional-delay design and the Q1.10 rounding of
the taps, not the engine. The engine has not been measured on taps from a converged adaptation
at the top level, because the adaptive top-level tests do not reach a clean link yet.

Limits
------

- The estimate assumes that the taps invert the channel around ``+/-1/(8T)``. Before CMA has
  converged, and with the taps at the wrong T/2 position, the reading has no meaning.
- A near-singular tap matrix (both outputs on one polarization) gives ``B`` close to ``A`` and
  reads about T (20.3 ps at P = 128), whatever the DGD.
- Higher-order PMD is averaged over the 12.3 GHz between the two frequencies at P = 128.
- PDL that sits between DGD sections makes the response non-unitary, and the reading then
  departs from the first-order DGD. The channel model puts its PDL after the DGD, where it
  cancels.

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
   * - ``dgd_ctrl_value``
     - out
     - DGD in 0.1 ps at the symbol rate of the build, unsigned 16 bits

Reset
-----

The sequencer, the pending start, the pipeline valid bits and ``dgd_ctrl_value`` are reset, and
the register reads 0 until the first run ends. The snapshot and the arithmetic registers are not
reset, and a reset during a run drops the run.

Verification
------------

The unit testbench (``dv/unit/kd_dgd``) runs, besides the 300 random sets above, a centre
spike, a load on every clock for three run times followed by a last set that must be read within
two run times, a reset in the middle of a run (the value must clear and the run must not finish),
and a load in the first clock after reset. It checks that the value never changes before the run
time of 139 clocks after a load in idle. The bound checker ``kd_dgd_checker`` rebuilds the run
schedule from the ports and asserts that the value moves only at the end of a run, that a load in
idle starts a run and that the value is never unknown.
