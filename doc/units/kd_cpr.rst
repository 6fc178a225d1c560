kd_cpr carrier phase recovery
=============================

kd_cpr removes the residual carrier phase that kd_foe leaves. It estimates one phase per
16-symbol block and polarization with a two-stage blind phase search (BPS), unwraps the
four-fold ambiguity of the search across blocks and words, and rotates every symbol by the
unwrapped phase of its block. The unit is 26 clocks deep, which is its whole budget. The raw
estimates of every block of a word go to kd_adapt 16 clocks after the word enters. At every pilot
the unit compares the corrected pilot with the known symbol, and two pilots in a row that show
the same quarter turn correct the quadrant state.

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
batch is the single block of the previous word.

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

with results in the 13-bit symbol word. They cannot overflow, because a symbol inside the kd_mimo
clamp has a magnitude of at most 4,073, and the kd_foe rotation and both search rotations keep it
below 4,083. A symbol outside the clamp, which only a unit testbench can drive, may give a result
outside the word, and that result wraps to 13 bits (two's complement). Only the output rotation
saturates.

For each window symbol ``z`` (13 bits) the coarse stage forms ``w = rot(z, 32c+16)`` for all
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
The pilot corrections are kept apart from ``Q`` and added to ``q_i`` two clocks later (see Pilot
slip correction).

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
loaded, because kd_frame cannot know ``Q``, ``Qp`` or the raw estimate of the block it measured. A pulse
in clock ``X`` changes every batch that entered in clock ``X-16`` or later, so the first fully
corrected output word leaves in clock ``X+10``. At P = 16 a word has one block, which takes its
phase from the next batch, so the word that entered in clock ``X-17`` is the first and leaves in
clock ``X+9``. The pulse must therefore last exactly one clock per correction. The first pulse after a reset or a reacquire also arms the pilot slip correction.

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

saturated to [-4096, 4095]. The hardware uses three multiplies, ``k1 = c*(a+b)``,
``k2 = a*(d-c)``, ``k3 = b*(c+d)`` with ``c = cos`` and ``d = -sin``, and forms
``re = k1 - k3`` and ``im = k1 + k2`` before rounding. That is exact, so the result equals the
formula above. A saturation in any symbol of a valid word sets ``cpr_ctrl_sat`` one clock after
that word leaves.
It needs an input of magnitude above about 4,090, which the kd_mimo clamp never lets through.

Pipeline
--------

A word on the input ports in clock ``t`` is in stage ``k`` in clock ``t+k``.

=======  ==================================================================
stage    work
=======  ==================================================================
1        word registered in the coarse lane slices
2        coarse rotations of the word, eight angles
3        distances
4        sums of four
5        octets, and pairs of octets (pair 0 takes the previous word's last octet)
6        window sums, two pairs and one single symbol
7        coarse argmin, two levels
8        last coarse argmin level, coarse rotation of the window symbols again, select the winner
9        fine rotations, eight offsets
10       distances
11-13    33-term window sums, two levels per stage
14       fine argmin, two levels
15       last fine argmin level, raw estimates
16       jumps, hold decision, early estimates, pilot coefficients
17       prefix levels one and two, pilot rotations
18       prefix level three, quadrant state, unwrapped phases, pilot references
19       pilots and unwrapped phases registered again
20       pilot agreement and corrected phases
21       block phases of the batch
22       block phases of the word (its last block comes one clock later)
23       phase delay
24       coefficients, pre-add ``a+b``
25       three multiplies
26       round, saturate, output register
27       saturation flag
=======  ==================================================================

The pilot agreement takes more than half a clock at P = 128, so it starts from the registers of
stage 19 inside ``kd_cpr_slip`` and ends in its own registers. Every path from a module port
then starts or ends at a register. The two stages came out of the phase delay, so the depth
stays at 26. The saturation flag is the OR of every lane's flag, and it is registered once
more at stage 27 for the same reason.

Each search rotation starts from a register in its own module, because a rotation takes more
than the half period that synthesis budgets for a module input. The coarse lane slice
therefore registers its symbol at stage 1, which would put the coarse winners one stage late.
We take that stage back at the end of the coarse search. The last argmin level is a single
compare, so ``kd_cpr_argmin`` lets its index leave without a register, and the coarse winner
drives the fine select in the same clock as the coarse rotations of the window symbols (stage
8). The fine rotations sit behind the select register in the same slice. The coarse winners, the
raw estimates and every output therefore keep their clocks. A bench kept outside the repository
ran the search before and after this change side by side on the same random symbols, angles and
mode changes for 40,000 clocks at P = 32 and at P = 64, and every coarse winner and raw estimate
was equal.

Single-module synthesis at P = 128 (``make synth UNITS=kd_cpr_slip`` and
``UNITS=kd_cpr_rotate``) gives the worst register path slack below. The in-unit column comes
from a wrapper that was kept outside the repository and places the unwrap, the slip check and
the rotation as ``kd_cpr`` does, so their ports get the budget of a cut between modules.

==================  =========  =========  ======================================================
module              alone      in unit    port to port in unit
==================  =========  =========  ======================================================
kd_cpr_slip         +1,199 ps  +1,174 ps  -106 ps (raw estimates to the pilot slices, no cell)
kd_cpr_slip_pilot   +617 ps    +573 ps    none
kd_cpr_rotate       +980 ps    +631 ps    -95 ps (symbols to the lanes, no cell)
kd_cpr_rotate_lane  +371 ps    +371 ps    none
==================  =========  =========  ======================================================

The agreement chain now runs from a register to a register inside ``kd_cpr_slip``, so its
slack is at least the module's +1,174 ps. The saturation OR reads +980 ps from the lane flags to
its register. The two port-to-port paths are wires that fan out to the slices.

The search was timed in two runs at P = 128, ``make synth UNITS=kd_cpr_coarse`` and ``make synth
UNITS=kd_cpr_fine``. Inside them every slice, window and argmin port is a cut between modules,
as it is inside ``kd_cpr``, so these figures stand for the unit. The table gives the worst path
of each kind at the slow corner and the cells of each module without its submodules.

=======================  ================  =============  ==============  ==============
module                   cells             register to    input to        register to
                                           register       register        output
=======================  ================  =============  ==============  ==============
kd_cpr_search_symbol     9,913             +1,099 ps      +1,215 ps       +1,174 ps
kd_cpr_coarse_window     83,690            +1,949 ps      +600 ps         +1,174 ps
kd_cpr_argmin            899               none           +403 ps         +693 ps
kd_cpr_fine_select       9,063 to 26,654   +1,086 ps      +920 ps         +1,174 ps
kd_cpr_coarse_rotations  5,250             in its parent  in its parent   in its parent
kd_cpr_fine_window       18,901            +1,983 ps      +723 ps         +1,174 ps
kd_cpr_fine_block        29                +2,485 ps      +1,208 ps       +1,174 ps
=======================  ================  =============  ==============  ==============

The coarse search of one polarization is 1,359,746 cells and the fine search 3,293,406. The runs
took 115 s and 203 s and peaked at 1,053 MB and 2,259 MB. ``kd_cpr_argmin`` is in both runs, and
the table gives the worse of the two. Its input-to-register path is the first two levels, and
its register-to-output path is the last level on its way to the fine select. The
input-to-register path of ``kd_cpr_fine_select`` is that coarse winner on its way to the select
register, in the one-window body. The port-to-port paths left are wires on which the timing run
places one buffer for a large fanout, at a slack of -129 ps. Before the slice input register,
``kd_cpr_fine_block`` alone read a slack of -5 ps on the fine rotation from its symbol input.

The symbols wait in two register-file delays behind ``kd_ram_1r1w``: 8 words deep to stage 7
(after a read register) and 16 words deep to stage 23. The fine search keeps the last 24
symbols before the word in registers, and each of its selection slices registers its own copy
of its symbol at stage 7. The pilot symbols are picked at stage 1 and wait in registers.

Structure
---------

Every datapath that repeats per symbol or per block is a slice module, placed in a generate
loop, and every sum across lanes or window symbols is a module of its own. kd_cpr instantiates
one coarse search, one fine search, one unwrap, one slip check and one output rotation per
polarization.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances per polarization
     - Work
   * - ``kd_cpr_coarse``
     - 1
     - coarse search of the word
   * - ``kd_cpr_search_symbol``
     - P
     - one symbol of the word, its eight coarse rotations and their distances (stages 1 to 3)
   * - ``kd_cpr_coarse_window``
     - 1
     - sums of four, octets, pairs and window metrics across the lanes (stages 4 to 6)
   * - ``kd_cpr_argmin``
     - 2 P/16
     - smallest of eight metrics, in both searches, with the last level unregistered (stages 7
       and 8, 14 and 15)
   * - ``kd_cpr_fine``
     - 1
     - fine search of the batch
   * - ``kd_cpr_fine_select``
     - P + 17
     - one symbol of the extended word, its eight coarse rotations, its selection at the
       coarse winner of every block whose window holds it, and the fine rotations and distances
       of every selection (stages 7 to 10)
   * - ``kd_cpr_coarse_rotations``
     - P + 17
     - eight coarse rotations of one symbol, without a register
   * - ``kd_cpr_fine_block``
     - P/16
     - coarse angle delay, fine window and argmin of one block (stages 8 to 15)
   * - ``kd_cpr_fine_window``
     - 1 per block
     - 33-term window metrics of one block (stages 11 to 13)
   * - ``kd_cpr_unwrap``
     - 1
     - quadrant prefix sum over the blocks of a batch
   * - ``kd_cpr_slip``
     - 1
     - agreement of the pilots of a batch and the corrected block phases (stages 19 and 20)
   * - ``kd_cpr_slip_pilot``
     - max(1, P/64) + 1
     - coefficient, turn and quarter turn against the reference of one pilot (stages 16 to 18)
   * - ``kd_cpr_rotate``
     - 1
     - block phases and coefficients of the word, and the saturation flag (stages 21 to 24
       and 27)
   * - ``kd_cpr_rotate_lane``
     - P
     - pre-add, three multiplies, rounding and saturation of one lane (stages 24 to 26)

The fine search selects per symbol, not per block. Symbol ``e`` of the extended word (lanes -24
to P-8, so ``e = 0 .. P+16``) lies in the window of block ``b`` at position ``e - 16b`` for every
``b`` with ``0 <= e - 16b <= 32``. That is one block near the ends of the extended word, two for
most symbols and three for ``e = 16k`` with ``2 <= k <= P/16-1``. Its ``kd_cpr_fine_select``
registers it, rotates it once and registers one selection per such block, so the fine search
holds 33 P/16 selections per polarization, one per window position of every block. The slice
then rotates each selection by the eight fine offsets and hands their distances to the block.
It takes the number of its windows as a parameter, which gives it up to three bodies (three at
P = 128, one at P = 16).

The slice takes its symbol at stage 6 and registers it itself, because the rotations and the
select need more than the half period that synthesis budgets for a module input (about 1,400 ps
of the 2,604 ps period). kd_cpr therefore hands the fine search the word straight from the read
of the first delay and the 24 symbols before it one clock early. The slices' copy of the
extended word replaces the 24-symbol history register of kd_cpr, so at P = 128 it adds 121
symbols (3,146 flops) per polarization beside the stage 7 word that kd_cpr keeps for the second
delay. For the same reason every ``kd_cpr_search_symbol`` and every ``kd_cpr_fine_select``
registers its own copy of MODE_16QAM one stage before its distances, because the mode fans out
to every distance. That adds one flop per slice (273 per polarization at P = 128).
``kd_cpr_fine`` itself is wiring only.

The split into slices and these copies changed no stage and no value, so the outputs are bit for
bit those of the flat form, which the unit tests and the bit-exact checks below confirm.

Configuration, sideband and clean
---------------------------------

The active MODE_16QAM and CPR_ENABLE (reset 0 and 1) are loaded from ``ctrl_all_cfg`` when the
input sideband carries the commit marker, and the marked word is the first one processed with the
new values. Each word carries its own copy through the pipeline. The copies in the sideband
stages are reset, and so are the extra copies of MODE_16QAM that the coarse search and fine
select slices register beside their rotations, where it fans out to every distance.
Saturation flags, pilot positions and pilot offsets have no reset. They are data of their word
and are read only with the reset valid and present bits beside them.

The sideband is delayed by exactly 26 clocks. The output ``clean`` is the AND of the clean bits
of the previous, the own and the next word, because the first window of a word reaches 8 (24 at
P = 16) symbols back and the last one 9 symbols ahead.

With CPR_ENABLE at 0 the search and the unwrap keep running, and Q and the stored last estimate
keep updating on clean batches that are not frozen, and the pilot correction keeps running
against the phase the unit would apply. Only the word's own rotation is bypassed, and the
CPR_ENABLE copy that travels with that word decides. For the early estimates the copy of the
word that entered 16 clocks earlier decides, which is the word the estimates belong to.

Early estimates
---------------

``cpr_adapt_phase[pol][b]`` carries the raw estimate ``r`` of block ``b`` of the word that entered
exactly 16 clocks earlier, for every ``b`` from 0 to P/16-1 and at every P. Blocks ``b < P/16-1``
are batch positions ``b+1`` of the word's own batch, held one clock. The last block is position 0
of the next batch, taken in the clock its search ends. The value is the phase modulo pi/2 (the
upper two bits are 0) and not the unwrapped phase. A decision-directed slicer does not need more,
since the grids are symmetric under quarter turns.

``cpr_adapt_phase_valid[b]`` is 1 when every word that the window of block ``b`` touches was
clean. For word ``n`` that is

* word ``n`` for every block,
* word ``n-1`` as well for block 0,
* word ``n+1`` as well for block P/16-1.

At P = 16 the single block needs all three words. With CPR_ENABLE at 0 the phases read 0 while
the valid bits keep their meaning. The freeze does not clear the valid bits.

Pilot slip correction
---------------------

A cycle slip leaves ``Q`` a quarter turn off, and the next pilot then decides in the wrong
quadrant. Noise does the same to single pilots, though, so a correction needs two pilots in a
row that agree.

Pilot positions. For a word with ``pos_valid`` set and lane-0 position ``pos``, the pilot slots
are ``s = 0 .. max(1, P/64)-1``, at lane ``l = ((64 - pos mod 64) mod 64) + 64 s``. Slot ``s``
holds a pilot when ``l < P`` and ``(pos + l) mod 16384 >= 256``. Its pilot index is
``((pos + l) mod 16384) / 64 - 4`` and its block is ``b = l / 16``. Both polarizations have their
pilots on the same lanes.

Reference. For output polarization ``o`` the reference is the pilot of polarization
``o xor swap`` with bits ``c0``, ``c1`` from the pilot sequence, and ``c1`` is inverted when
``conj`` is set (``frame_cpr_ref_map = {swap, conj}``, sampled 17 clocks after the word of the
batch entered).
The reference quadrant ``m_t`` is 0 for ``(c0, c1) = (0, 0)``, 1 for ``(1, 0)``, 2 for ``(1, 1)`` and
3 for ``(0, 1)``.

Measurement. The pilot symbol ``z`` (13 bits, as it entered the unit) is turned by the raw
estimate ``r`` of its block, exactly, with ``C = C(r)`` and ``S = S(r)`` as in the search:

* ``w.re = z.re*C + z.im*S``
* ``w.im = z.im*C - z.re*S``

The quadrant ``m_w`` of ``w`` is 0 for ``re >= 0, im >= 0``, 1 for ``re < 0, im >= 0``, 2 for
``re < 0, im < 0`` and 3 for ``re >= 0, im < 0``. The quarter turn of the pilot against its
reference is ``k = m_w - m_t - q (mod 4)``, where ``q`` is the full quadrant of the pilot's block
defined below. The output then looks like the reference times ``j^k``.

Entries of a batch. A pilot in block ``b`` of word ``n`` belongs to batch ``n`` at position
``b+1`` when ``b < P/16-1``, and to batch ``n+1`` at position 0 otherwise. A batch has at most
``max(1, P/64)`` pilots, and they are taken in position order.

Agreement. Each polarization has a 2-bit pilot quadrant state ``Qp`` and a 2-bit candidate
``K`` (0 means none), and the unit has one ``armed`` bit. All of them reset to 0. Whether a
batch is measured is decided 18 clocks after its word entered (see below). In the next clock,
19 clocks after the word entered, ``c`` starts at 0 and each pilot of the batch is taken in
order:

* its full quadrant is ``q = q_i + Qp + c``, with ``q_i`` the unwrap quadrant of its block,
* when ``k`` is not 0 and equals ``K``, the correction ``k`` is applied (``c <= c + k``) and ``K``
  becomes 0,
* otherwise nothing is applied and ``K`` becomes ``k``.

Block ``i`` of the batch is rotated by ``u_i = (r_i + 256 * (q_i + Qp + C_i)) mod 1024``, where
``C_i`` is the value of ``c`` after the last pilot at a position before ``i`` (0 if there is none).
In the same clock ``Qp <= Qp + c``. A correction therefore takes effect from the first block
that starts after the second pilot, which keeps the depth at 26 and the total latency at 105. A
later pilot of the same batch is measured with the corrected quadrant.

No pilot is measured, and ``K`` becomes 0, when the batch is held, when ``armed`` is 0, or when
its word entered 18 clocks before a clock with ``frame_cpr_quadrant_valid`` high or before the
clock after it. The pulse reaches ``Q`` of the batches from 16 clocks before it on, so the batch
decided in the next clock would still show the quadrant before the pulse. ``armed`` becomes 1
with the first ``frame_cpr_quadrant_valid`` pulse and 0 with ``ctrl_all_seq.reacquire``, which also clears ``K``.
Neither ``Q`` nor ``Qp`` is cleared by a reacquire, because the initial quadrant after the new lock
is measured against their sum.
The arming keeps the two mechanisms from correcting the same quarter turn twice. Before the
initial quadrant is known, the pilots right after the training would otherwise correct ``Q``
while kd_frame is still measuring the same training.

``cpr_ctrl_slips`` is the number of corrections applied in a clock over both polarizations, at
most one per polarization. It is registered, so a correction shows 20 clocks after the word of
its batch entered, in the clock in which the new ``Qp`` is first used.

The same decision drives three outputs to kd_lock, registered in the same clock as
``cpr_ctrl_slips``:

.. list-table::
   :header-rows: 1

   * - Output
     - Width
     - Meaning
   * - ``cpr_lock_checked``
     - 2 x (``max(1, P/64)`` + 1)
     - per polarization and batch entry, the pilot was measured
   * - ``cpr_lock_wrong``
     - 2 x (``max(1, P/64)`` + 1)
     - per polarization and batch entry, the pilot was measured with ``k`` not 0
   * - ``cpr_lock_corrected``
     - 2
     - per polarization, a correction was applied in the batch

Entry 0 is batch position 0 and entry ``s + 1`` is pilot slot ``s`` of the word. Both
polarizations are measured on the same lanes, so ``cpr_lock_checked`` is the same for both. A
correction always comes with two entries flagged wrong, the second in the clock of the
correction or both in it.

Delay from a slip to its correction. A slip at symbol ``s`` turns every pilot from ``s`` on, so
the first two pilots at or after ``s`` decide it, and the correction takes effect from the first
block that starts after the second of them. The turned symbols therefore end with the last
symbol of the block that holds that pilot. Pilots are 64 symbols apart, and a pilot can sit at
any lane of its block, so at most 143 symbols per polarization leave turned (``s`` one symbol
after a pilot, the second pilot 127 symbols later at lane 0 of its block). Across the training
the pilots at 16,320 and at 256 of the next superframe are 320 symbols apart, so a slip between
them, which includes every slip inside the training, leaves at most 399 symbols turned. A pilot that noise puts into yet another quadrant adds 64 symbols. These
bounds count symbols, so they are the same at P = 16 and P = 128. The decision is taken 19
clocks after the word holding the second pilot entered, and 20 when that pilot is in the last
block of its word, which at P = 16 is every pilot.

Noise. A false correction needs two pilots in a row that both land in the same wrong quadrant.
The phase estimate of the pilot's block has an error of about 0.03 rad rms, against the pi/4
margin of a QPSK point, so the single-symbol noise decides. For QPSK pilots at a BER of 1e-2 a
given quarter turn happens with a probability of about 1e-2 per pilot, so a false pair happens
with a probability of about 2e-4 per pilot, or once in 20 superframes. It turns 128 symbols
until the next two pilots undo it, which adds about 2e-4 to the BER. In 16QAM the pilots are
corner points at 1.8 times the mean power, and at the operating point (13.9 dB) a wrong pilot
quadrant has a probability far below 1e-9.

Phase steps. A single step of more than about 0.55 rad in QPSK can slip the unwrap, because a
window that straddles the step can give an estimate beyond its far side. The slip is a
persistent quarter turn of ``Q``, which the pilots see, so it is now corrected within the delay
above. A step of more than pi/4 is taken as a step the other way, which leaves the same
persistent quarter turn and is corrected the same way.

Limits
------

* Noise alone slips the unwrap now and then near the operating point (about once in 360,000
  blocks in 16QAM at 13.9 dB). The pilots correct such a slip within the delay given above, and
  until then up to 143 symbols (399 across the training) leave a quarter turn off.
* The unwrap follows the phase as long as it moves less than pi/4 between neighbouring blocks.
  A step of more than pi/4 is taken as a step the other way, and one of exactly pi/4 as no wrap.
* Pilot correction starts only after the initial quadrant from kd_frame. Without that pulse (for
  example with kd_frame never locking) no pilot is measured.
* A batch that is held breaks a pair, so a slip that coincides with unclean words needs two
  more pilots after them.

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
qpsk_const        0.027            0.098        0.026            0.099
qam_const         0.014            0.042        0.014            0.042
qam_steps         0.014            0.044        0.014            0.048
qpsk_steps        0.026            0.107        0.026            0.090
qam_ramp_up       0.015            0.060        0.014            0.053
qpsk_ramp_down    0.027            0.095        0.026            0.108
qam_ramp_fast     0.015            0.057        0.014            0.047
qam_gaps          0.014            0.051        0.014            0.059
qam_los           0.014            0.049        0.014            0.057
qam_14db          0.034            0.593        0.033            0.177
qpsk_to_qam       0.019            0.084        0.020            0.095
================  ===============  ===========  ===============  ===========

No slip occurred, and no saturation outside the overload case. In 16QAM at 14 dB one block in
4000 is off by about 0.6 rad and the next block is back on track. The P = 16 figures of that row
are from seed 1 with the error clamp at 127. The others were measured with the clamp at 63, and
seed 1 at P = 16 repeats them with the clamp at 127. The P = 128 column comes from ``make
unit128`` (kd_cpr:default, seed 1) with the scenario lengths and shifts given further below.
Blocks whose window holds a step, a mode change or noise words are left out of these figures,
though their data is still compared bit for bit.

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

After the pilot correction and the 16-clock early estimates were built, the unit testbench
(``make unit``, kd_cpr, seed 1, P = 16) repeated the scenarios of the table bit for bit against
its model, including every early estimate, with rms errors within 0.003 rad of the table and a
worst block of 0.18 rad in qam_14db.

After the pilot agreement moved to stages 19 and 20 and the saturation flag to stage 27, the unit
testbench (kd_cpr, tests default and search, seed 1, P = 16) and the bit-exact check of kd_cpr
(seed 1, P = 16) matched their models bit for bit again, including ``cpr_ctrl_slips`` and
``cpr_ctrl_sat``, which both models now show one clock later. The bit-exact check applied 111
corrections and saturated 929 words, and a model left with the old slip timing fails it. These
were not repeated at P = 128 or at the top level.

The pilot flags to kd_lock are compared in every clock with the model's count of measured and
wrong pilots per polarization, and the corrections with ``cpr_ctrl_slips``. In the four slip
scenarios at P = 16 (``make unit``, kd_cpr:default, seed 1) each run flagged 820 pilots and 126
of them wrong. The bit-exact check holds the corrections against ``cpr_ctrl_slips`` and the
wrong flags.

The testbench also forces slips of a quarter and a half turn between pilots under each of the
four reference maps, and turns every seventh pilot away from the slips a quarter off, which must
correct nothing. At P = 16, seed 1 (``make unit``, kd_cpr:default), the design matches the model
bit for bit in all of them, each of the four scenarios makes its 8 corrections, no block is a
quarter turn off outside the time the rule above allows, and the training scenarios after them
pass. The testbench takes its initial quadrant from the output in every scenario, because the
raw estimate of a block above pi/4 (0.9 rad on Y in pilot_slip_1) makes the first clean batch
after reset jump from the reset value 0 of ``r_last``, which only the initial quadrant undoes.

The testbench sets that initial quadrant 120 clocks after each reset, which is symbol 1,920 at
P = 16 but symbol 7,680 at P = 64 and 15,360 at P = 128. The absolute quadrant check covers
only what comes after it, so the scenarios keep their events behind it at every P:

* The steps, the forced slips and the training move on by one superframe wherever they would
  come before the initial quadrant. They keep their places against the pilots and the training.
* The constant-phase scenarios and those with a freeze or a commit (qam_gaps, qam_los and
  qpsk_to_qam) are given in words, so their events, which are placed in clocks, fall inside
  them at every P.
* The ramp of qam_gaps is set per clock. At 3e-4 rad per symbol its freeze of 20 clocks spans
  0.77 rad at P = 128, which is close to pi/4 against the stored last estimate, and the first
  batch after the hold turned 12 blocks a quarter off (see Limits). That run matched the model
  bit for bit.

At P = 16 the stimulus is the same as before. At P = 64 the first forced slip of pilot_slip_0
used to come 3,680 symbols before the initial quadrant, which the testbench then measured
across the slip and set a quarter turn off. The design matched its model bit for bit in that
run, and once the initial quadrant had armed them, the pilots corrected the quarter turn as the
rule above requires. The run failed only because the testbench saw blocks a quarter turn off
with no slip to explain them. The same geometry left the training scenarios without a single
window at P = 128, and put the freezes and the commit past the end of their scenarios at P = 64
and P = 128.

With these changes kd_cpr:default and kd_cpr:search pass at P = 16, 64 and 128 (seed 1). The
design matches the model bit for bit, each slip scenario makes its 8 corrections with no block
a quarter turn off outside the correction time, and each corner training run measures 84
windows within its limit. The P = 64 testbench was built from a file list kept outside the repository,
which is the P = 16 list with ``KD_P`` at 64. ``make unit128`` runs kd_cpr:default, which takes
27 s after a build of about 8 minutes.

At the top level at P = 128 (``make test``, top128:tracking, seed 1, 2^20 symbols per
polarization of 16QAM at 13.903 dB with 500 kHz combined linewidth and static taps), the link
had a BER of 1.18e-2, the pilots corrected one slip and no run of wrong windows was left. That
run used the version of the test without SOP rotation, and its RTL had the pilot check of kd_frame
and the sweep integrator of kd_foe but not the 13-bit symbol word.
