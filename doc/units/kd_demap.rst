kd_demap soft demapper
======================

kd_demap turns the phase-corrected symbols of kd_cpr into max-log LLRs and forms the
AXI4-Stream beat. It resolves the polarization swap and conjugation that kd_frame found, works
each dimension of a symbol on its own (the mapping is Gray per dimension), scales the result by
the LLR scale and saturates it to six bits. The unit is exactly 5 clocks deep and has no
history, so the clean bit passes through unchanged.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - swap and conjugation mux, frame inputs registered with the word
   * - 2
     - scale select, magnitude, sign and side of the inner edge per component
   * - 3
     - magnitude times scale (two per symbol), scaled inner edge per polarization
   * - 4
     - LLRs formed from the products, rounding and saturation to 31
   * - 5
     - erasure, TDATA, TUSER, TVALID and the commit flag

``frame_demap_swap``, ``frame_demap_conj``, ``frame_demap_scale`` and ``frame_demap_locked`` are
taken in the cycle when the word is at the unit input and travel with it. In kd_top the lock
input comes from kd_lock, which holds kd_frame's lock low until the initial quadrant of kd_cpr
reaches the word (kd_frame note, section Lock at the output).

Configuration
-------------

The unit keeps an active copy of MODE.MODE_16QAM, MODE.LLR_SCALE_AUTO and LLR.SCALE. It loads
the copy from the pending set in the cycle when ``cpr_demap_sb.commit`` is high at its input, and
the copy is first used in stage 2. The marker word is therefore the first word demapped under the
new values. The reset values are QPSK, register scale, and LLR.SCALE = 0x0100. The stage 2 and
3 copies of MODE_16QAM are reset to QPSK as well.

Swap and conjugation
--------------------

Output polarization ``p`` takes CPR polarization ``q = 1 - p`` when the swap is set and
``q = p`` otherwise. Conjugation negates the imaginary part. We carry it in 14 bits (one more
than the symbol word), so -4096 becomes +4096 without overflow.

The scale of output polarization ``p`` is LLR.SCALE, or ``frame_demap_scale[q]`` when
LLR_SCALE_AUTO is set. The frame scale is thus indexed by the CPR polarization on which kd_frame
measured the noise, and it moves with the data through the swap.

Metrics
-------

Let ``y`` be one component of the symbol (I for slots 0 and 2, Q for slots 1 and 3) and
``a = |y|``. Every metric is ``D = (d1^2 - d0^2) / 1024``, where ``d0`` and ``d1`` are the
distances from ``y`` to the nearest grid level whose bit is 0 and 1. On the grids of the
interface (16QAM levels -768, -256, 256, 768 and QPSK levels -512, 512) this is an exact integer
given by the piecewise-linear forms below.

.. list-table::
   :header-rows: 1

   * - Mode
     - Sign slot (c0 from I, c1 from Q)
     - Magnitude slot (c2 from I, c3 from Q)
   * - 16QAM
     - ``y`` when ``a <= 512``, else ``sign(y) * (2a - 512)``
     - ``512 - a``
   * - QPSK
     - ``2y``
     - 0

A positive metric means the bit is more likely 0. With ``sigma^2`` the noise variance per real
dimension in LSB squared, the max-log LLR in nats is ``512 * D / sigma^2``.

Words that were in the pipeline at reset leave with a reset sideband, which is not clean, so
their LLRs are zero. Their TUSER locked bit is undefined.

Scaling and saturation
----------------------

Each slot leaves as

``LLR = sign(D) * min(31, floor((|D| * scale + 8192) / 16384))``

where ``scale`` is the 16-bit unsigned scale in force (1.0 = 256). Rounding is half away from
zero, so the result is symmetric and -32 never appears. An LLR of ``λ`` steps per nat therefore
needs ``scale = λ * 2^23 / sigma^2``.

At scale 1.0 an LLR step is 64 metric units. Points on the grid then give these values:

.. list-table::
   :header-rows: 1

   * - Point
     - Sign slot
     - Magnitude slot
   * - QPSK 512
     - 16
     - 0
   * - 16QAM 256
     - 4
     - 4
   * - 16QAM 768
     - 16
     - -4

Widths are sized to the range, and nothing but the final clip to 31 can saturate. That clip is
normal operation and is not a saturation event, so the unit has no saturation output and the
register map has no demapper saturation counter.

Datapath
--------

The metrics are piecewise linear in ``a``, so the datapath scales ``a`` and not the metric. Stage
3 forms ``m = a * scale`` for I and Q (a 13 x 16 multiply each, in a stage of its own) and, once
per polarization, ``e = 512 * scale``, which every lane shares. Stage 4 forms each slot by a shift
and one add:

.. list-table::
   :header-rows: 1

   * - Mode and side
     - Sign slot
     - Magnitude slot
   * - QPSK
     - ``2m``
     - 0
   * - 16QAM, ``a <= 512``
     - ``m``
     - ``e - m``
   * - 16QAM, ``a > 512``
     - ``2m - e``
     - ``m - e``

These are exactly ``|D| * scale``, so the LLRs are the same as those of the formula above. The
rounding constant 8192 is folded into the per-polarization offsets ``8192 - e`` and
``8192 + e + 1`` (the +1 turns ``~m`` into ``-m``). The add is 30 bits wide, and its largest
value, ``2 * 4096 * 65535 + 8192``, needs all 30. The sign of the LLR is the sign of ``y`` in
the sign slots and ``a > 512`` in the magnitude slots.

We checked this datapath against the former one, which multiplied each of the four metrics by
the scale, in a standalone simulation outside the suite at P = 16. Both designs took the same
1,234,944 words, which drive every input value from -4096 to 4095 on I and Q of both
polarizations, in both modes, at 1,206 frame scales (among them every 61st value from 0 and the
lowest and highest 64), with random swap and conjugation. Every output bit matched.

``make synth UNITS=kd_demap_symbol`` (P = 128) gives 3,298 cells for the symbol slice, against
3,920 for the former slice with four multiplies, and a worst slack of +681 ps before placement at
the slow corner. The script reports a module without submodules as not parsed, so these
figures are read from its cell and timing reports. The slice holds 86 flops, where it held 144,
and stage 2 holds 30 flops per symbol, where it held 60. ``make synth UNITS=kd_demap`` then gave
951,563 cells for the unit at P = 128, a worst register path slack of +202 ps inside
``kd_demap_symbol`` (from the scale input, where the slice port has half the period) and no
path from a module input straight to an output.

Output beat
-----------

``demap_out_tvalid`` is the valid bit of the word and ``demap_ctrl_commit_done`` its commit bit.
A word that is not clean leaves with every LLR zero (an erasure) and with its own TVALID.

TUSER is built from the sideband position of lane 0. For lane ``j`` let
``s = (pos + j) mod 16384``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Flag
     - Set when
   * - ``[P-1:0]``
     - sf_start of lane ``j``
     - ``pos_valid`` and ``s = 0``
   * - ``[2P-1:P]``
     - known symbol of lane ``j``
     - ``pos_valid`` and (``s < 256`` or ``s mod 64 = 0``)
   * - ``[2P]``
     - locked
     - ``frame_demap_locked`` sampled with the word
   * - ``[2P+1]``
     - tag
     - the word's tag

Without a valid position both flag fields are zero. The flags do not depend on the clean bit.

Verification
------------

The unit testbench (``dv/unit/kd_demap``) drives 4,000 words at P = 16 and checks every output
bit against a reference that finds ``d0`` and ``d1`` by searching the grid levels, so it does not
share the piecewise forms above. The words cover a sweep of every 12-bit input value, random
values near the grid and at the rails, both modes, register scales of 1.0, random values and
0xFFFF, the frame scale with random swap and conjugation, invalid and unclean words, positions at
the superframe wrap and the end of training, commits with pending fields that change between
markers, and a reset of three clocks in mid-traffic. The bound checker
(``dv/bind/kd_demap_checker.sv``) holds the sideband depth, erasures, the absence of -32, at most
one start flag per beat and known control outputs.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - P = 16
     - pass, 512,000 LLRs compared, run 0.1 s
   * - P = 128
     - pass, 4,096,000 LLRs compared, build 9 s, run under 1 s
