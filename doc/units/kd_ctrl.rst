kd_ctrl
=======

kd_ctrl holds the APB4 register port, the staging registers and their commit to the data
path, the monitors and counters, the interrupt, the capture buffer and the sequencer outputs.
It sits beside the data path and adds no cycle to it. The register map itself is in the
register-map section of the interface specification. This note covers the behaviour behind it.

The unit is split into files by function:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``kd_ctrl.sv``
     - top, interrupt event decode, the APB flops (access type, decode flag, write strobe and
       command word)
   * - ``kd_ctrl_apb.sv``
     - address decode, error response, wait states, command pulses, read return, tap window
       (no flops)
   * - ``kd_ctrl_regs.sv``
     - staging registers, IRQ_STATUS and IRQ_MASK, registered read mux
   * - ``kd_ctrl_commit.sv``
     - boundary prediction, commit state, pending set, marker
   * - ``kd_ctrl_counter.sv``, ``kd_ctrl_counters.sv``
     - saturating counters
   * - ``kd_ctrl_capture.sv``
     - capture control and the ``kd_ram_sp`` buffer
   * - ``kd_ctrl_seq.sv``
     - acquisition sequencer, state times
   * - ``kd_ctrl_converge.sv``
     - CMA convergence test on the MIMO output
   * - ``kd_regs_pkg.sv``
     - addresses, field positions, reset values (``CFG_RESET``)

APB port
--------

A transfer normally completes with zero wait states: PREADY is high in the access phase and
low in every other cycle. While ``rst_n`` is low PREADY stays low, so a master holding an
access phase across a reset waits for it. PADDR[1:0] and PPROT are ignored. PRDATA is zero
except in the access phase of a read that completes without an error.

PRDATA comes from flops. In every clock with PSEL high, the address is decoded into an access
type that is registered for the next clock, and the register word at PADDR is selected and
registered as well. APB4 keeps PADDR and PWRITE stable from the setup phase to the end of the
transfer, so in the access phase both flops hold the decode and the word of the current
transfer. Every source of the word is a flop: IRQ_STATUS, the commit, capture and sequencer
state, the counters and the acquisition times inside kd_ctrl, and the monitors and STATUS
bits that come from the units' own output flops. A read therefore shows hardware state as it
was one clock before the completing clock. We take no next-state value into the read select,
because the commit, capture and sequencer next-state logic sits in other modules and the
chain through two modules and the select would not be timed whole.

PREADY, PSLVERR and the gating of PRDATA depend on PSEL, PENABLE, PWRITE and PSTRB of the
access clock, and so do the tap window writes. These few gates sit in ``kd_ctrl_apb``, which
holds no flop (its flops are in ``kd_ctrl``). Synthesis therefore inlines it into kd_ctrl and
times these paths from the block ports, instead of cutting them at a module boundary where
they would get no budget.

The register file write strobe and the command pulses come from flops. A write to a
writable register with PSTRB = 4'hF is decoded in the clock before the clock that completes
it and registered together with the command bits of PWDATA. In the completing clock both
flops drive the register file and the command inputs of the commit, capture, counters and
sequencer directly. Decoding in the completing clock would put the staging lock from
``kd_ctrl_commit`` through the decode into the other modules, a path between two module
boundaries with no budget. The staging lock is therefore applied inside ``kd_ctrl_regs``,
which refuses a staging write in the clock that the front end answers it with PSLVERR.

The tap store and the capture RAM both return data one clock after their address. We drive
both addresses from PADDR during the setup phase as well as the access phase, so the data is
ready when the access phase arrives and no wait state is needed.

Every APB flop (the decode, the read word, the write strobe and the command word) has the
asynchronous reset. A setup phase that falls in reset therefore leaves nothing behind, and a
flag set in every clock with PSEL out of reset tells the front end whether the flops belong to
the current transfer. When it is low in an access phase, the front end inserts one wait state.
In that clock PADDR, PWRITE and PWDATA are decoded again, the read word is selected and the
tap and capture addresses are driven, and the transfer completes in the next clock with its
normal response and effect. This serves a setup phase in the last reset clock and an access
phase held across a reset alike. A setup phase that the master abandons in reset has no
effect. One wait state is also inserted when the capture wrote its last word in the clock
before the access phase and held the RAM port. PSLVERR and PREADY always come together in
the completing clock. A transfer without a setup phase breaks APB4 and is not served
correctly.

A write that gets PSLVERR has no effect on any register, command, tap or counter. The
error cases are:

* an unmapped address, read or write (a tap index of 60 to 63 included);
* a write to a read-only register or to the capture window;
* a write with PSTRB other than 4'hF, to any address;
* a write to a staging register while STATUS.STAGING_LOCKED is 1;
* a tap write while ADAPT_ENABLE is 1 in the pending set or in the set in use;
* a capture-window read while STATUS.CAPTURE_BUSY is 1.

A read of CMD returns zero without an error. The "set in use" for the tap-write rule is the
pending set as it stood when the last marker left kd_demap. Both values are checked because
kd_adapt switches ADAPT_ENABLE somewhere between launch and the marker leaving.

Commit
------

Software writes the staging registers (MODE to LLR) and then sets CMD.COMMIT. The staging
values reach the units through the pending set ``ctrl_all_cfg``, which only changes when the
commit marker is launched. Each unit copies the fields it uses into its own active copy when
the marker passes its input, so every word is processed under one configuration from input
to output.

From the COMMIT command until its launch, STATUS.STAGING_LOCKED is 1 and staging writes get
PSLVERR. We launch the marker on the input word that reaches the MIMO output as the first
word after a superframe boundary. With ``mimo_ctrl_sb.pos_valid`` high, the launch decision
is taken in clock *t* for the word entering in clock *t* + 1, which is launched when

    (``mimo_ctrl_sb.pos``\ (*t*) + (INPUT_TO_MIMO_OUT + 1) · P) mod 16384 < P

with INPUT_TO_MIMO_OUT = 67. The word's lane 0 then holds a position between 0 and P - 1 at
the MIMO output, which is superframe symbol 0 whenever the superframe starts on lane 0. The
formula assumes that the frame counter advances P symbols every clock. Before frame lock
(``pos_valid`` low) a free-running SF_WORDS timer stands in, and the marker can only be
launched in clocks *c* with *c* mod SF_WORDS = 0, where *c* is 0 in the clock of the first
ADC word that can be accepted after reset (interface specification, Clock and reset).

In the launch clock ``ctrl_ingest_commit`` is high for one clock and ``ctrl_all_cfg`` takes
the staging values in the same clock. From then on the pending set is frozen until
``demap_ctrl_commit_done`` reports that the marker has left kd_demap. The staging lock is
released at launch, so software can prepare the next set while the marker is in flight. A
staging write whose access phase is in the launch clock is accepted and is not part of that
launch, because the pending set takes the staging values as they were before that clock.

A COMMIT while COMMIT_PENDING is high behaves as follows:

* before launch it merges with the waiting commit, because staging is already locked;
* in the launch clock or after it, it is held, STAGING_LOCKED rises again, and the held commit
  waits for the first boundary after ``demap_ctrl_commit_done``;
* in the clock of ``demap_ctrl_commit_done`` it is held in the same way.

COMMIT_PENDING reads 1 from the command until the last marker has left, so it stays high
across a held commit. IRQ COMMIT_DONE sets one clock after COMMIT_PENDING falls, because
the done pulse is registered in the commit logic. From the command to COMMIT_DONE takes at
most SF_WORDS + 107 clocks for one commit.

ADAPT_ENABLE and TAP_LOAD follow the plain rules. CAPTURE_AT_CPR has an active copy in
kd_ctrl that loads when the marker reaches the MIMO output (``mimo_ctrl_sb.commit``). SEQ_ENABLE
is read from the pending set directly, because the sequencer is not part of the data path.

Commands
--------

CMD bits act in the clock of the APB access phase and can be combined in one write.

.. list-table::
   :header-rows: 1

   * - command
     - effect
   * - COMMIT
     - starts or holds a commit, as above
   * - REACQUIRE
     - one-clock ``ctrl_all_seq.reacquire`` in the next clock, counted in REACQS
   * - CAPTURE_START
     - starts a capture, restarting one that is running
   * - COUNTER_CLEAR
     - clears every counter at the end of the access clock, and pulses
       ``ctrl_all_seq.counter_clear`` in the next clock
   * - CAPTURE_REARM
     - arms the loss-of-lock trigger
   * - TAP_LOAD
     - ``ctrl_adapt_tap_load`` high in the access clock

Counters
--------

Counters are 32 bits and saturate at 0xFFFFFFFF. Each one adds the value of its source in
every clock. CLIPS adds ``ingest_ctrl_clips`` and SLIPS adds ``cpr_ctrl_slips``. The other
sources are single bits, so SAT_* counts words with the event. REACQS counts pulses of
``ctrl_all_seq.reacquire``, whether from the command or from the sequencer, except the pulse at
the launch from manual mode. REINITS counts ``adapt_ctrl_reinit`` and LOCK_LOSSES counts
``frame_ctrl_lock_lost``. A clear in the same
clock as an increment wins, and the increment is lost.

Interrupt
---------

IRQ_STATUS bits set on these events, each sampled once per clock:

.. list-table::
   :header-rows: 1

   * - bit
     - sets when
   * - LOS
     - ``ingest_ctrl_los`` rises
   * - LOCK_LOST
     - ``frame_ctrl_lock_lost`` is high
   * - LOCK_GAINED
     - ``lock_ctrl_gained`` is high
   * - REACQ
     - ``ctrl_all_seq.reacquire`` is high
   * - CAPTURE_DONE
     - one clock after a capture writes its last word, unless a capture start comes in the clock
       of that last write. A start in the clock after the last write still sets the bit.
   * - SLIP
     - ``cpr_ctrl_slips`` is not zero
   * - SAT
     - any unit's ``*_ctrl_sat`` is high
   * - COMMIT_DONE
     - one clock after COMMIT_PENDING falls

Both completion pulses are registered where they are formed, so no next-state logic of
another module reaches IRQ_STATUS. Writing 1 clears a bit, and a set in the same clock wins. ``irq`` is the OR of IRQ_STATUS AND
IRQ_MASK, taken straight from the two registers without a further flop.

Capture
-------

The buffer holds 4096 consecutive symbols of both polarizations, which is 4096/P words of one
clock each, in a ``kd_ram_sp`` of width 2 · P · 24 bits and depth 4096/P. A capture starts on
CAPTURE_START or on ``frame_ctrl_lock_lost`` while the trigger is armed and no capture runs.
If the start is seen in clock *c*, the words present at the tap point in clocks *c* + 1 to
*c* + 4096/P are stored, whatever their valid bit. STATUS.CAPTURE_DONE follows one clock
after the last word, and IRQ_STATUS.CAPTURE_DONE one clock later.

The tap point is the active CAPTURE_AT_CPR at the start (0 for the MIMO output
``mimo_ctrl_data``, 1 for the CPR output ``cpr_ctrl_data``), and it does not change during the
capture.

The loss-of-lock trigger is one-shot. It is spent when it fires, and every capture that
completes disarms it, including one started by command. CAPTURE_REARM arms it again and wins
over a completion in the same clock. A rearm written while a capture runs is therefore
cancelled by that capture's completion, and software should rearm after reading the buffer.
The trigger is armed after reset.

A read of CAPTURE[j] returns symbol j / 2 (integer division) of polarization j mod 2, taken
from word (j / 2) / P, lane (j / 2) mod P. Symbol 0 is lane 0 of the first stored word. Reads
during a capture get PSLVERR. CAPTURE_START always starts a capture, even while software is
reading the buffer. The reads that follow get PSLVERR until the capture completes and then
return the new contents, so software that issues the command owns that outcome. The RAM is not
reset, and a read before the first capture returns undefined data.

Monitors
--------

CD_IN_USE, CD_SCAN_RESULT, FOE_INC_MON, SNR_X, SNR_Y and CLKCTL return the unit ports as they
were in the clock before the access clock, zero-extended, so software sign-extends the signed
ones. SF_POS returns
``mimo_ctrl_sb.pos`` and ``pos_valid``. DGD returns the last result of the DGD engine, which
estimates it from the taps in use (kd_dgd note).

Acquisition sequencer
---------------------

The sequencer runs while SEQ_ENABLE is 1 in the pending set. It steps the receiver through
CD_SCAN, TIMING, CMA, FOE, FRAME and DD, and each state has a bound in clocks. The sequencer
samples its inputs in every clock, and ``ctrl_all_seq`` is registered, so a decision taken in
clock *c* shows on the outputs and in STATUS.SEQ_STATE in clock *c* + 1. ``ctrl_lock_acquired``
carries STATUS.ACQUIRED to kd_lock with the same timing. The state time *t* is
0 in the first clock a state is shown. A state that ends on its bound is shown for exactly
that many clocks.

.. list-table::
   :header-rows: 1

   * - state
     - bound (clocks)
     - bound at P = 128 / P = 16
     - left for the next state when
   * - CD_SCAN
     - 1024
     - 1024 / 1024
     - ``cdcomp_ctrl_scan_done`` is high
   * - TIMING
     - 512
     - 512 / 512
     - ``timing_ctrl_locked`` is high
   * - CMA
     - 2304 + SF_WORDS, after a reinit 1024 + SF_WORDS (REINIT_BOUND)
     - 2432 or 1152 / 3328 or 2048
     - ``frame_ctrl_detected`` is high while ``frame_search`` is 1
   * - FOE
     - 64 + SF_WORDS, then once 64 + 2 SF_WORDS (FOE_RETRY)
     - 192 + 320 / 1088 + 2112
     - ``frame_foe_coarse_valid`` is high
   * - FRAME
     - 64 + SF_WORDS
     - 192 / 1088
     - ``frame_ctrl_locked`` is high
   * - DD
     - 256
     - 256 / 256
     - never, acquisition completes after 256 clocks

The three states that wait for a training sequence carry one superframe (SF_WORDS clocks) in
their bound, which keeps the reduced build usable. With the FOE retry and the return to CMA
after a reinit (both below), the longest attempt at P = 128 is 7,040 clocks: 4,928 up to the last
clock of DD and 2,112 from CMA after the reinit. At P = 128 the CMA bound is 1,408 clocks above the
1,024 of the architecture. Detection opens only on a pass of the convergence test, and CMA can take up to
about 2,100 clocks to separate the outputs on some SOPs (see the convergence test below). The
CMA bound lets a pass come as late as about 2,300 clocks into CMA, which is the latest from which
DD mode with lock can still come within the 4,096 clocks of the requirements (CD_SCAN about 880
clocks, TIMING up to about 400, FOE and FRAME about 260, and 128 clocks of DD).
Only a failing attempt reaches its bounds, so their sum is not the acquisition time. The level inputs (``timing_ctrl_locked``,
``frame_ctrl_detected`` and ``frame_ctrl_locked``) are ignored in the first clock of every
state, for exits and for losses alike. The units clear them in the clock after a
``reacquire`` pulse, and the sequencer would otherwise take a stale lock in the clock of the
pulse. The two pulse inputs count at any state time.

The sequencer reads these unit reports:

.. list-table::
   :header-rows: 1

   * - port
     - from
     - kind
   * - ``cdcomp_ctrl_scan_done``
     - kd_cdcomp
     - pulse, the scan has a result
   * - ``timing_ctrl_locked``
     - kd_timing
     - level
   * - ``frame_ctrl_detected``
     - kd_frame
     - level, training halves detected on both outputs
   * - ``frame_foe_coarse_valid``
     - kd_frame
     - pulse, the net kd_foe also reads
   * - ``frame_ctrl_locked``
     - kd_frame (``frame_demap_locked``)
     - level, superframe lock, ahead of the output lock
   * - ``ingest_ctrl_los``
     - kd_ingest
     - level
   * - ``adapt_ctrl_reinit``
     - kd_adapt
     - pulse, the Y row was reinitialized

DD runs its adaptation sub-modes by state time. The acquisition completes at the end of the
256th clock of DD, and the sequencer then stays in DD with ``adapt_mode`` at DD for tracking.

.. list-table::
   :header-rows: 1

   * - DD state time *t*
     - 16QAM
     - QPSK
   * - 0 to 63
     - RDE
     - PILOT
   * - 64 to 127
     - PILOT
     - PILOT
   * - 128 on
     - DD
     - DD

Outputs by state
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - timing_track
     - adapt_run
     - adapt_mode
     - foe_track
     - frame_search
   * - IDLE (manual)
     - 1
     - 1
     - CMA
     - 1
     - 1
   * - CD_SCAN
     - 0
     - 0
     - CMA
     - 0
     - 0
   * - TIMING, LOS_WAIT
     - 1
     - 0
     - CMA
     - 0
     - 0
   * - CMA
     - 1
     - see below
     - CMA
     - 0
     - see below
   * - FOE
     - 1
     - 1
     - CMA
     - 0
     - 1
   * - FRAME
     - 1
     - 1
     - CMA
     - 1
     - 1
   * - DD
     - 1
     - 1
     - by state time
     - 1
     - 1

CMA opens with the choice of the start spike (kd_adapt note). ``start_pick`` is 1 for CMA state
times 0 to START_CLOCKS - 1 = 63, ``start_load`` is 1 at state time START_LOAD = 69 only, and
``adapt_run`` is 0 up to state time START_RUN - 1 = 80 and 1 from START_RUN = 81 on. kd_adapt
needs the five clocks between the last measured word and the load to finish its measure, and
the twelve after it keep every word filtered by the old set out of the update. Both fields are
0 in every other state. A CMA visit that ends before state time 69 gives no start load.

In CMA, ``frame_search`` is 0 until the convergence test has passed and 1 from the clock after
the pass on. The detection that ends CMA is therefore taken on outputs that CMA has separated,
and the coarse offset comes from the training after it (the FOE state). A detection ends CMA at
the earliest in the clock after ``frame_search`` is shown as 1. A visit in which the test does
not pass keeps detection closed and ends on its bound with a reacquisition, and so does a visit
whose pass comes too late for a training to be detected within the bound.

The remaining fields are the same in both modes:

* ``freeze`` is ``ingest_ctrl_los`` delayed by one clock;
* ``counter_clear`` is the COUNTER_CLEAR command pulse, one clock after the access;
* ``reacquire`` is high for one clock at every reacquisition, at the launch from manual mode,
  and in the clock after a REACQUIRE command;
* ``scan_start`` is high in the first clock of CD_SCAN, and in manual mode as given below;
* ``scan_forced`` is described under reacquisition;
* ``start_pick`` and ``start_load`` are 0 outside CMA and in a CMA visit after a reinit.

FOE retry
~~~~~~~~~

FOE waits for the first confirmation of the training pair that ended CMA. When that
confirmation misses, kd_frame returns to SEARCH and ``frame_ctrl_detected`` falls. The next
pair is then detected at the next training and confirmed at the one after, two superframes after
the miss, which is past the FOE bound. A miss that reinitializes the Y row sends the sequencer
back to CMA instead (below), so the retry serves a miss without a reinit, for example one that
kd_adapt does not take because its holdoff runs.

The sequencer therefore takes the first fall of ``frame_ctrl_detected`` in a FOE visit as a
retry. The state time restarts at 0 and the bound becomes FOE_RETRY = 64 + 2 SF_WORDS (320 clocks
at P = 128), so FOE lasts at most FOE_BOUND + FOE_RETRY clocks. A second miss in the same visit
is not retried, and FOE then ends on its bound with a reacquisition. The retry is
neither a reacquisition nor an attempt, so REACQS, the ``reacquire`` pulse and the state times
are not touched. The fall counts at any state time, because FOE is only entered from CMA on a
detection and never with a ``reacquire`` pulse.

CMA convergence test
~~~~~~~~~~~~~~~~~~~~

``kd_ctrl_converge`` watches the spread of the symbol modulus at the MIMO output while the
sequencer is in CMA. A mix of the two polarizations, or intersymbol interference that the taps
have not yet removed, widens the spread of ``|z|^2`` around its mean, whatever the SOP or the
frequency offset.

* It takes lanes 0, P/8, 2P/8 to 7P/8 of each polarization from every word with the valid and
  clean bits set, drops the four LSBs of the magnitudes of the two parts (clamped at 255) and
  forms ``p = re^2 + im^2``.
* The words are counted in windows of 64. The first window of a CMA visit only sets the mean
  ``m`` (the sum of its 512 values per polarization shifted right by 9). Every later window
  sums ``|p - m|`` and ``p`` over its first 63 words, sets a new mean from all 64, and passes
  for a polarization when 32 times the spread sum is below LIMIT times the power sum.
* LIMIT is 17 in 16QAM (a spread of 0.53 of the mean) and 14 in QPSK (0.44).
* The test passes when both polarizations pass in one window, and the verdict holds until
  the sequencer leaves CMA or ``adapt_ctrl_reinit`` is high. Either clears the test, which then
  starts again with a window that only sets the mean.

The earliest pass is at the end of the second window, about 2 x 64 + 6 clocks into CMA. A link
that never passes (a low Es/N0, slow convergence or a start that CMA does not leave) keeps
detection closed and reacquires on the CMA bound.

The limits sit between converged outputs down to a low Es/N0 and outputs that still carry both
polarizations. In a model of the test on random symbols with Gaussian noise (windows of 512
values per polarization, four LSBs dropped), ideal 16QAM reads 0.40, 0.45 at 20 dB, 0.50 at
14.4 dB and 0.53 at about 10.5 dB. With a tenth of the other polarization's power mixed in it
reads 0.55, with a quarter 0.63 and with equal power 0.66. At 14.4 dB one window passes for one
polarization about 95 % of the time at LIMIT 17, against about 62 % at 16. Ideal QPSK reads 0
and 0.42 at 7.33 dB, the Es/N0 of a BER of 1e-2, and QPSK mixed at equal power reads 0.50.
An output still at the half symbol point reads about 0.70. 16QAM below about 10.5 dB and QPSK
below about 7 dB therefore do not pass, and the sequencer does not acquire them.

The unit test drives the test with its own symbols. 16QAM at 14.4 dB passes within 6 windows
and QPSK at 7.33 dB within 4 on seeds 1 to 10, and equal-power mixes of 16QAM and of QPSK never
pass within the CMA bound.

At P = 128 and 16 dB (16QAM, 30 ps DGD, +/-1,600 ps/nm, +/-2.5 GHz, eight fixed SOP pairs and
three noise seeds each), we printed the spread of every window with a temporary trace that kept
the test running through FOE, FRAME and DD. Outputs that carried one polarization each read
0.44 to 0.54 there, and the test passed within two windows of the point where both outputs
settled. Outputs that CMA had not separated read 0.59 to 0.80. On two of the SOPs one output
stayed at 0.63 to 0.75 for 1,700 to 2,100 clocks of CMA and then fell to 0.50 within about 300
clocks, so a pass can come late on a link that then gives right data. The CMA bound leaves room
for it.

Both outputs on one polarization pass the test, because each output alone is a clean signal
and the test takes no correlation between them. Such a link goes on to FOE, where kd_frame
finds the same training on both outputs and kd_adapt reinitializes the Y row (below).

The CMA time depends on the start. The timing loop settles at one of two points T/2 apart,
and at one of them the centre spike samples halfway between symbols, where the output SINR is
about -1 dB. CMA must then move the response by half a symbol, and it leaves that start slowly
because the start is symmetric. The start spike is therefore chosen by the parity measure at
the head of CMA, so this case no longer arises where the power ripple is clear. It still can
near 1.5 symbols of DGD, where the ripple fades. In probe runs of the same-algorithm receiver
from the centre spike at 14.39 dB (seeds 1 to 7, the SINR of both outputs sampled every 512
clocks), every seed started at -0.4 to -1.4 dB, and one output or both were still below 10 dB
1,220 clocks into CMA. At 1,730 clocks both outputs were above 11.5 dB on six seeds, and on
seed 7 one output read 9.4 dB.

With the start measure in the same-algorithm receiver (``--trace --trace``, CMA held 2,048
clocks, 14.39 dB, 0 Hz), every one of seeds 1 to 7 at P = 128 moved the spike to tap 6, and
both outputs read 13.2 to 13.7 dB at clock 500, 119 to 132 clocks after the start load,
against -0.4 to -1.4 dB with the centre spike. At P = 16, where the loop settles with the
centre tap on the symbols, seeds 1 to 8 kept tap 7 and read 12.9 to 13.6 dB at the same
clock.

Detection on outputs that have not converged gives a wrong start. With CMA held for 256 or
512 clocks at 14.35 dB (P = 128, seeds 1 to 7, 2^16 symbols per polarization), the
same-algorithm receiver that starts from the centre spike either reacquired one to six times or
locked with a BER near 0.46 on every seed, and with detection opened 832 clocks into CMA, near
0 dB, it locked on seed 1 with a wrong coarse offset and a BER of 0.46. With the start measure
and the same 256 or 512 clocks it acquired on every seed with no reacquisition, at clock 1,155
or 1,411, and read 1.12e-2 to 1.20e-2 over the symbols that follow. The same-algorithm receiver
has no convergence test and leaves CMA on a fixed time, 2,048 clocks for the accuracy figure.

Reinitialization of the Y row
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

kd_adapt reinitializes the Y row from the X row when kd_frame finds the same training on both
outputs (``frame_adapt_same_pol``) or when its own singularity test fires, and reports it with a
one-clock ``adapt_ctrl_reinit``. The new row starts from the mirror of X and is not yet
converged, so nothing may be taken from it until CMA has settled it. In sequencer mode a reinit
is handled as follows:

* kd_frame returns to SEARCH on the same pulse from FINE, CONFIRM or LOCKED, so no training
  found on the old row is confirmed and a lock on it ends (kd_frame note).
* The first reinit of an attempt seen in CMA, FOE, FRAME or DD sends the sequencer to CMA with
  state time 0. This CMA visit has the bound REINIT_BOUND = 1024 + SF_WORDS (1,152 clocks at
  P = 128). The start spike is not chosen again, so ``start_pick`` and ``start_load`` stay 0
  and ``adapt_run`` is 1 from the first clock. The pulse also restarts the convergence test.
* ``frame_search`` is 0 from the clock after the pulse until the convergence test has passed
  on both outputs. The sequence then goes on as after a first CMA visit through detection, FOE,
  FRAME and DD, so the coarse offset and the lock both come from trainings on converged rows.
  If the test has not passed, CMA ends on REINIT_BOUND with a reacquisition at CD_SCAN.
* A later reinit in the same attempt restarts the convergence test in CMA and keeps the state
  time, so the bound still holds. In FOE, FRAME or DD it is a reacquisition at TIMING, counted
  like a loss of lock.
* A completed acquisition ends the attempt. A reinit in DD after it starts a new acquisition at
  CMA, which clears the state times and ACQ_TOTAL like a reacquisition, but without a
  ``reacquire`` pulse and without a count in REACQS. STATUS.ACQUIRED falls in the next clock.

A loss of timing or frame lock, a command or LOS in the clock of a reinit overrules it, and the
reinit overrules an exit, so no state is left on a report taken in that clock. REINITS counts
every reinit, whatever the sequencer does with it. Adaptation is held in CD_SCAN, TIMING and
LOS_WAIT, so no reinit comes there, and in manual mode the sequencer ignores reinits.

Start and stop
~~~~~~~~~~~~~~

With SEQ_ENABLE at 0 the state is IDLE. When SEQ_ENABLE is 1 in IDLE, the sequencer starts an
acquisition at CD_SCAN and pulses ``reacquire`` in its first clock, so every unit leaves the
state it reached in manual mode and starts from its search state. This launch pulse is not a
reacquisition. REACQS does not count it and IRQ_STATUS.REACQ is not set. A REACQUIRE command in
the launch clock gives the same single pulse, which then counts. When SEQ_ENABLE is 0 in any
other state, the sequencer returns to IDLE in the next clock and the acquisition registers
keep their values. When CD_SCAN_ENABLE is 0 in the pending set and ``scan_forced`` is 0,
CD_SCAN is skipped and the acquisition starts at TIMING, which is then the first state shown.

Reacquisition
~~~~~~~~~~~~~

A reacquisition sends the sequencer to a restart state, pulses ``ctrl_all_seq.reacquire`` in
the first clock of that state, counts one in REACQS and sets IRQ_STATUS.REACQ. Every unit
returns its acquisition state to its start on the pulse. The restart state follows the
cause:

.. list-table::
   :header-rows: 1

   * - cause
     - seen in
     - restart at
   * - bound reached (timeout)
     - CD_SCAN, TIMING, CMA, FOE, FRAME
     - CD_SCAN
   * - ``timing_ctrl_locked`` low
     - CMA, FOE, FRAME, DD (*t* >= 1)
     - TIMING
   * - ``frame_ctrl_locked`` low
     - DD (*t* >= 1)
     - TIMING
   * - a second reinit in the attempt
     - FOE, FRAME, DD
     - TIMING
   * - LOS returns
     - LOS_WAIT
     - CD_SCAN
   * - REACQUIRE command
     - any state but IDLE and LOS_WAIT
     - CD_SCAN

A loss of lock after TIMING shows that the CD in use was right, so the scan is not repeated.
A timeout or a return from LOS restarts from the beginning. CD_SCAN as a restart state is
skipped under the same rule as at the start.

A timeout while CD_SCAN_ENABLE is 0 in the pending set sets ``scan_forced`` in the first clock
of the retry, so the retry runs the scan. This is how a CD register of the wrong sign
recovers. kd_cdcomp uses the scan result while CD_SCAN_ENABLE or ``scan_forced`` is 1.
``scan_forced`` stays set through later locks, reacquisitions and a return to manual mode, and
only the REACQUIRE command (or reset) clears it, in the clock of its pulse. Its value reads
in STATUS.SCAN_FORCED.

While ``ingest_ctrl_los`` is high, in any state but IDLE, the sequencer goes to LOS_WAIT in
the next clock. It has no bound there, ``freeze`` is high and no pulse is issued on entry.
It reacquires in the first clock with ``ingest_ctrl_los`` low and *t* >= 1, so the restart
state is shown in the next clock with the ``reacquire`` pulse and ``freeze`` low together.
Nothing needs a reset. A REACQUIRE command in LOS_WAIT restarts its state time.

When several causes meet in one clock, the first of this list decides the next state:

#. SEQ_ENABLE at 0 (IDLE);
#. ``ingest_ctrl_los`` high (LOS_WAIT);
#. REACQUIRE command (CD_SCAN);
#. loss of timing or frame lock (TIMING);
#. a reinit (CMA, or TIMING for a second one outside CMA);
#. the exit condition of the state (next state);
#. the first missed confirmation of a FOE visit (FOE again, state time 0);
#. the bound (CD_SCAN, with ``scan_forced`` set if the scan is disabled).

Whatever the state, a REACQUIRE command gives one ``reacquire`` pulse in the clock after the
access and clears ``scan_forced``. Combined with a sequencer reacquisition in the same clock
there is still one pulse and one count. In IDLE and LOS_WAIT the command pulses without
changing the state. A command in a clock where ``reacquire`` is already high (the first clock
of a reacquisition or of a launch) joins that pulse. It gives no second pulse and no count,
but the sequencer still restarts as the command requires, and the attempt times clear again. Every
``reacquire`` pulse is therefore exactly one clock long.

Acquisition times
~~~~~~~~~~~~~~~~~

An acquisition starts when the sequencer leaves IDLE, or with the first ``reacquire`` pulse or
return to CMA after a reinit in sequencer mode after the last acquisition completed. It completes at the end of the 256th
clock of DD, and STATUS.ACQUIRED is 1 from the next clock for as long as the sequencer stays
in DD.

Every attempt clears ACQ_CD_SCAN to ACQ_DD. An attempt starts when the sequencer leaves IDLE,
at every ``reacquire`` pulse in sequencer mode and at a reinit in DD after a completion. A return
to CMA within an attempt clears nothing, so the CMA, FOE and FRAME times then hold both visits. While an acquisition runs, each clock in
which state X is shown adds one to ACQ_X, and every clock from the first clock of the
acquisition to its last adds one to ACQ_TOTAL, LOS_WAIT and retries included. After a
completion the registers hold the successful attempt, so ACQ_DD reads 256 and, without a
retry or LOS, ACQ_TOTAL is the sum of the six state times. The clearing takes effect in the
first clock of the attempt, and a read returns it from the second clock on (ACQ_TOTAL returns
0 only when the acquisition starts there).

Manual mode
~~~~~~~~~~~

With SEQ_ENABLE at 0 the MODE bits and ADAPT.FORCE govern the units, as the IDLE row above
shows. ``scan_start`` is pulsed for one clock in two cases:

* in the clock after the launch of a commit that takes CD_SCAN_ENABLE from 0 to 1 in the
  pending set and leaves SEQ_ENABLE at 0 there;
* in the clock after a REACQUIRE command when CD_SCAN_ENABLE is 1 in the pending set.

Collisions
~~~~~~~~~~

* A COMMIT during CD_SCAN does not stop or restart the scan, and a CD value it carries waits
  in kd_cdcomp until the scan ends. The sequencer reads SEQ_ENABLE, CD_SCAN_ENABLE and
  MODE_16QAM from the pending set in the launch clock and acts from the next clock.
* A commit that turns on CD_SCAN_ENABLE in sequencer mode gives no ``scan_start``. The scan
  runs at the next CD_SCAN.
* A commit that turns on SEQ_ENABLE and CD_SCAN_ENABLE together starts the acquisition with a
  single ``scan_start`` in the first clock of CD_SCAN.

Reset values
------------

We chose these reset values for the fields the map leaves open. They are starting points, and
the units that use them define their scale in their own notes. Every unit resets its active
copy to ``kd_regs_pkg::CFG_RESET``, which holds them.

.. list-table::
   :header-rows: 1

   * - field
     - reset
   * - AGC.SHIFT
     - 10
   * - LOS.THRESHOLD
     - 64 (an ADC RMS of 8 LSB if the detector compares mean power per real component)
   * - LOS.COUNT
     - 256 clocks
   * - TIMING.KP_SHIFT, TIMING.KI_SHIFT
     - 6, 8 at P = 128 and 6, 9 at P = 16
   * - ADAPT.MU_CMA, MU_RDE, MU_PILOT, MU_DD, LEAK_SHIFT
     - 4, 4, 2, 3, 15
   * - ADAPT.MU_CMA_TRACK
     - 8
   * - FOE_LOOP.KP_SHIFT, FOE_LOOP.KI_SHIFT
     - 14, 14
   * - LLR.SCALE
     - 0x0100 (1.0)

Reset
-----

Every flop of kd_ctrl that holds control state has the asynchronous reset, the APB flops
included. Two groups have none, and both are data:

* the magnitudes, powers and window sums of the convergence test and its stored spread and
  limit (``kd_ctrl_converge``). The verdict flop is reset, and it reads them only after a whole
  window of clean words, which the reset ``clean_q`` pipeline and the window counter track;
* the contents of the capture RAM and its read data. A read after reset waits for
  ``read_valid_q``, which is reset.

Synthesis and timing
--------------------

``make synth UNITS=kd_ctrl`` (P = 128, slow corner, before placement) gives 52,661 cells and no
failing register path. The worst register path is +576 ps in ``kd_ctrl_seq``. It ran in 77 s
at a peak of 0.84 GB. These figures were taken before the APB flops had their reset and the
wait state after reset was added, and have not been taken again. The change adds no logic
level to a register path, and PREADY now depends on one flop in place of the reset input.

Every path between two submodule ports that crosses the kd_ctrl glue is a wire with no cell
(-106 ps at worst, the sequencer state and MODE_16QAM to two modules each). The worst path from
a module input straight to an output is -139 ps in ``kd_ctrl_counters``, where ``counter_clear``
reaches the 12 counters through one BUFx8 that the timing run puts on the wire. We count that
buffer as part of the wire. Every path with logic left in kd_ctrl starts or ends at a block
port, which gives it the port budget at that end. The worst of them are:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
   * - capture busy to PRDATA
     - +190 ps
   * - staging lock to ``ctrl_adapt_tap_write``
     - +270 ps
   * - tap write block to PSLVERR
     - +280 ps
   * - capture read data valid to PREADY
     - +337 ps
   * - PSEL and PWDATA to the tap window outputs
     - +873 ps and more

The write strobe and the command pulses are registered. Without those flops the staging lock
ran through the decode to the command inputs of the commit, capture, counter and sequencer
modules and to the register file (-369 ps), and the sequencer state ran through the CMA compare
to ``kd_ctrl_converge`` (-171 ps), each between two submodule ports. The read path from PADDR to
PRDATA starts at the decode and read word flops, so reads need no wait state.

Verification
------------

The unit testbench (``dv/unit/kd_ctrl``) drives the APB port and stands in for the data path
(a marker delay of 67 clocks to the MIMO output and 104 to ``demap_ctrl_commit_done``, a frame
counter advancing P symbols per clock, a tap store with one-clock read data). A reference model
written from the register map runs every clock and checks each completed transfer (PREADY,
PSLVERR and PRDATA), every strobe to kd_adapt, the marker, the pending set, ``ctrl_all_seq``
and ``irq``. A separate monitor checks that every marker reaches the MIMO output at a position
below P. Directed sequences cover reset values, access types, every error case, counter
saturation (through CLIPS at 0xFFFF per clock) and clear-wins, hardware set against a
software clear, commits at several frame offsets and before lock, a commit held behind a
commit in flight (configuration A then B, never a mix), a COMMIT in the clock the marker
leaves, the tap window, captures at both tap points, the one-shot trigger and rearm, reads that
meet the end of a capture and a reset in the middle of a transfer. After reset they cover a
register read, a tap read, a capture read and a REACQUIRE command whose setup phase falls in
the last reset clock, a staging write held in its access phase across a reset, and a write set
up in reset and then abandoned. Each of the first five takes one wait state and has its
effect once, and the last has none. The model expects PREADY low in an access clock that
follows a clock without PSEL or in reset.

The symbol stand-in draws from a generator of its own, seeded from the test seed. With the
shared ``$urandom`` stream, the test sequence and the symbol process both drew in the clock
edge in which they resume, in whichever order the simulator chose. That order changes between
builds, so the RTL and the netlist ran different register traffic from one seed (39,461 and
38,932 checked transfers) while both passed.

The model holds its own copy of the sequencer, written from the section above, and compares
``ctrl_all_seq``, ``ctrl_lock_acquired``, STATUS and the acquisition times in every clock. The unit reports are driven
by the sequencer tests:

* a full acquisition in 16QAM with every exit taken, ending with ACQ_DD at 256 and ACQ_TOTAL
  equal to the sum of the state times;
* loss of timing lock and of frame lock in DD, each counted once with IRQ REACQ, and a
  REACQUIRE after lock;
* a timeout in each of CD_SCAN, TIMING, CMA, FOE and FRAME, five counts in REACQS;
* LOS in CMA with the wait and the return to CD_SCAN, and a one-clock LOS after lock;
* a TIMING timeout with the scan disabled, which forces the scan, keeps it through a later loss
  and is cleared by REACQUIRE;
* REACQUIRE in the clock TIMING times out, REACQUIRE in the first clock of a loss
  reacquisition, and a COMMIT during CD_SCAN;
* the launch from manual mode, with one ``reacquire`` pulse and no count in REACQS;
* ``scan_start`` in manual mode on a commit that turns the scan on and on REACQUIRE, and
  SEQ_ENABLE turned off in the middle of an acquisition;
* a reset in CMA with a STATUS read set up in the last reset clock.

The convergence test is driven with its own symbols (ideal 16QAM and QPSK, both with Gaussian
noise, the two polarizations mixed, and zeros). Ideal symbols of the mode must end CMA within
2 x 64 + 16 clocks with detection already reported, and 16QAM at 14.4 dB and QPSK at 7.33 dB
within 6 x 64 + 16 clocks. The others (16QAM with a quarter or half of its power from the other
polarization, zeros, QPSK mixed at equal power, and mixed 16QAM in QPSK mode) must never open
detection and must end CMA on its bound with a reacquisition, in a first visit and after a
reinit. The other sequencer cases run on ideal symbols of the mode, so that CMA passes its test.
The sequencer model takes the test's verdict as one more unit report.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - unit test, P = 16, seeds 1 to 10 (``make unit``)
     - pass, about 40,000 checked transfers, under 5 s each
   * - unit test, P = 128, seed 1 (the same testbench built on ``rtl/kd_p128.f``)
     - pass, 34,766 checked transfers, before the CMA bound, the spread limits and the exit on
       the test alone changed (not run since)
   * - bound checker ``kd_ctrl_checker`` in both runs
     - no failure
   * - SymbiYosys ``kd_ctrl_commit.sby`` (abc pdr), P = 16
     - proved, 30 s with the reset APB flops

The formal properties in ``dv/formal/kd_ctrl_commit_props.sv`` are the commit-atomicity and
APB rules of the checker written as one-expression assertions over helper registers. The
proof starts in reset and assumes only that the marker leaves after it was launched and that
the master keeps the APB4 phase order, with a setup phase before every access phase and an
access phase after every setup phase out of reset. A setup phase or a held access phase in
reset may be abandoned, which the design must survive because it takes nothing in reset. The
wait state after reset is checked both ways: an access phase that follows a clock with PSEL
out of reset completes at once (for registers), and one that does not never completes in its
first clock. The capture RAM and the convergence test are black boxes with free outputs, which keeps the model
small and covers every value they could return. The property that PRDATA is zero outside a
completed read fails within two steps when the read gating drops PWRITE, so the proof does
reach the read path.
