kd_cpr carrier phase recovery
=============================

kd_cpr removes the residual carrier phase that kd_foe leaves. It estimates one phase per
16-symbol block and polarization with a two-stage blind phase search (BPS), unwraps the
four-fold ambiguity of the search across blocks and words, and rotates every symbol by the
unwrapped phase of its block. The unit is 26 clocks deep, which is its whole budget. Estimates of
the blocks whose window lies inside the current and previous word go to kd_adapt 15 clocks after
the word enters.

Phases are counted in steps of 2*pi/1024 (``kd_phase_t``, ten bits). A symbol ``z`` is corrected
to ``z * exp(-j*2*pi*u/1024)``, where ``u`` is the unwrapped phase of its block.

Batches and windows
-------------------

We number the symbols of a polarization globally, so lane ``l`` of word ``n`` is symbol
``n*P + l``, and block ``g`` holds symbols ``16g`` to ``16g+15``. The window of block ``g`` is the
33 symbols ``16g-8`` to ``16g+24``, which is 8 symbols before the block, the block itself and 9
symbols after it.

The window of the last block of a word reaches 9 symbols into the next word. We therefore
search, in the clock when word ``n`` enters, the batch of P/16 blocks whose windows are complete
with word ``n``:

* batch position 0 is the last block of word ``n-1``,
* batch position ``i`` (1 to P/16-1) is block ``i-1`` of word ``n``.

Relative to lane 0 of word ``n``, the window of batch position ``i`` is lanes ``16i-24`` to
``16i+8``. It uses the last 24 symbols before the word (at P = 16 these come from words ``n-1`` and
``n-2``) and the word itself up to lane ``P-8``. At P = 16 there is one block per word, so every
batch is the single block of the previous word and no early estimate exists.

Search arithmetic
-----------------

Every test angle is a constant, so both stages rotate with shift-add constant multipliers (the
canonical signed digits of the constants come from ``rtl/gen/gen_kd_cpr_table.py``).

Constants are ``C(a) = floor(1024*cos(2*pi*a/1024) + 0.5)`` and
``S(a) = floor(1024*sin(2*pi*a/1024) + 0.5)``.

* Coarse angles are ``a = 32c + 16`` for ``c = 0..7``, eight angles from pi/32 to 15pi/32 in
  steps of pi/16.
* Fine offsets are ``a = 4f - 14`` for ``f = 0..7``, eight offsets across one coarse step.

A rotation by minus angle ``a`` of a complex value ``x`` (components ``x.re``, ``x.im``) is

* ``y.re = floor((x.re*C(a) + x.im*S(a) + 512) / 1024)``
* ``y.im = floor((x.im*C(a) - x.re*S(a) + 512) / 1024)``

with 13-bit signed results, which never overflow for 12-bit inputs.

For each window symbol ``z`` (12 bits) the coarse stage forms ``w = rot(z, 32c+16)`` for all
eight ``c``. The fine stage rotates the coarse-rotated symbol again,
``v = rot(rot(z, 32c*+16), 4f-14)``, where ``c*`` is the coarse winner of that block. Both
roundings are kept, so the fine stage does not see exactly the angle ``32c*+4f+2``.

Distance metric
---------------

The metric of a window is the sum of a per-symbol distance ``d = e(re)^2 + e(im)^2`` over its 33
symbols. The per-component error ``e(x)`` of a rotated component ``x`` is

* 16QAM: the nearest level is 768 for ``x >= 512``, 256 for ``0 <= x < 512``, -256 for
  ``-512 <= x < 0`` and -768 below. Then ``e = min(|x - level| >> 2, 127)``.
* QPSK: the level is 512 for ``x >= 0`` and -512 below. Then ``e = min(|x - level| >> 3, 127)``.

The shift drops the error to seven bits, which keeps the squares small and puts both grids on
the same scale. A distance fits 15 bits and a window sum fits 21 bits (at most
33 * 32258 = 1064514), so no sum saturates.

The clamp sits well above 80, which is the error of a 16QAM corner turned by pi/4. A clamp at 63
caps exactly the errors that grow fastest near pi/4, so the metric flattens there and noisy
windows find false minima near pi/4. In a model of the search on 16QAM at an Es/N0 of 13.9 dB
(360,000 blocks, phase constant), a clamp at 63 put one block in 3,300 more than pi/8 off and
slipped the unwrap 9 times. The clamp at 127 put one block in 14,000 that far off, as often as an
unclamped metric, and slipped once.

The grid is the one of the word's active configuration. In the coarse stage each symbol is
measured with the mode of the word it belongs to. In the fine stage the whole window uses the
mode of the word that entered with the batch (word ``n``). The two only differ for windows that
straddle a commit that changes MODE_16QAM.

Winner selection
----------------

Each stage takes the angle of the smallest window metric. On equal metrics the lower index
wins. The raw estimate of a block is ``r = 32c + 4f + 2``, an 8-bit value in ``[2, 254]`` that is
always 2 modulo 4. It is the block phase modulo pi/2.

Unwrap
------

The unit keeps per polarization a 2-bit quadrant state ``Q`` and the raw estimate ``r_last`` of
the last block of the last batch that was not held. Both reset to zero. For batch position ``i``
with raw estimate ``r_i`` and predecessor ``r_(i-1)`` (``r_last`` for position 0) we form
``D = r_i - r_(i-1)`` in the range -252 to 252 and the jump

* ``j_i = -1`` when ``D > 128``,
* ``j_i = +1`` when ``D < -128``,
* ``j_i = 0`` otherwise (a step of exactly pi/4 is not a wrap).

The block quadrant is ``q_i = Q + j_0 + ... + j_i`` modulo 4, and the unwrapped phase is
``u_i = (r_i + 256*q_i) mod 1024``. The prefix sum is a 2-bit Kogge-Stone sum over the batch,
registered every two levels, and only the carry into the next batch closes a loop.

A batch is held when ``ctrl_all_seq.freeze`` is 1 in the clock its raw estimates are complete
(15 clocks after its word entered), or when any word its windows touched is not clean (words
``n`` and ``n-1``, and ``n-2`` at P = 16). A held batch still gets phases from the current state,
but neither ``r_last`` nor ``Q`` take its values. We take this decision once per batch, so
``r_last`` and ``Q`` always come from the same batch.

``Q`` is updated 17 clocks after the batch entered:
``Q <= Q + (held ? 0 : j_0 + ... + j_last) + (frame_cpr_quadrant_valid ? frame_cpr_quadrant : 0)``.

A held batch still forms its phases from its own jumps, q_i = Q + j_0 + ... + j_i with the
stored last estimate as the predecessor, exactly as a batch that is not held. Only the update of
Q and of the stored last estimate is suppressed.

After a reset the first batches have windows that reach into symbols stored before the reset.
Those words count as not clean, so their batches are held and Q stays 0. The data and the
saturation flag of the output words whose phase comes from such a batch are undefined, and they
leave with clean at 0.

Quadrant from kd_frame
----------------------

kd_frame measures the quadrant error of our output against the known training symbols. When the
output of a polarization looks like the reference times ``j^k``, kd_frame drives
``frame_cpr_quadrant = k`` with a one-clock pulse on ``frame_cpr_quadrant_valid``. We add ``k`` to
``Q`` in that clock, which turns the following output by ``(-j)^k``. The value is added, not
loaded, because kd_frame cannot know ``Q`` or the raw estimate of the block it measured. A pulse
in clock ``X`` changes every batch that entered in clock ``X-16`` or later, so the first fully
corrected output word leaves in clock ``X+10``. The pulse must therefore last exactly one clock
per correction.

``frame_cpr_ref_map`` is not used yet. It will carry the swap and conjugation of the pilot
references for pilot slip correction, which is not built yet (see Pilot slip correction).

Output rotation
---------------

Block ``b`` of word ``n`` is rotated by ``u`` of batch position ``b+1`` of batch ``n`` for
``b < P/16-1`` and by ``u`` of position 0 of batch ``n+1`` for the last block.

The coefficient comes from a 64-entry first-quadrant table,
``Ct(k) = C(4k+2)`` and ``St(k) = S(4k+2)``, indexed by ``u[7:2]``, and is turned exactly by
``u[9:8]``:

========  ==========  ==========
u[9:8]    cos         sin
========  ==========  ==========
0         Ct          St
1         -St         Ct
2         -Ct         -St
3         St          -Ct
========  ==========  ==========

With CPR_ENABLE at 0 the coefficient is cos = 1024, sin = 0, so the symbols leave unchanged.

The corrected symbol is

* ``re = floor((z.re*cos + z.im*sin + 512) / 1024)``
* ``im = floor((z.im*cos - z.re*sin + 512) / 1024)``

saturated to [-2048, 2047]. The hardware uses three multiplies, ``k1 = c*(a+b)``,
``k2 = a*(d-c)``, ``k3 = b*(c+d)`` with ``c = cos`` and ``d = -sin``, and forms
``re = k1 - k3`` and ``im = k1 + k2`` before rounding. That is exact, so the result equals the
formula above. A saturation in any symbol of a valid word sets ``cpr_ctrl_sat`` with that word.
It can only happen for inputs near full scale (magnitude above 2047), never for symbols on the
grid with the noise of the operating range.

Pipeline
--------

A word on the input ports in clock ``t`` is in stage ``k`` in clock ``t+k``.

=======  ==================================================================
stage    work
=======  ==================================================================
1        coarse rotations of the word, eight angles
2        distances
3        sums of four
4        octets, and pairs of octets (pair 0 takes the previous word's last octet)
5        window sums, two pairs and one single symbol
6-7      coarse argmin, two levels then one
8        coarse rotation of the window symbols again, select the winner
9        fine rotations, eight offsets
10       distances
11-13    33-term window sums, two levels per stage
14-15    fine argmin, raw estimates and early estimates
16       jumps, hold decision
17       prefix levels one and two
18       prefix level three, quadrant state, unwrapped phases
19-20    block phases of the word (its last block comes one clock later)
21-23    phase delay
24       coefficients, pre-add ``a+b``
25       three multiplies
26       round, saturate, output register
=======  ==================================================================

The symbols wait in two register-file delays behind ``kd_ram_1r1w``: 8 words deep to stage 7
(after a read register) and 16 words deep to stage 23. The fine search keeps the last 24
symbols before the word in registers.

Configuration, sideband and clean
---------------------------------

The active MODE_16QAM and CPR_ENABLE (reset 0 and 1) are loaded from ``ctrl_all_cfg`` when the
input sideband carries the commit marker, and the marked word is the first one processed with the
new values. Each word carries its own copy through the pipeline.

The sideband is delayed by exactly 26 clocks. The output ``clean`` is the AND of the clean bits
of the previous, the own and the next word, because the first window of a word reaches 8 (24 at
P = 16) symbols back and the last one 9 symbols ahead.

With CPR_ENABLE at 0 the search and the unwrap keep running, and Q and the stored last estimate
keep updating on clean batches that are not frozen. Only the word's own rotation is bypassed, and
the CPR_ENABLE copy that travels with that word decides. For the early estimates the copy of the
word that entered 15 clocks earlier decides, which is the word the estimate belongs to.

Early estimates
---------------

``cpr_adapt_phase[pol][b]`` carries the raw estimate ``r`` of block ``b`` of the word that entered
15 clocks earlier, for ``b < P/16-1``. It is the phase modulo pi/2 (the upper two bits are 0) and
not the unwrapped phase, because the unwrap needs three more clocks. A decision-directed slicer
does not need more, since the grids are symmetric under quarter turns. The slot of the last block
is always 0 with its valid bit 0.

``cpr_adapt_phase_valid[b]`` is 1 when ``b < P/16-1`` and the word and the previous word were
clean. With CPR_ENABLE at 0 the phases read 0 while the valid bits keep their meaning.

Pilot slip correction
---------------------

Slip correction at the pilots is not built yet. This section gives the rule it must follow.

A cycle slip leaves ``Q`` a quarter turn off, and the next pilot then decides in the wrong
quadrant. Noise does the same to single pilots, though. In QPSK at a BER of 1e-2 about 2 % of the
pilots land in the wrong quadrant, and a correction on such a pilot would turn the next 64 symbols
by 90 degrees and double the BER. A correction therefore needs two pilots that agree.

For each polarization:

* The quadrant difference ``k`` of a pilot is the quarter turn between its corrected output and its
  known symbol, after the swap and conjugation that ``frame_cpr_ref_map`` gives.
* A difference ``k`` other than 0 is applied only when the next pilot of the same polarization
  shows the same ``k``. When the two differ, nothing is applied, and the second pilot starts a new
  pair.
* The correction adds ``k`` to ``Q`` as the kd_frame pulse does, and it takes effect from the first
  block that starts after the second pilot.
* If the unit holds enough lookahead to measure the second pilot before the blocks after the first
  one are rotated, the correction takes effect from the first block that starts after the first
  pilot instead. Pilots are 64 symbols apart, which is one word at P = 64 and P = 128 but four
  words at P = 16. The depth may not depend on P, so the extra delay is set by P = 16, and the
  whole path (105 clocks today) plus this delay and the pilot comparison must stay within the
  specification's limit of 120 clocks.
* Every applied correction counts as one cycle slip. ``cpr_ctrl_slips`` carries the number of
  corrections applied in that clock, one per polarization at most.

Limits
------

* Pilot slip correction is not built. ``cpr_ctrl_slips`` is therefore always 0 and
  ``frame_cpr_ref_map`` is ignored. Noise alone slips the unwrap now and then near the operating
  point (about once in 360,000 blocks in 16QAM at 13.9 dB), and such a slip stays until a
  reacquisition, so the accuracy and tracking targets need the pilot correction.
* The unwrap follows the phase as long as it moves less than pi/4 between neighbouring blocks.
  A step of more than pi/4 is taken as a step the other way, and one of exactly pi/4 as no wrap.
* At P = 16 no block is complete without the next word, so kd_adapt receives no early estimate.
* A single phase step close to pi/4 can slip, because a window that straddles the step can give
  an estimate beyond its far side. In QPSK at 14 dB Es/N0 a step of 0.7 rad slipped once in the
  testbench, while steps of up to 0.55 rad did not slip over eight seeds.

Verification
------------

The unit testbench (``dv/unit/kd_cpr``) drives QPSK and 16QAM grid symbols with noise and a
different phase on each polarization. It compares every output bit, the sideband, the early
estimates and the saturation flag against a C model written from this note, called over DPI. It
also measures every block against the injected phase. The testbench sets the quadrant once from
the measured output, the way kd_frame does, and from then on checks the absolute phase, so any
slip fails the test. A reset is applied in mid-traffic before every scenario.

* Constant phase in QPSK and 16QAM.
* Phase steps inside a block and on a word boundary, across a quadrant edge.
* Slow ramps through ten (16QAM) and six (QPSK) quarter turns, and a fast ramp (2e-3 rad per
  symbol).
* Invalid and unclean words with a freeze on a ramp, and a loss of signal where the symbols are
  noise while the freeze holds the unwrap.
* 16QAM at 14 dB Es/N0 on a slow ramp, near the operating point, where only slips fail the
  test.
* A commit from QPSK to 16QAM in mid-traffic, the bypass (CPR_ENABLE at 0, output equal to
  input) and an overload that must saturate.
* 16QAM training on corner points. Every 4101 symbols a 256-symbol training sequence of corner
  points (+/-768) with random signs starts, on lanes 5, 10 and 15 in turn, and a corner pilot
  follows every 64 symbols. The phase is constant (0.05, 0.46, 0.8 and 1.3 rad on X, 0.4 rad
  more on Y) at an Es/N0 of 20 dB, and 17 dB for the last one. The phase the unit applies to each
  block is read from its output against its input. In every window made only of training
  symbols, its error against the injected phase modulo pi/2 must stay within half a fine step
  (pi/256) plus five standard deviations of a 33-symbol estimate on corner points. That is
  0.058 rad at 20 dB and 0.077 rad at 17 dB. The quadrant of the applied phase must not change
  over the training and the data after it.
* The same windows, with the same signs and noise, with QPSK points at 16QAM mean power
  (+/-572). The training-window error and the quadrant changes are reported and do not fail the
  test.

A second unwrap instance with eight blocks per batch is driven with random estimates that contain
exact pi/4 steps, random holds and quadrant pulses, and is compared with the unwrap rule above.
That covers the prefix sum and the tie rule at P = 16, where the unit itself has one block.
The bound checker ``kd_cpr_checker`` asserts the sideband depth, the clean rule, the early valid
rule and known outputs.

Phase error against the injected phase, seed 1 (Es/N0 20 dB for 16QAM except in qam_14db, and
14 dB for QPSK):

================  ===============  ===========  ===============  ===========
scenario          rms P=16 (rad)   worst P=16   rms P=128 (rad)  worst P=128
================  ===============  ===========  ===============  ===========
qpsk_const        0.027            0.098        0.026            0.080
qam_const         0.014            0.042        0.015            0.042
qam_steps         0.014            0.044        0.015            0.059
qpsk_steps        0.026            0.107        0.025            0.090
qam_ramp_up       0.015            0.060        0.014            0.052
qpsk_ramp_down    0.027            0.095        0.026            0.093
qam_ramp_fast     0.015            0.057        0.015            0.059
qam_gaps          0.014            0.051        0.014            0.046
qam_los           0.014            0.049        0.014            0.050
qam_14db          0.034            0.593        0.034            0.164
qpsk_to_qam       0.019            0.084        0.026            0.096
================  ===============  ===========  ===============  ===========

No slip occurred, and no saturation outside the overload case. In 16QAM at 14 dB one block in
4000 is off by about 0.6 rad and the next block is back on track. The P = 16 figures of that row
are from seed 1 with the error clamp at 127. The others were measured with the clamp at 63, and
seed 1 at P = 16 repeats them with the clamp at 127. Blocks whose window holds a step, a mode
change or noise words are left out of these figures, though their data is still compared bit
for bit.

Training windows at P = 16, seeds 1 to 3 (84 windows per run):

=============  ===========  =================  ===================  =====================
phase X (rad)  Es/N0 (dB)   corners worst      QPSK at +/-572 rms   QPSK quadrant changes
=============  ===========  =================  ===================  =====================
0.05           20           0.036 rad          0.462 to 0.465 rad   3 to 10
0.46           20           0.038 rad          0.462 to 0.463 rad   7 to 11
0.8            20           0.034 rad          0.464 to 0.470 rad   11 to 16
1.3            17           0.043 rad          0.458 to 0.462 rad   6 to 12
=============  ===========  =================  ===================  =====================

The corner windows stay within their limits with no quadrant change in any run. With QPSK points
at mean power every training window is about 26.6 degrees (0.464 rad) off, and the applied
phase changes quadrant several times per run, so the fault was real for known symbols at QPSK
mean power.

Planned tests
-------------

* Pilot slip correction in QPSK at a BER of about 1e-2, with pilots placed as in the superframe.
  Single pilots pushed into a wrong quadrant must leave the output phase and ``cpr_ctrl_slips``
  unchanged. A quarter-turn slip injected between two pilots must be corrected from the first
  block after the second pilot (after the first pilot if the lookahead is built), counted
  exactly once, and leave no quadrant error after it.
