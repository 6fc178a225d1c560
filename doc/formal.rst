Formal verification
===================

We prove with SymbiYosys the properties that simulation misses most easily: the tag and valid
path through the whole block, the atomic commit of the configuration, the progress of the
acquisition sequencer, and the winner selection and quadrant unwrap of the carrier phase search. Every proof runs at the reduced size or on the
smallest module that carries the property. Each property also exists as a concurrent assertion
in a bound checker, so the same rule is checked in every Verilator run that contains the module.

Yosys takes only one-expression assertions, so each formal property is written over helper
registers (a reference delay line, or a reference model written from the unit note). The checker
in ``dv/bind`` states the same rule for simulation, with implications and delays where they read
more naturally.

Results
-------

``dv/formal/run.sh`` runs every proof and the three testbenches from the repository root. It prints
one line per proof with its engine and depth, and exits nonzero unless every line is PASS. A
proof that ends without a verdict, or runs past its time limit (1,200 s by default), is reported
as UNDECIDED and fails the run. Work folders are placed under ``build/formal``.

.. list-table::
   :header-rows: 1

   * - proof
     - design and size
     - engine
     - depth
     - result
     - time
   * - ``kd_top_tag``
     - ``kd_top``, P = 16
     - abc pdr
     - unbounded
     - pass
     - 75 to 114 s
   * - ``kd_ctrl_commit``
     - ``kd_ctrl``, P = 16
     - abc pdr
     - unbounded
     - pass
     - 20 s, with the capture RAM and the CMA convergence test black-boxed
   * - ``kd_ctrl_seq_prove``
     - ``kd_ctrl_seq``, bounds 5, 4, 6, 3, 3 and 8, FOE retry 4, CMA after a reinit 5
     - abc pdr
     - unbounded
     - pass
     - 4 s
   * - ``kd_ctrl_seq_cover``
     - ``kd_ctrl_seq``, bounds as above
     - smtbmc bitwuzla
     - cover, depth 72
     - pass (every cover reached)
     - 30 s
   * - ``kd_cpr_argmin``
     - ``kd_cpr_argmin``
     - smtbmc bitwuzla
     - unbounded, k-induction at 3
     - pass
     - 4 s
   * - ``kd_cpr_unwrap``, tasks blocks1, blocks2, blocks4, blocks8
     - ``kd_cpr_unwrap``, 1, 2, 4 and 8 blocks per batch (P = 16 to 128)
     - smtbmc bitwuzla
     - unbounded, k-induction at 5
     - pass
     - 1 to 2 s each
   * - ``sim_kd_ctrl_seq``
     - testbench with the bound checker, bounds 40, 30, 50, 20, 20 and 32, CMA after a reinit
       40, seed 1
     - Verilator
     - 200,000 clocks
     - pass
     - 35 s with the build
   * - ``sim_kd_cpr_argmin``, ``sim_kd_cpr_unwrap``
     - testbenches with the bound checkers, seed 1
     - Verilator
     - 200,000 clocks
     - pass
     - 5 to 6 s each, with the build

The whole run took 8 to 10 minutes with two proofs at a time, on a machine shared with other
jobs (load 14 to 20 on 8 cores), so the times above are pessimistic. That run also had a bounded
commit task with a second engine, which we dropped afterwards because it took up to 10 minutes
and the unbounded proof covers it. Reading and flattening ``kd_top`` at P = 16 takes about
1.5 minutes and 2.7 GB, and the commit proof needs about 4 GB.

Tag and valid path
------------------

A tag on ``adc_tag`` in clock n must appear on ``m_axis_tuser[2P+1]`` in clock n + 105
(``kd_pkg::LATENCY``) and in no other clock, and ``m_axis_tvalid`` must follow ``adc_valid`` in
the same way. The wrapper ``kd_top_tag_formal`` drives every input of ``kd_top`` freely and
keeps a 105-stage reference delay line of the tag and valid bits. The assertion is a plain
equality of the output bit with the last reference stage, so it covers both a tag that is lost
or late and a tag that appears where none was sent.

The reference line is reset by its own ``kd_reset_sync``, which releases in the same clock as
the block's synchronizer, because the block ignores the ADC word until then. Reset is assumed
only in the first clock and is free after it, so the proof also covers a reset in mid-traffic.

Only the two stream flags leave the wrapper. After flattening we split every register into
single bits and remove what no assertion reads, so the data path, the APB port and the sequencer
drop out and about 430 cells remain. The proof is therefore a proof of the sideband pipeline as
it is built, through every unit. It does not depend on mode, CD or acquisition state, because
none of those reach the tag or valid bits (a path from them would have kept them in the model).

Commit atomicity
----------------

The commit proof belongs to kd_ctrl and is described in the Verification section of its unit
note. It shows that ``ctrl_all_cfg`` changes only in the clock the marker is launched, holds
while the marker is in flight, and carries the staging value of the last COMMIT. It assumes that
``demap_ctrl_commit_done`` follows a launch and that the APB4 master keeps the phase order. The
capture RAM and the CMA convergence test are black boxes with free outputs, and the master
is assumed to precede every access phase with its setup phase and to follow every setup phase
with its access phase, also across a reset release. The concurrent form of the same rules is in
``kd_ctrl_checker``.

Sequencer progress
------------------

An attempt starts in the first clock shown outside IDLE and LOS_WAIT after IDLE, a
``reacquire`` pulse or a REACQUIRE command, and in a return to CMA from a completed acquisition.
The proof asserts that every attempt ends within ACQ_BOUND clocks, counting its first clock as 0,
in a completion (``seq_acquired``), a reacquisition, LOS_WAIT or IDLE. ACQ_BOUND is the sum of
the six state bounds and the FOE retry bound, plus the bounds of a second pass from CMA after a
reinit (the CMA bound after a reinit, FOE, the FOE retry, FRAME and DD). ``kd_ctrl_seq`` is
read alone with bounds of 5, 4, 6, 3, 3 and 8 clocks, a FOE retry bound of 4 and a CMA bound
of 5 after a reinit (ACQ_BOUND 56). Every unit report, the
reinit pulse, the CMA convergence verdict, the pending MODE bits, LOS and reset are free. The only assumption is that two REACQUIRE commands never come in adjacent
clocks, which the APB phase order guarantees. Six smaller rules are proved alongside: the
``reacquire`` pulse is one clock long, ``scan_start`` appears only in CD_SCAN or IDLE,
``freeze`` is LOS delayed by one clock, ``seq_acquired`` is high only in DD, the first clock
out of IDLE has a ``reacquire`` pulse unless the clock before had one, and ``frame_search`` is
shown in CMA only in a clock after the convergence verdict was high, in a first visit and after a
reinit alike.

The cover task reaches an attempt that completes exactly at ACQ_BOUND, so the asserted bound
is tight, a FOE retry, a retry with the scan forced on, a return to CMA after a reinit, and one
from a completed acquisition. The rule depends on the bounds
only through their sum and the timer width, so the small bounds stand for the full ones, but the
full-size bounds (6,656 clocks at P = 128) are not proved. ``kd_ctrl_seq_props_checker`` states
the same progress rule as ``attempt |-> ##[1:ACQ_BOUND] progress`` for simulation and is bound
to every ``kd_ctrl_seq``, so it also runs with the real bounds in the kd_ctrl unit test and the
top-level tests.

Phase-search selection
----------------------

``kd_cpr_argmin`` is the three-level winner selection that both search stages instantiate. The
proof takes all eight 21-bit window metrics free and asserts that the index leaving one clock
later points to a smallest metric and that no lower index holds the same value, which is the tie
rule in the Winner selection section of the kd_cpr note. The module has no parameter, so the
proof covers both stages at every P.

yices does not finish this proof within ten minutes, while bitwuzla and boolector finish it in
about a second. We use bitwuzla.

Quadrant unwrap
---------------

``kd_cpr_unwrap`` is proved against a reference model of the rule in the Unwrap section of the
kd_cpr note. The reference adds the jumps of a batch one block after the other (the hardware
uses a registered Kogge-Stone sum) and keeps its own ``Q`` and ``r_last``. The raw estimates,
the hold, the quadrant from kd_frame and the reset are all free. Three assertions hold:

* the quadrant state of the unit equals the reference ``Q`` in every clock,
* the unwrapped phases of every batch equal the reference phases three clocks after the batch
  entered,
* the carried ``r_last`` equals the reference one, which is the lemma that makes the induction
  close.

A batch that was in flight when reset was asserted counts as held, which is what the unit does.
The proof runs for 1, 2, 4 and 8 blocks per batch, which are the batch sizes of P = 16, 32, 64
and 128.

Simulation of the same properties
---------------------------------

.. list-table::
   :header-rows: 1

   * - checker
     - bound to
     - runs in
   * - ``kd_top_props_checker``
     - ``kd_top``
     - every top-level test
   * - ``kd_ctrl_checker`` (commit rules)
     - ``kd_ctrl``
     - kd_ctrl unit test and every top-level test
   * - ``kd_ctrl_seq_props_checker``
     - ``kd_ctrl_seq``
     - ``tb_kd_ctrl_seq``, kd_ctrl unit test, top-level tests
   * - ``kd_cpr_argmin_props_checker``
     - ``kd_cpr_argmin``
     - ``tb_kd_cpr_argmin``, kd_cpr unit test, top-level tests
   * - ``kd_cpr_unwrap_props_checker``
     - ``kd_cpr_unwrap``
     - ``tb_kd_cpr_unwrap``, kd_cpr unit test, top-level tests

``tb_kd_ctrl_seq`` drives random unit reports with slow and fast phases, random MODE bits, LOS
episodes, REACQUIRE commands, reinit pulses and one reset in mid-run. It fails if the run saw no
completion, reacquisition, forced retry, LOS wait, FOE retry or return to CMA after a reinit. ``tb_kd_cpr_argmin`` drives random metrics on a fixed seed, a quarter of them drawn from four
values so that ties are common. ``tb_kd_cpr_unwrap`` drives a random walk of raw estimates with
exact pi/4 steps, wild estimates, holds, quadrant pulses and one reset in mid-traffic into a
batch of eight blocks and a batch of one. Each testbench fails if the stimulus never produced a
tie or a wrap.

``kd_cpr_unwrap_props_checker`` asserts the phase of each block on its own and the carried
``r_last`` as well. It also compares its BLOCKS with the phase width of the instance it is bound
to, because a Verilator run that elaborates several tops at once can give the eight-block instance
a one-block checker, which would then check block 0 only.

To make sure the properties can fail, we ran them on copies of the RTL with one-line faults:

* the tag taken one kd_demap stage early fails ``kd_top_tag``,
* a FOE bound one clock too long fails ``kd_ctrl_seq_prove``, and a FOE state without a bound
  fails ``tb_kd_ctrl_seq``,
* a FOE retry taken on every miss instead of once per visit fails ``kd_ctrl_seq_prove``,
* a tie sent to the higher index fails ``kd_cpr_argmin`` and ``tb_kd_cpr_argmin``,
* a jump taken at exactly pi/4, a hold ignored for the carry, the third prefix level skipped
  (eight blocks) and the kd_frame quadrant subtracted each fail ``kd_cpr_unwrap``, and the last
  one also fails ``tb_kd_cpr_unwrap``,
* a second prefix level that leaves out block 2 fails ``kd_cpr_unwrap`` at four blocks (block 2
  differs) and passes at two, and fails ``tb_kd_cpr_unwrap`` in block 2 of the eight-block
  instance,
* a carried ``r_last`` that ignores the hold fails ``tb_kd_cpr_unwrap`` on the carry check,
* a tag and valid line one clock short fails ``kd_top_props_checker`` in a small Verilator run.

Not proved
----------

* Sequencer progress is proved at small bounds only. LOS_WAIT has no bound by design and
  waits on the input, and whether the units ever report their exits is outside the proof.
* The unwrap proof covers the prefix sum, the carry, the holds and the kd_frame quadrant. The
  pilot slip correction sits in its own quadrant state after the unwrap and is not proved. The
  kd_cpr unit test and the bit-exact comparison cover it.
* The hold decision of kd_cpr (freeze, or a window that holds an unclean word) is an input of
  the unwrap proof and is not proved. The kd_cpr unit test covers it, comparing every output bit
  with the C model through freezes and unclean words.
* The tag path is proved at P = 16 only. The unit depths do not depend on P, but the P = 128
  build is not read into the prover.
* The search metrics and the raw estimate of kd_cpr are checked against the C model in the kd_cpr
  unit test, not formally. The argmin proof covers only the selection among given metrics.
