kd_cdcomp
=========

kd_cdcomp removes chromatic dispersion with an overlap-save filter in the frequency domain.
Every clock it joins the last ``N - S`` samples of the previous word and the ``S`` new samples of
each polarization into an ``N``-point block, transforms it with a fully parallel FFT, multiplies
bin ``k`` by ``H(k) = exp(-j K D f_k^2)``, transforms back and keeps the middle ``S`` samples.
The filter is zero-phase, so the group delay is ``(N - S) / 2`` samples at every CD setting and
the unit depth is exactly ``CDCOMP_DEPTH`` (30 clocks) at every ``P``.

The compensated bins (after the ``H`` multiply, before the inverse FFT) also leave on
``cdcomp_timing_bins`` for the timing error detector, with their own sideband.

Coefficients come from a generator that computes the quadratic phase from the CD in use and
fills the inactive one of two coefficient banks. The banks swap between two blocks, so no block
ever mixes two sets. Each new set is chosen by a decision. A commit, a step of the blind CD scan
or a change of the CD source takes one, and the set reaches the bin multiply 12 clocks later. For
a commit that is the block carrying the marker. The blind scan looks
for the CD that maximizes the timing detector's determinant magnitude. It runs when the
sequencer or kd_ctrl pulses ``ctrl_all_seq.scan_start`` and takes 878 clocks at every ``P``.

Pipeline
--------

A word that is on the input ports in cycle ``n`` leaves in cycle ``n + 30``. Its bins leave in
cycle ``n + 15`` at every ``P``. We pad the input side so that the bin multiply always reads the
coefficient bank at register 12, which gives the generator the time it needs at ``P = 128``, and
pad the output side up to 30.

.. list-table::
   :header-rows: 1

   * - registers
     - content
   * - 1 to ``WORD_PAD``
     - input words, with the overlap history register beside the last one
   * - ``WORD_PAD + 1`` to 12
     - forward FFT, ``FFT_DEPTH`` registers
   * - 13
     - bank select, bin multiply pre-adds
   * - 14
     - bin multiply products
   * - 15
     - rounded bins to the inverse FFT, exported bins and ``cdcomp_timing_bins_sb``
   * - 16 to ``15 + FFT_DEPTH``
     - inverse FFT
   * - ``16 + FFT_DEPTH``
     - output rounding, saturation and keep window
   * - up to 30
     - output padding

The FFT has ``NSTAGE = ceil(log2(N) / 2)`` stages. Each stage has one butterfly register, and
each stage except the last is followed by a twiddle multiply with two registers (products, then
the rounded sum), so ``FFT_DEPTH = 3 NSTAGE - 2``.

.. list-table::
   :header-rows: 1

   * - P
     - N
     - S
     - overlap
     - radices
     - FFT_DEPTH
     - DATA_W
     - WORD_PAD
     - output registers
     - fill clocks
   * - 16
     - 32
     - 20
     - 12
     - 4, 4, 2
     - 7
     - 16
     - 5
     - 8
     - 1
   * - 32
     - 64
     - 40
     - 24
     - 4, 4, 4
     - 7
     - 16
     - 5
     - 8
     - 2
   * - 64
     - 128
     - 80
     - 48
     - 4, 4, 4, 2
     - 10
     - 17
     - 2
     - 5
     - 4
   * - 128
     - 256
     - 160
     - 96
     - 4, 4, 4, 4
     - 10
     - 17
     - 2
     - 5
     - 8

Block and clean bit
-------------------

Block sample ``b[n]`` is sample ``S - (N - S) + n`` of the previous word for ``n < N - S`` and
sample ``n - (N - S)`` of the current word otherwise. Output sample ``j`` of a word is block
position ``(N - S) / 2 + j`` after the inverse transform, so the output is delayed by
``(N - S) / 2`` samples against the input.

Every output word uses the previous input word, so its clean bit is
``clean(this word) AND clean(previous word)``. The previous clean bit is held in a register that
resets to 0, which makes the first word after reset unclean. Both sidebands carry this clean bit.
Every other sideband field passes unchanged.

Arithmetic
----------

All values are two's complement integers. ``x >> k`` is an arithmetic shift (floor division by
``2^k``), and rounding always adds half an LSB before the shift (round half up). Complex values
are handled per component.

Formats
~~~~~~~

* Internal data has ``FRAC_W = 2`` fraction bits below the input LSB and ``DATA_W = 11 + NSTAGE
  + FRAC_W`` bits. An input sample ``s`` enters as ``s * 4``.
* Twiddles are 12-bit with 1.0 = 2048, coefficients ``H`` are 12-bit with 1.0 = 1024.
* The phase word is 40 bits with one turn = ``2^40``.

Forward and inverse FFT
~~~~~~~~~~~~~~~~~~~~~~~

Both transforms are the same decimation-in-frequency structure, with ``W = exp(-j 2 pi / M)``
in the forward transform and its conjugate in the inverse. Stage ``s`` (from 0) works on
sub-transforms of ``M = N / 4^s`` points. Its radix is ``R = 2`` when it is the last stage and
``log2(N)`` is odd, otherwise ``R = 4``, and its stride is ``Q = M / R``. For every group ``g``
and offset ``i < Q`` the butterfly reads ``x_m = a[g M + i + m Q]`` and writes output ``k`` to
the same place with ``m`` replaced by ``k``.

Radix-4 butterfly, with ``u = -j`` forward and ``u = +j`` inverse::

    y_k = (x_0 + u^k x_1 + u^(2k) x_2 + u^(3k) x_3 + (1 + j)) >> 1

Radix-2 butterfly, forward (no scaling) and inverse::

    forward:  y_0 = x_0 + x_1               y_1 = x_0 - x_1
    inverse:  y_0 = (x_0 + x_1 + 1) >> 1    y_1 = (x_0 - x_1 + 1) >> 1

After every stage except the last, the value at position ``p`` is multiplied by the twiddle of
index ``t = (i k 256 / M) mod 256``, where ``i = (p mod M) mod Q`` and ``k = (p mod M) div Q``.

* If ``t`` is a multiple of 64 the twiddle is an exact rotation by ``(-j)^(t/64)`` forward or
  ``(+j)^(t/64)`` inverse.
* Otherwise ``c = round(2048 cos(2 pi t / 256))`` and ``s = round(2048 sin(2 pi t / 256))``,
  rounded half away from zero, and the product ``z = x (c - j s)`` forward or ``x (c + j s)``
  inverse is formed exactly and reduced as ``(z + 1024) >> 11``.

After the last stage, bin ``k`` sits at position ``pos(k)``. Write ``k`` in mixed radix with the
least significant digit first, ``k = d_0 + R_0 (d_1 + R_1 (d_2 + ...))``. Then
``pos(k) = (...((d_0 R_1 + d_1) R_2 + d_2)...)``. The inverse transform returns block position
``n`` at ``pos(n)`` in the same way.

The radix-4 stages halve, the forward radix-2 stage does not and the inverse one does, so the
overall gain from input to output is one. The forward transform returns
``DFT / 2^floor(log2(N) / 2)``.

Range
~~~~~

No internal value can overflow, so the FFT, the bin multiply and the inverse FFT have no
saturation logic. A value in the forward transform is a sum of ``m`` block samples with
unit-magnitude weights, divided by ``sqrt(m)``, or by ``sqrt(m / 2)`` after a forward radix-2
stage. By Cauchy-Schwarz it is at most the norm of the block, or ``sqrt 2`` times it, and a block
of 10-bit samples has a norm of at most ``724 sqrt(N)``. The inverse transform sees bins whose
norm is within that bound and its radix-2 stage halves, so the same bound holds there. Every
internal magnitude is therefore below ``724 * 2^NSTAGE`` input LSBs, against a range of
``1024 * 2^NSTAGE``. The rounding and the twiddle and coefficient magnitudes (at most 1.0007) use a small
part of that margin. The only saturation is at the two outputs.

Bin multiply
~~~~~~~~~~~~

For bin ``X = a + j b`` and coefficient ``H = c + j d`` we form, with three multiplies,
``c (a + b) - b (c + d)`` and ``c (a + b) + a (d - c)``, which are exactly
``z = X H``. Then:

* to the inverse transform: ``(z + 512) >> 10``, kept in ``DATA_W`` bits,
* to ``cdcomp_timing_bins``: ``(z + 1024) >> 11`` saturated to ``[-2048, 2047]``.

Each rounded result is written as one three-operand sum of the two products and the rounding
constant, so the stage after the products holds one carry-save level, one add and the range
test.

An exported bin therefore counts half input LSBs and is about
``2 DFT(block)(k) H(k) / 2^floor(log2(N) / 2)``. A white input with an RMS of 64 LSB per component
gives exported bins with an RMS of 128 LSB (``P`` = 32, 128) or 181 LSB (``P`` = 16, 64), which
leaves 24 or 21 dB to full scale. The bins are in natural order, index ``k`` of
``cdcomp_timing_bins[pol]`` is the frequency ``k * 240 MHz`` for ``k < N/2`` and
``(k - N) * 240 MHz`` otherwise.

Output
~~~~~~

Output sample ``j`` is block position ``(N - S) / 2 + j`` of the inverse transform, reduced as
``(y + 2) >> 2`` and saturated to ``[-512, 511]``.

Coefficient generator
---------------------

Phase
~~~~~

For the CD value ``D`` in use (16-bit signed, ps/nm) and signed bin ``k_s`` (``k`` below
``N/2``, ``k - N`` otherwise) the phase word is::

    phi(k) = (D * 253767 * k_s^2) mod 2^40

``253767 = round(2^40 lambda^2 (240 MHz)^2 10^-3 / (2 c))`` is ``K D f^2 / (2 pi)`` for
``D = 1`` ps/nm and one bin, in units of ``2^-40`` turn, with ``lambda = 1550`` nm and
``c = 299 792 458`` m/s. It is written into the generated table package.

The hardware never multiplies by ``k_s^2``. Lane ``l`` (of 32) handles
``k_s = l - N/2 + 32 f`` in fill clock ``f``. At the start it loads
``phi = D (C (l - N/2)^2)``, a step ``D (64 C (l - N/2))`` and a shared bias ``D (1024 C)``,
where ``C = 253767`` and the bracketed products are constants. Each later fill adds step and bias
to the phase and ``D (2048 C)`` to the bias, all modulo ``2^40``. This is exact, so the model can
use the closed form above.

Lookup
~~~~~~

The phase is rounded to 1/1024 turn, ``i = (((phi >> 29) + 1) >> 1) mod 1024``, and split into
quadrant ``q = i >> 8`` and offset ``c = i mod 256``. The quarter table holds
``T[m] = round(1024 sin(2 pi m / 1024))`` for ``m = 0 .. 256``, rounded half away from zero.

.. list-table::
   :header-rows: 1

   * - q
     - Re H
     - Im H
   * - 0
     - ``T[256 - c]``
     - ``-T[c]``
   * - 1
     - ``-T[c]``
     - ``-T[256 - c]``
   * - 2
     - ``-T[256 - c]``
     - ``T[c]``
   * - 3
     - ``T[c]``
     - ``T[256 - c]``

This is ``H = cos(phi) - j sin(phi)``, so ``D = 0`` gives exactly ``1024 + 0j`` on every bin.

The lookup register holds ``q`` and the two table entries. The index arithmetic and the table
read lie before it, and the signs of the quadrant and the bank write after it.

Fill, banks and swap
~~~~~~~~~~~~~~~~~~~~

* A decision in cycle ``d`` sets the CD of the new set, which ``cdcomp_ctrl_cd_in_use`` shows
  from cycle ``d + 1``. The generator registers the CD in cycle ``d + 1``, loads its lanes at the
  end of cycle ``d + 2`` and writes 32 bins per clock into the inactive bank at the ends of
  cycles ``d + 4`` to ``d + 3 + N/32``, each one clock after its lane's lookup register.
* The bank select flips in cycle ``d + 12``, so the block at the bin multiply in that cycle and
  every later block use the new set. At ``P = 128`` the last write lands at the end of cycle
  ``d + 11``, so the fill has no clock to spare there. The generator checks at elaboration that
  ``N/32 + 4`` does not exceed 12.
* The select is a register in ``kd_cdcomp_scan``. It toggles at the end of cycle ``d + 11``
  unless a decision is taken in that cycle, which is why it sits beside the decisions and not in
  the generator. Each bin slice takes both banks and the select and makes the 2:1 choice ahead of
  its pre-add register, so no path runs from a port of the scan, the generator or a bank slice
  straight to another port. The select reaches the ``N`` bin slices over a net of
  ``kd_cdcomp`` with buffers and no other logic.
* ``cdcomp_timing_bins_new`` is high in cycle ``d + 15``, with the exported bins of the first
  block of the new set, so that kd_timing can restart its acquisition on it.
* A decision cancels the flip of any earlier decision that has not flipped yet, so only the
  newest fill reaches the multiply and no fill writes a bank that is about to go into use.
* The generator restarts on every decision, also when the value did not change.

Decisions
~~~~~~~~~

The unit keeps active copies of ``ctrl_all_cfg.cd_value`` and ``ctrl_all_cfg.cd_scan_enable``.
Both load in the cycle in which the input sideband carries ``commit``, whatever ``valid`` is and
whether or not the scan runs. The scan result is in use when ``use_scan`` is 1, with

.. code-block:: text

   use_scan = cd_scan_enable (active copy) OR ctrl_all_seq.scan_forced
   target   = use_scan ? scan result : cd_value (active copy)

In each cycle at most one decision is taken. While the scan is idle the first that applies is
taken:

.. list-table::
   :header-rows: 1

   * - cause
     - condition in cycle ``d``
     - CD of the new set
   * - scan start
     - ``ctrl_all_seq.scan_start``
     - first hypothesis of the scan
   * - commit
     - marker on the input
     - ``cd_value`` from ``ctrl_all_cfg`` if neither ``cd_scan_enable`` from ``ctrl_all_cfg``
       nor ``scan_forced`` is set, else the scan result
   * - source change
     - ``target`` differs from the CD in use and no decision was taken in cycles ``d - 11`` to
       ``d - 1``
     - ``target``

With the marker on the input in cycle ``n`` the commit decision is taken in ``n``, so the bank
flips on the marker block. The source change covers ``scan_forced`` falling or rising
without a commit. While the scan runs it takes every decision. A marker then only loads the
active copies, and the committed CD goes into use when the scan ends, through its final
decision. A ``scan_start`` while the scan runs is ignored.

Blind CD scan
-------------

The scan steps the CD hypothesis in three passes and keeps, in each pass, the hypothesis with the
largest score. The second and third passes are centred on the best of the pass before.

.. list-table::
   :header-rows: 1

   * - pass
     - hypotheses
     - step (ps/nm)
     - centre
   * - coarse
     - 33
     - 128
     - 0 (so -2048 to +2048)
   * - middle
     - 7
     - 32
     - best coarse hypothesis
   * - fine
     - 7
     - 8
     - best middle hypothesis

Hypothesis ``i`` of a pass with ``count`` hypotheses is ``centre + (i - (count - 1) / 2) step``.
Its decision is taken 16 clocks after the one before, so it holds the bin multiply for one dwell
of 16 blocks. The coarse range covers +/-1,600 ps/nm with 448 ps/nm of margin, and the middle
and fine passes reach 120 ps/nm further.

Score. ``timing_cdcomp_metric`` arrives 25 clocks after its window's last block was at the bin
multiply (3 clocks to the exported bins and 22 in kd_timing). A window holds ``WINDOW = 256/P``
blocks. The score of a hypothesis is the sum of the metrics of the ``16 / WINDOW`` windows that
tile its dwell, those whose last block is block ``j`` of the dwell with
``j mod WINDOW = WINDOW - 1``. A metric whose ``timing_cdcomp_metric_valid`` is low adds zero.
That is 8 windows of 2 blocks at ``P = 128`` and one window of 16 blocks at ``P = 16``. The first
hypothesis of a pass sets the best, and a later one replaces it only with a strictly larger
score, so ties go to the more negative CD.

Timing. With ``scan_start`` in cycle ``s``:

- the decision of hypothesis ``i`` of a pass is taken in cycle ``p + 16 i``, where ``p`` is the
  first decision of the pass (``p = s`` for the coarse pass),
- the score of the last hypothesis of a pass is complete 53 clocks after its decision, and the
  next pass takes its first decision 54 clocks after it,
- the final decision is taken 54 clocks after the last fine decision. It sets
  ``cdcomp_ctrl_scan_result`` to the best fine hypothesis from the next cycle on, and its set is
  ``target`` (the result if ``use_scan`` is 1, the committed register value otherwise),
- ``cdcomp_ctrl_scan_done`` is high for one cycle, the cycle in which the final set flips, and
  ``cdcomp_ctrl_scan_busy`` is high from ``s + 1`` up to and including that cycle.

The coarse pass decides in ``s`` to ``s + 512``, the middle pass in ``s + 566`` to ``s + 662``, the
fine pass in ``s + 716`` to ``s + 812``, the final decision falls in ``s + 866`` and the scan is
done in ``s + 878``. That is 878 clocks (2.29 us) at every ``P``, against the 1,024 clocks of the
specification's CD_SCAN bound. The result register resets to 0 and keeps its value until the
next scan ends.

While the scan runs every new set restarts an unlocked timing loop (see the kd_timing note), so
the loop starts its acquisition on the final set.

Accuracy. The fine step gives a resolution of 8 ps/nm, so quantization alone leaves at most
4 ps/nm. The metric falls off with the residual CD because the phase of the bin products
drifts across the roll-off band. At ``P = 128`` the main lobe reaches its first null at a residual
of about 480 ps/nm, so the 128 ps/nm coarse grid always has a hypothesis well inside it.
We estimated the error with a floating-point model of the scan (QPSK with 0.1 roll-off, random
SOP, no DGD, true CD uniform over +/-1,600 ps/nm, 30 runs per row). At ``P = 16`` the roll-off band is one eighth as wide and the phase drift
64 times smaller, so the metric changes by only a few per cent across the whole range. The scan then
returns a hypothesis chosen by the metric noise, anywhere in the coarse range. This is harmless
at ``P = 16``, where even 2,000 ps/nm spreads the pulse by less than one symbol, which the
equalizer absorbs, but a scan result at ``P = 16`` says nothing about the fibre.

.. list-table::
   :header-rows: 1

   * - P
     - SNR per symbol
     - RMS error (ps/nm)
     - largest error (ps/nm)
   * - 128
     - 15 dB
     - 76
     - 187
   * - 128
     - 30 dB
     - 67
     - 147
   * - 16
     - 15 dB
     - 1,534
     - 3,526

At ``P = 128`` the error hardly depends on the noise. It comes from the data pattern, because a
single dwell of 16 blocks holds only about 16 x 22 bin pairs in the roll-off band, so the fine
step is well below the scatter of the score. A residual of 150 ps/nm spreads the pulse by about
three symbols, which the 15-tap equalizer can still absorb but which uses part of its span.
These figures are estimates, and CD_SCAN_RESULT carries no stated tolerance. The top-level
acquisition tests at ``P = 128`` (``make test``, ``acq_time`` and ``acq_wrong_cd``) compare the
scan result with the channel against a limit of their own, 200 ps/nm. On seed 1 the scan
returned 1,568 ps/nm for +1,600 (``acq_time`` case 0), -1,464 for -1,600 (case 1) and 1,592 for
+1,600 after a register of the wrong sign (``acq_wrong_cd``). With 136 ps/nm left over the timing
loop needed 505 of its 512 clocks to lock.

* Markers must be at least 30 clocks apart. The commit protocol keeps them much further apart
  (the pending set stays frozen until the marker has left the last unit), and the checker
  asserts it.
* The banks are registers, not a RAM, because all ``N`` entries are read in every clock. Bank 0
  resets to ``1024 + 0j``, which is the set of the reset CD value 0, and the select resets to
  bank 0. Bank 1 is always written before its first use.

Slices
------

Every datapath that repeats per bin, lane or output sample is a slice module with one body for
all its instances, so ``make synth`` maps it once.

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - content
   * - ``kd_cdcomp_bin``
     - ``N``
     - bank select, pre-adds, the three products and the rounded results of one bin of both
       polarizations, and the saturation flag of its exported bins (registers 13 to 15)
   * - ``kd_cdcomp_keep``
     - ``S``
     - rounding and saturation of one kept sample of both polarizations and its flag (the first
       output register)
   * - ``kd_cdcomp_bank``
     - ``N``
     - both coefficient banks of one bin
   * - ``kd_cdcomp_coef_lookup``
     - 32
     - the quarter-wave lookup of one generator lane, with the lookup register

The phase accumulators of the 32 lanes stay in ``kd_cdcomp_coef``. Each lane multiplies the
registered CD by two constants of its own, which synthesis folds into shift-add multipliers. A
slice would have to take them as ports and become a full 16 x 40 multiplier per constant, or
hold 32 different bodies. The lanes also share the CD and bias registers, and a slice boundary
would cut the multiply and the three-operand phase add away from them. ``kd_cdcomp_scan`` is
control and holds no repeated datapath.

The transforms are built from slices too. The butterflies (``kd_cdcomp_bfly4`` and
``kd_cdcomp_bfly2``) take only the direction as a parameter. A twiddle of a whole number of
quarter turns is ``kd_cdcomp_twiddle_rotate``, a swap and sign change in its two registers. Every
other twiddle is cut at its product register into two slices:

* ``kd_cdcomp_twiddle_product`` multiplies the sample by the cosine and sine of the first-octant
  angle (1 to 32 in 1/256 turn) whose table entries have the same magnitudes as those of the
  twiddle,
* ``kd_cdcomp_twiddle_sum`` adds the four products in the order and with the signs of the
  twiddle's own angle, rounds and registers the result.

The table is rounded half away from zero, so the cosine and sine of every angle are the two
magnitudes of its first-octant angle, possibly swapped, with signs. ``kd_cdcomp_fft`` checks this
at elaboration for every twiddle. The products are exact and the sum keeps every bit up to the top
of the result, so the result is bit for bit that of a multiply by the twiddle itself.

At ``P = 128`` the four transforms hold 32 product bodies, 8 sum bodies, 3 rotation bodies and 2
radix-4 bodies, against 253 twiddle bodies with one module per angle. With the two transforms, the
other slices, the generator, the scan and the top, the unit has 54 unique modules.

Some of the modules were run alone through the synthesis and timing script of ``make synth``
(``syn/synth.sh 128 DIR MODULE``) at ``P = 128``, before placement at the slow corner. The
script prints no summary for a module without submodules or without cells of its own, so the
figures are read from its ``stat.txt`` and ``timing.txt``. A module run alone gives its own ports
the unit budget of 30 %, so its slack is 521 ps better than that of the same module inside the
unit, where its ports get half the period. Its submodules get the half period as usual. The unit
as a whole has not been synthesized since the slices were split off. The rows below the first
two are from the tree with the bank select in the scan and the bin slice, and the last row is from
the tree with the twiddle slices.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - worst register path slack
     - through paths
   * - ``kd_cdcomp_bin``, before the bank select moved in
     - 7,817
     - +981 ps (from the FFT bin input)
     -
   * - ``kd_cdcomp_coef_lookup``
     - 779
     - +1,164 ps
     -
   * - ``kd_cdcomp_bin``
     - 7,853
     - +969 ps (from the FFT bin input)
     - none
   * - ``kd_cdcomp_bank``
     - 178
     - +1,528 ps
     - none
   * - ``kd_cdcomp_scan``
     - 1,730
     - +1,159 ps
     - none
   * - ``kd_cdcomp_coef`` with its 256 banks and 32 lookups
     - 129,630
     - +617 ps (a lookup slice)
     - -136 ps, a wire from a lookup slice to its bank slices with one buffer and no logic
   * - ``kd_cdcomp_fft``, forward, with its 40 unique modules
     - 1,549,182
     - +395 ps (a product slice, from its data input), +462 ps in ``kd_cdcomp_bfly4``, +833 ps
       in the sum slices
     - -95 ps, a wire from a rotation slice to a butterfly with no cell

The forward transform (``make synth UNITS=kd_cdcomp_fft``) ran in 174 s and in 200 s in two runs,
about 76 s of it in Yosys at 0.6 GB and the rest in timing at a peak of 2.1 GB. Its 40 unique
modules hold 55,932 cells together. A product slice has 800 to
2,000 cells (the 45 degree one, whose two magnitudes are equal, is the smallest), a sum slice
about 575, a radix-4 butterfly 2,080 and a rotation slice 68 to 102.

The saturation flags of the output samples are reduced in the register after the keep slices
(``OUT_STAGES`` is at least 5 at every ``P``). The flags of the bins are registers in the bin
slices at register 15, and their reduction drives ``cdcomp_ctrl_sat`` without a further
register, so the event stays in the clock of its bins. This is an OR of ``N`` flags, an AND and
an OR between the slice registers and the unit port.

Saturation event
----------------

``cdcomp_ctrl_sat`` is high in a cycle when the output word leaving in that cycle had a
saturated sample or the bins leaving in that cycle had a saturated bin, counting only words
whose clean bit is set. Unclean words can carry unknown history after reset, and gating them
keeps the event known. For in-range inputs neither output saturates.

The output limit of 511 lies 8 standard deviations above the AGC target's RMS of 64 per
component. That holds through the CD scan, where a hypothesis far from the link's CD leaves an
output close to Gaussian. A Gaussian component passes 8 standard deviations with a probability of
1.3e-15, so the 562,560 output components of one scan at ``P = 128`` saturate with a probability
below 1e-9. The exported bins are sums over a whole block and close to Gaussian at every
hypothesis, with their limit 24 dB above their RMS. Over the scan of the top-level test sat_scan
(-1,600 ps/nm on the link, 30 LSB RMS per lane) the output RMS was 60.4 per component and the
largest component 287, 4.75 times the RMS. With the +2,048 ps/nm set held for 16,384 clocks
(``+hold=16384``) they were 63.9 and 339 (5.30 times the RMS) over 10.5 million components.

The saturation flags are therefore data and have no reset. So are bank 1, which is read only
after a fill has written it because the bank select resets to bank 0, and the generator's CD
copy, bias and phase registers, which are loaded in the clock after a start and only then
advanced while the reset fill flag is set.

Checker
-------

``kd_cdcomp_checker`` is bound into every ``kd_cdcomp`` and asserts:

* the output and bins sidebands equal the input sideband 30 and 15 clocks earlier, with the
  clean rule applied, and the output is idle until the pipeline has refilled after reset,
* sideband and control outputs are never unknown after reset,
* the bank flips exactly 12 clocks after a decision that no later decision cancelled, the read
  select changes exactly in the flip clocks, and the generator never writes the bank that is
  being read,
* the bank flips on the marker block whenever the scan is idle and no other decision was taken
  in the 11 clocks before the marker,
* ``cdcomp_ctrl_scan_done`` is a single-cycle pulse in the last busy cycle, and the scan result
  changes only while the scan is busy,
* commit markers are at least 30 clocks apart.

Verification
------------

The unit testbench compares the design with a double-precision overlap-save reference written in
C (``dv/unit/kd_cdcomp``). The reference takes exactly the words that were driven, forms the
same blocks, applies ``exp(-j K D f_k^2)`` with the exact constant and keeps the same window. Test
signals are band-limited Gaussian noise (flat to 0.45 of the sample rate, RMS 64 LSB per
component), dispersed by a circular channel with ``exp(+j K D f^2)`` and quantized to 10 bits.

The bounds are:

* output against the reference, error power at least 40 dB below the signal per case and 34 dB
  per word, largest error 3 LSB,
* exported bins against the reference scaled as above, 40 dB per case, largest error 4 half-LSBs,
* in the overload case the largest errors may reach 6 LSB and 8 half-LSBs, because its impulses
  are 37 times the in-range RMS and the twiddle and coefficient errors scale with the signal,
* compensated output against the undispersed field, 30 dB (this includes the overlap-save
  truncation, which the double reference shows on its own in the last column below),
* across a CD change, every word must match its own set and stay at least 25 dB away from the
  other one,
* no saturation event on an in-range word, and an event on every word whose reference leaves
  the output or bin range.

Further cases are invalid words (clean bits and a marker on an invalid word), the register
extremes +32767 and -32768 ps/nm (many phase wraps, against the reference only), an overload case
(sparse impulses of amplitude 2400, dispersed, which must saturate), and a reset in mid-traffic
with valid words from the first clock after it. The sidebands are checked in every cycle, and so
is ``cdcomp_timing_bins_new``, which must be high exactly 15 clocks after every decision that no
decision in the next 11 clocks cancelled and low otherwise. The decisions come from the
testbench's own commits and from the scan plan of the C reference.

Three scan cases follow. The testbench drives a synthetic metric that the C reference derives from
the set that the note places at the bin multiply in each cycle: a parabolic peak 400 ps/nm wide
with noise, and a large value on every window that mixes two sets, so that a misaligned score
changes the result. The reference runs the scan as given above and supplies the CD of every
block, the expected ``cdcomp_ctrl_cd_in_use`` in every cycle, the busy and done cycles and the
result. Every output word is then checked against the overlap-save reference at the CD that the
plan gives for its block.

* Scan enabled. A commit with CD_SCAN_ENABLE set takes the old result, the scan starts from a
  register of the wrong sign, a commit of a new register value arrives during the scan and must
  wait, and the final set is the result. Words after the scan are also checked against the
  undispersed field.
* Scan forced. With CD_SCAN_ENABLE clear and ``scan_forced`` set, every seventh metric is marked
  invalid. The final set is the result, and when ``scan_forced`` falls 20 clocks after the scan
  the committed register value comes back through a source change, without a commit.
* Late scan start. A commit with CD_SCAN_ENABLE set is followed 11 clocks later by
  ``scan_start``, which cancels the commit's flip in the clock before it. The marker word and the
  ten words after it must match the set that was in use before the commit and stay at least
  25 dB away from the cancelled one, and the scan then runs as in the enabled case.

Run at ``P = 16`` (``CD_LARGE`` = 8000 ps/nm, which spreads about 3.4 samples against an overlap
of 12), errors in dB against the signal:

.. list-table::
   :header-rows: 1

   * - case
     - words
     - output dB
     - max LSB
     - bins dB
     - ideal dB
     - double vs ideal dB
   * - CD 0
     - 239
     - -61.2
     - 1.00
     - -51.1
     - -46.7
     - -46.9
   * - CD +1600
     - 240
     - -44.2
     - 1.32
     - -50.0
     - -41.9
     - -45.8
   * - CD -1600
     - 240
     - -44.1
     - 1.38
     - -50.0
     - -41.8
     - -45.6
   * - CD +8000
     - 240
     - -44.4
     - 1.23
     - -50.9
     - -36.6
     - -37.3
   * - CD -8000
     - 240
     - -44.3
     - 1.29
     - -50.9
     - -36.5
     - -37.3
   * - CD +32767
     - 60
     - -44.3
     - 1.19
     - -51.2
     -
     -
   * - CD -32768
     - 60
     - -44.4
     - 1.09
     - -51.1
     -
     -
   * - overload
     - 30
     - -50.4
     - 1.69
     - -54.1
     -
     -

At ``P = 16`` the CD of 1600 ps/nm spreads less than one sample, so the larger value is what
exercises the overlap.

Run at ``P = 128``, where 1600 ps/nm spreads over about 44 samples of the 96-sample overlap and
``CD_LARGE`` is 2400 ps/nm:

.. list-table::
   :header-rows: 1

   * - case
     - words
     - output dB
     - max LSB
     - bins dB
     - ideal dB
     - double vs ideal dB
   * - CD 0
     - 119
     - -47.9
     - 1.00
     - -46.2
     - -44.4
     - -46.9
   * - CD +1600
     - 120
     - -43.5
     - 1.64
     - -47.4
     - -41.2
     - -45.2
   * - CD -1600
     - 120
     - -43.5
     - 1.57
     - -47.4
     - -41.2
     - -45.1
   * - CD +2400
     - 120
     - -43.5
     - 1.55
     - -47.4
     - -39.9
     - -42.3
   * - CD -2400
     - 120
     - -43.4
     - 1.64
     - -47.4
     - -39.8
     - -42.4
   * - CD +32767
     - 60
     - -43.2
     - 1.62
     - -47.4
     -
     -
   * - CD -32768
     - 60
     - -43.1
     - 1.62
     - -47.5
     -
     -
   * - overload
     - 30
     - -46.3
     - 1.67
     - -49.9
     -
     -

At ``P = 16`` the enabled scan returns 1616 ps/nm for a peak at 1611 and the forced scan
-1600 ps/nm for a peak at -1605, both equal to the reference, and both are done 878 clocks after
``scan_start``. In the late scan start case the eleven words from the marker on match the old
set to -42.5 dB or better and leave -6.3 dB or more against the cancelled set, and the scan
returns 1624 ps/nm for a peak at 1597, equal to the reference. The cases without the scan also pass at ``P = 32`` and ``P = 64``. The scan
cases have been run at ``P = 16`` only. The Verilator build takes about 20 s at
``P = 16`` and 4 to 6 minutes at ``P = 128`` on four jobs, and the runs take 0.2 s and 3 s. Across both CD changes the marker word and every later word match the new
set to better than -42 dB, every earlier word matches the old set as well, and the other set
leaves an error of -16 dB or more on every word, at ``P = 16`` and at ``P = 128``.

The transforms at ``P = 16`` use only 4 of the 32 first-octant angles, so the twiddle slices
have a testbench of their own (``dv/unit/kd_cdcomp_twiddle``, ``make test`` entry
``kd_cdcomp_twiddle:default``). It builds the slices for each of the 256 table indices in both
directions the way ``kd_cdcomp_fft`` builds them and compares every output with the exact product
by the table entries of that index, rounded as given above, or with the exact rotation. It drives
20,000 words, random ones and the range corners (most positive, most negative and -1), which
gives 10,239,488 compared outputs with no error at ``P = 16`` (``DATA_W`` 16). A one-off build of
the same testbench with the ``P = 64`` widths (``DATA_W`` 17, as at ``P = 128``) also gave no
error.

Known limits
------------

* The scan result at ``P = 16`` is not meaningful (see the blind CD scan).
* The scan scores a hypothesis on a single dwell of 16 blocks. A stretch of invalid words during
  the scan scores zero and can move the result, so the sequencer should start the scan on clean
  traffic.
* A second commit marker within 30 clocks of the previous one would overwrite the set that is
  about to become active. The commit protocol excludes it and the checker flags it.
* Overlap-save with ``N = 2P`` truncates the chirp response of a sharply band-limited signal,
  which limits the match to the undispersed field (about -37 dB at 8000 ps/nm and ``P = 16``)
  even in double precision. This is a property of the algorithm, not of the fixed point.
