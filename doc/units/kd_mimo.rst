kd_mimo
=======

kd_mimo is the 2x2 butterfly equalizer. It takes 2P T/2 samples per polarization per clock
from kd_timing and computes only the P symbol-spaced outputs per polarization, each from 15
complex taps on each input polarization. A per-polarization symbol aligner follows, and the
output register stamps the superframe position from kd_frame. The unit has no stall and a fixed
depth of 9 clocks, which is its whole budget.

Indexing
--------

We count T/2 samples of input polarization ``c`` (0 = X, 1 = Y) globally, so that sample ``i``
of the word presented in cycle ``k`` is ``x_c[2Pk + i]``. Tap ``t`` (0 to 14) from input ``c``
to output ``r`` is ``w[r][c][t]``. The filter output ``m`` of polarization ``r`` is

.. math::

   F_r[m] = Q\Big(\sum_{c=0}^{1}\sum_{t=0}^{14} w[r][c][t]\; x_c[2m + 1 - t]\Big)

with ``Q`` as given under Arithmetic. Tap 0 meets the newest sample and tap 14 the oldest. The
centre tap 7 meets ``x_c[2m - 6]``, an even sample.

The word presented in cycle ``k`` produces the filter outputs ``m = kP + j`` for ``j = 0`` to
``P - 1``. Output ``j`` reads samples ``2j + 1 - t`` of its own word, so the newest sample it
needs is sample ``2j + 1`` and no lookahead word is needed. For the lowest lanes the index goes
negative, which reaches the last 13 samples of the previous word (samples ``2P - 13`` to
``2P - 1``). The unit keeps exactly those 13 samples per polarization in its input register.

The aligner then gives output lane ``j`` of polarization ``r`` the filter output

.. math::

   y_r[k, j] = F_r[kP + j - 2 - d_r]

where ``d_r`` is the aligner setting (-2 to +2). A positive setting delays that polarization's
stream by ``d_r`` symbols against a setting of 0. The fixed offset of 2 lets a setting of -2
work without a lookahead word. With a centre spike and ``d_r = 0``, lane ``j`` therefore carries
8 times T/2 sample ``2j - 10`` of its word, or ``2j - 10 - 2d_r`` in general.

Pipeline
--------

A word presented in cycle ``n`` leaves on ``mimo_foe_data`` in cycle ``n + 9``.

.. list-table::
   :header-rows: 1

   * - stage
     - content
   * - s1
     - input word, 13-sample history, data pre-sums ``re + im`` and ``im - re``
   * - s2
     - three real products per complex product, 90 per output symbol
   * - s3
     - tree levels 1 and 2 (complex product, then pairs), 15 terms
   * - s4
     - tree levels 3 and 4, 4 terms
   * - s5
     - tree levels 5 and 6, the full sum
   * - s6
     - clamp to the passing region (Arithmetic), saturation flag per symbol
   * - s7
     - aligner lane mux, saturation OR per 16 symbols
   * - s8
     - delay, saturation OR over the groups
   * - s9
     - output register, position stamp

Stages s2 to s6 form ``kd_mimo_symbol``, the slice for one output symbol, which is instantiated
2P times. It carries 90 multipliers, so the unit has 2,880 at P = 16 and 23,040 at P = 128. At
about 68,000 cells the symbol slice is too large for one layout run, so it holds only slices and
their wiring: the 30 complex products (``kd_mimo_product``, three multiplies and their s2
registers), the adder tree (``kd_mimo_tree``, s3 to s5) and the clamp (``kd_mimo_clamp``, s6).
Each of them ends in its own registers, and the clamp takes the s5 sums registered in the tree,
so layout can take each slice alone and the symbol slice with the three as abstracts.

Every other datapath that repeats per sample or symbol is a slice module in a generate loop too,
and each slice takes its inputs as part-selects of packed words. The top of the unit holds only
the sample history, the tap set, the symbol tail and output registers, the aligner settings, the
saturation OR and the sideband.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Work
   * - ``kd_mimo_sample``
     - 2 x 2P
     - input register and the two data pre-sums of one T/2 sample (s1)
   * - ``kd_mimo_symbol``
     - 2 x P
     - one output symbol (s2 to s6) from window positions ``2j`` to ``2j + 14`` of both inputs,
       as the three slices below
   * - ``kd_mimo_product``
     - 30 per symbol slice
     - the three real multiplies of one complex tap product (s2)
   * - ``kd_mimo_tree``
     - 1 per symbol slice
     - tree levels 1 to 6 with the rounding half (s3 to s5)
   * - ``kd_mimo_clamp``
     - 1 per symbol slice
     - shift, passing-region test, clamp and saturation flag (s6)
   * - ``kd_mimo_align``
     - 2 x P
     - five-way lane mux of the aligner for one output lane (s7)

Every multiply sits alone in s2, with operands of 10 x 13 and 12 x 11 bits. Stages s3 to s5
each hold two adder levels of at most 28 bits. A 32-bit add takes 1.1 ns at the slow corner, so
two levels take about 2.2 ns of the 2,604 ps period, and the tree needs no further register. The
rounding half enters the tree at level 3 as the partner of the odd pair, so the sum reaches s6
already rounded and s6 needs no rounding add. s6 compares the sum with four thresholds and,
in parallel, forms the 15-bit corner sum ``|re| + |im|`` as one carry-save level and one carry
chain, then selects. s8 holds no logic. If layout finds a tree stage too slow, a third tree
register can take its place and the depth stays at 9.

The hierarchical synthesis of the slice alone at ``P = 128`` (``make synth
UNITS=kd_mimo_symbol``) gives 70,266 cells and a worst register path slack of +275 ps at the slow
corner before placement, in ``kd_mimo_product``, so every tree and clamp stage has more slack
than that. Its port-to-port paths, wires and buffers between the slices, reach -129 ps.

Arithmetic
----------

Samples are 10-bit two's complement (``a + jb``) and taps are 12-bit Q1.10 (``c + jd``, 1.0 =
1024). Each complex product uses three multiplies:

- ``k1 = a (c + d)``, a 10 x 13 product
- ``k2 = d (a + b)``, a 12 x 11 product
- ``k3 = c (b - a)``, a 12 x 11 product
- ``re = k1 - k2``, ``im = k1 + k3``

The tap sum ``c + d`` (13 bits) is formed once when a set is loaded and held beside the set. The
data sums ``a + b`` and ``b - a`` (11 bits) are formed once per sample in s1 and shared by every
output that uses the sample. Products are 23 bits. The tree runs at 28 bits. Every product is
bounded by 2^21 and the 30-term sum by 30 x 2^21 < 2^26, so nothing wraps before rounding and
the sum is exact. A model can therefore use the plain four-multiply product and any summation
order.

The exact sums ``s_re`` and ``s_im`` become a symbol by

- ``v = floor((s + 64) / 128)`` per component, which is a shift right by 7 with rounding half up,
- ``Q(s) = v`` when ``v`` lies in the passing region, in the 13-bit symbol word,
- otherwise each component of ``v`` clamped to the range -2880 to +2880 (``SYM_CLAMP``), and the
  symbol is saturated.

The passing region is the union of two sets:

.. list-table::
   :header-rows: 1

   * - Set
     - Condition
   * - square
     - ``|v_re| <= 2880`` and ``|v_im| <= 2880`` (``SYM_CLAMP``)
   * - octagon
     - ``|v_re| <= 3761`` and ``|v_im| <= 3761`` (``SYM_AXIS_LIMIT``) and
       ``|v_re| + |v_im| <= 5319`` (``SYM_DIAGONAL_LIMIT``)

The shift of 7 rather than 10 gives the unit a fixed gain of 8. Samples arrive at an RMS of
about 64 per component and the decision grid sits at 256 to 768 (QPSK at 512), so a main tap
near 1.0 already lands on the grid. ``SYM_CLAMP`` is 45/64 of the rail of the word. The octagon
is the regular octagon inscribed in the circle of radius ``2880 sqrt 2``, so every symbol that
leaves the unit, passed or clamped, has a magnitude of at most 4,073 and ``|re| + |im|`` of at
most 5,760. The rotations of kd_foe and kd_cpr and the negations of kd_demap therefore never
reach the rail, as the microarchitecture note sets out under clamps along the symbol path.
A clamped symbol always changes, because a symbol with both components within 2,880 passes.

Taps
----

The set in use is held in the unit (real, imaginary and tap sum per tap) and reset to a centre
spike, 1024 on tap 7 of XX and YY and zero elsewhere, the same as kd_adapt's reset set. When
``adapt_mimo_taps_load`` is high in cycle ``n``, the unit copies the whole of
``adapt_mimo_taps`` at the end of that cycle. The word presented on ``timing_mimo_data`` in
cycle ``n`` is the first word filtered with the new set, and every earlier word uses the old set
entirely. Every product of one word is formed in the same clock from the same register, so a
word never mixes two sets. Its history samples are multiplied by the set of the word they are
used for.

The port ``adapt_mimo_taps`` is indexed ``[out][in][tap]``, so element w[r][c][t] is register
address (2r + c) x 15 + t.

Aligner
-------

``frame_mimo_align`` carries one 3-bit two's-complement setting per polarization. The unit
registers it, clamps values outside -2 to +2 to the nearer end, and applies a value presented in
cycle ``n`` to the word that leaves in cycle ``n + 4`` and to every later word. The mux reads the
current filter word and the last four symbols of the previous one, so its depth does not depend
on the setting. A change of setting drops or repeats that many symbols of the polarization at
the word boundary.

Both aligner settings reset to 0, which applies to every word that leaves before the first
registered setting takes effect.

Sideband
--------

``valid``, ``tag`` and ``commit`` leave exactly 9 clocks after they arrive. kd_mimo uses no
committed configuration field, so the commit marker only passes through.

``clean`` follows the input words actually used. With ``c_k`` the clean bit of the word presented
in cycle ``k``, the word leaving 9 clocks later has

- ``clean = c_k AND c_(k-1) AND c_(k-2)``, or
- ``clean = c_k AND c_(k-1)`` when both aligner settings in effect for that word are -2, because
  no symbol of the previous filter word is then used.

The bit before the first word after reset is taken as 0, so the first two words after reset
leave with ``clean`` low.

Position stamp. ``frame_mimo_pos`` and ``frame_mimo_pos_valid`` in cycle ``n`` are the
superframe position of lane 0 of the word that leaves ``mimo_foe_data`` in cycle ``n + 1``, and
the output register copies them into ``pos`` and ``pos_valid`` of that word. kd_frame must
present them one clock ahead of the word they describe. The ``pos`` fields arriving from
kd_timing are ignored.

Saturation event
----------------

``mimo_ctrl_sat`` is high with the word from input cycle ``k`` when any real or imaginary part of
filter word ``k`` was clamped and filter word ``k`` is clean (``c_k AND c_(k-1)``). A clamped
symbol that the aligner moves into the next output word is reported with its own filter word.
Gating by ``clean`` also keeps unknown history after reset away from the saturation counter.

Headroom. The reset spike gives an output RMS of 512 per component for an input RMS of 64,
and it stays in use through the CD scan, where a hypothesis far from the link's CD (3,648 ps/nm
left at the +2,048 ps/nm hypothesis on a -1,600 ps/nm link) leaves a signal close to Gaussian.
The faces of the octagon lie 3,761 from the origin, 7.35 standard deviations at 512. For a
complex Gaussian symbol with 512 per component, the probability of leaving the passing region is
6.6e-13 (1.5e-12 at 520), against 3.7e-8 for the square of 2,880 alone. One scan passes 878
words of 2P symbols, so at P = 128 a saturation count in a scan has a probability of 1.5e-7
(3.5e-7 at 520), which is the figure we design for, against 8e-3 for the square alone. In the
top-level test sat_scan the spike output had an RMS of 479 over the scan and of 510 with the
+2,048 ps/nm set held for 16,384 clocks, where the largest component was 2,632 (5.16 times the
RMS) over 4.19 million symbols, none outside the square. With taps
that put the output on the 16QAM grid, the outer level of 768 leaves 11.5 dB. The largest
symbol seen at the top level, 2,069 in magnitude with static taps at the wrong T/2 position
(top128 smoke_16qam), stays inside the square.

Reset
-----

The sideband, the tap set in use, the aligner settings and the saturation path are reset. The
sample history, products and symbols are not, and they are covered by ``clean`` until two words
have entered.

Verification
------------

The unit testbench drives kd_adapt's tap store and kd_mimo together and compares every output
word with a reference written from this note. The reference uses the four-multiply product,
the ``floor`` rounding in double precision and the tap set that the load rule assigns to each
word. It checks data bit-exactly, the sideband, the saturation event and the tap read-back.
ADAPT_ENABLE stays 0 while ``frame_adapt_same_pol`` and the sequencer word are random, so
kd_adapt's COG steer, reinit and saturation outputs must stay at zero. The
bound checker adds the sideband depth, the position stamp, the clean rule and the absence of
unknowns.

.. list-table::
   :header-rows: 1

   * - case
     - what is checked
   * - centre spike from reset
     - pass-through against 8 times the input sample, and the reference
   * - random data and taps
     - bit-exact output and saturation flag, moderate and full-scale taps
   * - extreme corners
     - data of -512 and +511 with taps of -2048 and +2047, which bounds the tree width
   * - tap swap
     - random loads, back-to-back loads and writes in the load cycle, each word against its own set
   * - aligner
     - all 25 setting pairs, then random settings including the clamped values
   * - clean
     - invalid and unclean words at random, including the case of both settings at -2
   * - clamp threshold
     - product sums exactly on the clamp threshold
   * - clamp limits
     - symbols on both sides of the axis and diagonal limits and of the square's edge inside and
       outside the octagon, both signs
   * - reset
     - reset in mid-traffic, outputs at rest during reset, a tap write in the first cycle after it

Results of ``make unit`` with seed 1 (the Makefile default). The P = 16 row is from the slice
form. The P = 128 row is from the flat form, the square clamp alone and a testbench without the
clamp threshold and clamp limits cases, and has not been run again.

.. list-table::
   :header-rows: 1

   * - P
     - words compared
     - symbols compared
     - saturated words
     - tap loads
     - result
   * - 16
     - 2,469
     - 78,938
     - 511
     - 84
     - pass
   * - 128
     - 1,884
     - 481,781
     - 943
     - 71
     - pass
