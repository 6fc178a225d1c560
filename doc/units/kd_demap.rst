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
     - scale select, distance metrics per slot
   * - 3
     - metric magnitude times scale
   * - 4
     - rounding and saturation to 31
   * - 5
     - erasure, TDATA, TUSER, TVALID and the commit flag

``frame_demap_swap``, ``frame_demap_conj``, ``frame_demap_scale`` and ``frame_demap_locked`` are
taken in the cycle when the word is at the unit input and travel with it.

Configuration
-------------

The unit keeps an active copy of MODE.MODE_16QAM, MODE.LLR_SCALE_AUTO and LLR.SCALE. It loads
the copy from the pending set in the cycle when ``cpr_demap_sb.commit`` is high at its input, and
the copy is first used in stage 2. The marker word is therefore the first word demapped under the
new values. The reset values are QPSK, register scale, and LLR.SCALE = 0x0100.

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

Widths are sized to the range. The magnitude of a metric is at most 8192 (14 bits), the product
with the scale fits 30 bits, and nothing but the final clip to 31 can saturate. That clip is
normal operation and is not a saturation event, so ``demap_ctrl_sat`` is tied low.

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
