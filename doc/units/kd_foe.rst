kd_foe frequency offset NCO
===========================

kd_foe removes the carrier frequency offset with a 24-bit NCO that advances one increment per
symbol. Lane ``k`` of a word is turned back by ``phi0 + k * inc``, and ``phi0`` moves by
``P * inc`` from one word to the next. The unit is exactly 6 clocks deep.

In this build the increment comes from the FOE register alone. The coarse estimate from kd_frame
(``frame_foe_coarse_inc``, ``frame_foe_coarse_valid``), the fine differential-phase loop and the
FOE_LOOP gains are not built yet, so those ports and ``ctrl_all_seq`` are accepted and not used.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input register, the NCO holds ``phi0`` of this word
   * - 2
     - lane offsets ``k * inc``, pre-add ``re + im``
   * - 3
     - lane phase and table index
   * - 4
     - table lookup
   * - 5
     - three multiplies, alone in their stage (13-bit operands)
   * - 6
     - quarter turn, rounding and saturation

NCO
---

The unit keeps an active copy of FOE.INC (reset 0), loaded from the pending set in the cycle when
``mimo_foe_sb.commit`` is high at its input. The copy and ``phi0`` both belong to the word in
stage 1, so the marker word is the first one turned with the new increment.

``phi0`` resets to 0. It advances on every clock, whether the word is valid or not, because the
carrier keeps turning while the data is invalid:

``phi0(n+1) = (phi0(n) + P * inc(n)) mod 2^24``

where ``inc(n)`` is the increment of word ``n``. ``foe_adapt_phase`` is ``phi0`` of the word
leaving the unit, and ``foe_adapt_inc`` and ``foe_ctrl_inc`` are its increment, all three
aligned with ``foe_cpr_data``.

Derotation
----------

For lane ``k`` with ``phi = (phi0 + k * inc) mod 2^24`` we round the phase to 10 bits,

``i10 = floor(((phi + 8192) mod 2^24) / 16384)``

and split it into a quadrant ``q`` (bits 9:8) and a table entry ``e`` (bits 7:0). The generated
table (``rtl/gen/gen_kd_foe_table.py``) holds, for ``e = 0..255``,

``C(e) = floor(2048 * cos(pi * e / 512) + 0.5)`` and
``S(e) = floor(2048 * sin(pi * e / 512) + 0.5)``

stored as ``C``, ``C + S`` and ``C - S``. ``C(0) = 2048`` fits because the table entries are
unsigned.

For a symbol ``a + jb`` (12 bits each) the exact products are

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

Each turned part ``x`` leaves as ``floor((x + 1024) / 2048)``, saturated to [-2048, 2047].
Rounding happens once, after the quarter turn, so it is the same in every quadrant. With
``inc = 0`` and ``phi0 = 0`` the entry is 0 and the output equals the input bit for bit.

The phase is resolved to 2*pi/1024. On a 16QAM corner point (1,086 LSB) the worst-case error is
3.3 LSB from the phase step, 0.4 LSB from the table and 0.7 LSB each from input and output
rounding.

Saturation
----------

Only the final clip can saturate. It needs a symbol outside the circle of radius 2047, which the
decision grid (corners at 1,086) never reaches. ``foe_ctrl_sat`` is high for a valid word in
which any component of either polarization was clipped, and it is low for invalid words.

Verification
------------

The unit testbench (``dv/unit/kd_foe``) checks every output bit against a model of the
arithmetic above, written in SystemVerilog real and integer arithmetic with its own copy of the
table formula. It runs 3,600 words at P = 16 in four parts:

* random full-range symbols with ``inc = 0``, which must pass bit for bit,
* 16QAM points turned by a known ramp of 0.1 rad per symbol, then of -0.32 rad per symbol (the
  2.5 GHz offset at full rate), with 10 % invalid words in the stream, where the output must sit
  on one fixed rotation of the grid within 5.2 LSB,
* symbols at the rails turned by 45 degrees per symbol, which must raise ``foe_ctrl_sat``,
* a reset of three clocks in mid-traffic, after which ``phi0`` and the increment restart at 0.

The sideband, ``phi0`` and the increment are checked on every word. The bound checker
(``dv/bind/kd_foe_checker.sv``) holds the sideband depth, the NCO step between successive
words, increment changes only on a commit word, saturation only on valid words and known control
outputs.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - P = 16
     - pass, worst ramp error 4.58 LSB, 179 saturated words, run 0.03 s
   * - P = 128
     - pass, worst ramp error 4.54 LSB, 176 saturated words, build 11 s, run under 1 s

For the first 6 clocks after reset the sideband is the reset value, and the data,
``foe_adapt_phase`` and the increment outputs are undefined.
