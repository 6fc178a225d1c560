Register map
------------

The registers sit on an APB4 port clocked by ``clk`` and reset by ``rst_n``. Addresses are
byte addresses of 32-bit words, and PADDR[1:0] is ignored. Every transfer completes in its
first access clock (PREADY high), apart from the two wait-state cases given under
"Collisions and ordering". While ``rst_n`` is low PREADY is low. PPROT is ignored.

Access types used below:

* RW: read and write;
* RO: read only, a write gets PSLVERR and has no effect;
* WO: write only, reads return 0 without an error;
* RW1C: writing 1 clears a bit, writing 0 leaves it;
* RWS: read and write staging register, applied to the data path by CMD.COMMIT.

A read returns every register as it was in the clock before the access clock (the setup
clock, or the last wait clock of a transfer held over a reset). Every STATUS bit, every
IRQ_STATUS bit, the monitors, the acquisition times and the counters are therefore one clock
old, and a hardware update in the setup clock is seen only by the next read. The registers
that only software writes (the staging registers and IRQ_MASK) cannot change in a setup clock,
so a read that follows a write always returns the written value.

Bits not listed read 0 and ignore writes. A write must have PSTRB = 4'hF. Any other PSTRB
gets PSLVERR and has no effect. An address not listed gets PSLVERR on read and on write.
A transfer that gets PSLVERR has no effect and reads 0.

Control and status
~~~~~~~~~~~~~~~~~~

ID (0x0000)

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - access
     - reset
     - meaning
   * - ID
     - 31:0
     - RO
     - 0x4B440001
     - block identity and version

PARAM (0x0004)

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - access
     - reset
     - meaning
   * - P
     - 7:0
     - RO
     - P
     - symbols per polarization per clock (16, 32, 64 or 128)
   * - NTAP
     - 15:8
     - RO
     - 15
     - equalizer taps per filter
   * - LATENCY
     - 23:16
     - RO
     - 105
     - tag latency in clocks

CMD (0x0008)

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - access
     - reset
     - meaning
   * - COMMIT
     - 0
     - WO
     - 0
     - apply the staging registers at the next superframe boundary
   * - REACQUIRE
     - 1
     - WO
     - 0
     - start a reacquisition at once and clear STATUS.SCAN_FORCED
   * - CAPTURE_START
     - 2
     - WO
     - 0
     - start a capture at once, restarting a running one
   * - COUNTER_CLEAR
     - 3
     - WO
     - 0
     - clear every counter
   * - CAPTURE_REARM
     - 4
     - WO
     - 0
     - arm the loss-of-lock capture trigger
   * - TAP_LOAD
     - 5
     - WO
     - 0
     - hand the shadow tap set to the equalizer between two words

Command bits are pulses in the access clock and may be combined in one write.

STATUS (0x000C)

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - access
     - reset
     - meaning
   * - COMMIT_PENDING
     - 0
     - RO
     - 0
     - a commit is waiting for its boundary or its marker is still in the data path
   * - STAGING_LOCKED
     - 1
     - RO
     - 0
     - staging writes are refused (a commit waits for launch)
   * - LOS
     - 2
     - RO
     - input
     - loss of signal from kd_ingest
   * - LOCKED
     - 3
     - RO
     - input
     - superframe lock as the output stream shows it, equal to the ``locked`` bit of the beat on
       the port in the same clock
   * - TIMING_LOCKED
     - 4
     - RO
     - input
     - timing loop lock from kd_timing
   * - CAPTURE_BUSY
     - 5
     - RO
     - 0
     - a capture is running
   * - CAPTURE_DONE
     - 6
     - RO
     - 0
     - the last capture completed, cleared by the next start
   * - CAPTURE_ARMED
     - 7
     - RO
     - 1
     - the loss-of-lock trigger is armed
   * - SCAN_BUSY
     - 8
     - RO
     - input
     - the CD scan is running
   * - SCAN_FORCED
     - 9
     - RO
     - 0
     - a sequencer timeout with CD_SCAN_ENABLE at 0 has forced the scan on, until
       CMD.REACQUIRE
   * - ACQUIRED
     - 10
     - RO
     - 0
     - the last acquisition completed and the sequencer is still in DD
   * - SEQ_STATE
     - 14:12
     - RO
     - 0
     - sequencer state (0 IDLE, 1 CD_SCAN, 2 TIMING, 3 CMA, 4 FOE, 5 FRAME, 6 DD,
       7 LOS_WAIT)

IRQ_STATUS (0x0010) and IRQ_MASK (0x0014)

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - access
     - reset
     - sets when
   * - LOS
     - 0
     - RW1C / RW
     - 0 / 0
     - LOS rises
   * - LOCK_LOST
     - 1
     - RW1C / RW
     - 0 / 0
     - kd_frame loses lock, 5 clocks before STATUS.LOCKED falls
   * - LOCK_GAINED
     - 2
     - RW1C / RW
     - 0 / 0
     - STATUS.LOCKED rises (the bit reads 1 from that clock)
   * - REACQ
     - 3
     - RW1C / RW
     - 0 / 0
     - a reacquisition starts
   * - CAPTURE_DONE
     - 4
     - RW1C / RW
     - 0 / 0
     - in the clock after a capture completes
   * - SLIP
     - 5
     - RW1C / RW
     - 0 / 0
     - kd_cpr corrects a cycle slip
   * - SAT
     - 6
     - RW1C / RW
     - 0 / 0
     - any unit reports a saturation
   * - COMMIT_DONE
     - 7
     - RW1C / RW
     - 0 / 0
     - in the clock after COMMIT_PENDING falls

The ``irq`` output is high while any bit is set in both IRQ_STATUS and IRQ_MASK.

Staging registers
~~~~~~~~~~~~~~~~~

MODE (0x0100)

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - access
     - reset
     - meaning
   * - MODE_16QAM
     - 0
     - RWS
     - 0
     - 16QAM, else QPSK
   * - SEQ_ENABLE
     - 1
     - RWS
     - 0
     - run the acquisition sequencer, else manual control by the MODE bits
   * - CD_SCAN_ENABLE
     - 2
     - RWS
     - 0
     - CD from the blind scan, else from CD
   * - TIMING_ENABLE
     - 3
     - RWS
     - 1
     - timing loop on (under the sequencer it also stands still in CD_SCAN)
   * - ADAPT_ENABLE
     - 4
     - RWS
     - 0
     - tap adaptation on
   * - FOE_TRACK_ENABLE
     - 5
     - RWS
     - 0
     - fine frequency tracking on
   * - CPR_ENABLE
     - 6
     - RWS
     - 1
     - carrier phase recovery on
   * - LLR_SCALE_AUTO
     - 7
     - RWS
     - 0
     - LLR scale from the noise estimate, else from LLR
   * - CAPTURE_AT_CPR
     - 8
     - RWS
     - 0
     - capture at the CPR output, else at the MIMO output
   * - DC_ENABLE
     - 9
     - RWS
     - 1
     - DC removal on
   * - AGC_ENABLE
     - 10
     - RWS
     - 1
     - gain control on
   * - IQ_ENABLE
     - 11
     - RWS
     - 1
     - IQ-imbalance correction on

Register reset value 0x00000E48.

Other staging registers

.. list-table::
   :header-rows: 1

   * - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - CD (0x0104)
     - CD_VALUE
     - 15:0
     - RWS
     - 0
     - dispersion to compensate, signed ps/nm
   * - DESKEW (0x0108)
     - XI, XQ, YI, YQ
     - 4:0, 12:8, 20:16, 28:24
     - RWS
     - 0
     - lane delay, signed samples, -8 to +8
   * - IQSKEW (0x010C)
     - XI, XQ, YI, YQ
     - 6:0, 14:8, 22:16, 30:24
     - RWS
     - 0
     - fractional lane delay, signed 1/64 sample, -32 to +32
   * - AGC (0x0110)
     - TARGET
     - 15:0
     - RWS
     - 4096
     - mean power per real component after ingest
   * - AGC (0x0110)
     - SHIFT
     - 19:16
     - RWS
     - 10
     - loop gain shift
   * - LOS (0x0114)
     - THRESHOLD
     - 15:0
     - RWS
     - 64
     - input power below which a clock counts as low
   * - LOS (0x0114)
     - COUNT
     - 31:16
     - RWS
     - 256
     - low clocks in a row before LOS
   * - TIMING (0x0118)
     - KP_SHIFT, KI_SHIFT
     - 3:0, 7:4
     - RWS
     - 6, 8 (6, 9 at P = 16)
     - timing loop gains as shifts
   * - ADAPT (0x011C)
     - MU_CMA, MU_RDE, MU_PILOT, MU_DD
     - 3:0, 7:4, 11:8, 15:12
     - RWS
     - 4, 4, 2, 3
     - step size of each mode as a right shift of the gradient
   * - ADAPT (0x011C)
     - LEAK_SHIFT
     - 19:16
     - RWS
     - 15
     - tap leakage as a right shift
   * - ADAPT (0x011C)
     - COG_SHIFT
     - 23:20
     - RWS
     - 8
     - centre-of-gravity steer gain as a right shift
   * - ADAPT (0x011C)
     - FORCE_MODE, FORCE
     - 25:24, 26
     - RWS
     - 0, 0
     - with FORCE set, FORCE_MODE (0 CMA, 1 RDE, 2 PILOT, 3 DD) replaces the sequencer's mode
   * - ADAPT (0x011C)
     - MU_CMA_TRACK
     - 31:28
     - RWS
     - 8
     - CMA step after the gear shift (kd_adapt note, "CMA gear shift")
   * - FOE (0x0120)
     - INC
     - 23:0
     - RWS
     - 0
     - signed NCO increment per symbol
   * - FOE_LOOP (0x0124)
     - KP_SHIFT, KI_SHIFT
     - 3:0, 7:4
     - RWS
     - 14, 14
     - frequency loop gains as shifts
   * - LLR (0x0128)
     - SCALE
     - 15:0
     - RWS
     - 0x0100
     - unsigned LLR scale, 1.0 = 0x0100
   * - ADAPT_RATE (0x012C)
     - RATE_SHIFT
     - 3:0
     - RWS
     - 13
     - tap rate gain of the pilot and DD updates as a right shift, 0 for a first-order update
       (kd_adapt note, "Tap rate")
   * - ADAPT_RATE (0x012C)
     - RATE_LEAK
     - 7:4
     - RWS
     - 11
     - leak of the tap rate as a right shift

Register reset values: CD, DESKEW, IQSKEW and FOE 0x00000000, AGC 0x000A1000, LOS 0x01000040,
TIMING 0x00000086 (0x00000096 at P = 16), ADAPT 0x808F3244, FOE_LOOP 0x000000EE, LLR 0x00000100, ADAPT_RATE 0x000000BD. Out-of-range
DESKEW and IQSKEW values are stored as written.

Monitors
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - access
     - meaning
   * - CD_IN_USE (0x0200)
     - 15:0
     - RO
     - CD applied by kd_cdcomp, signed ps/nm
   * - CD_SCAN_RESULT (0x0204)
     - 15:0
     - RO
     - result of the last CD scan, signed ps/nm
   * - FOE_INC_MON (0x0208)
     - 23:0
     - RO
     - NCO increment in use, signed
   * - SNR_X (0x020C)
     - 15:0
     - RO
     - Es/N0 of polarization X as a linear ratio in Q10.6 (``10 log10(v / 64)`` dB), 0 until
       the first estimate, updated once per superframe
   * - SNR_Y (0x0210)
     - 15:0
     - RO
     - the same for polarization Y
   * - DGD (0x0214)
     - 15:0
     - RO
     - differential group delay estimated from the taps in use, unsigned, in 0.1 ps at the
       symbol rate of the build (P x 384 MHz), 0 from reset until the first estimate. Range
       and update rule are in the kd_dgd note
   * - CLKCTL (0x0218)
     - 15:0
     - RO
     - ``clkctl_word``, signed
   * - SF_POS (0x021C)
     - 13:0, 16
     - RO
     - superframe position of lane 0 at the MIMO output, and its valid bit

Monitors show their source as it was in the clock before the access clock. Signed fields are
not sign-extended.

Acquisition times
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - access
     - reset
     - meaning
   * - ACQ_CD_SCAN (0x0240)
     - 15:0
     - RO
     - 0
     - clocks in CD_SCAN in the current or last acquisition attempt
   * - ACQ_TIMING (0x0244)
     - 15:0
     - RO
     - 0
     - clocks in TIMING, likewise
   * - ACQ_CMA (0x0248)
     - 15:0
     - RO
     - 0
     - clocks in CMA, likewise
   * - ACQ_FOE (0x024C)
     - 15:0
     - RO
     - 0
     - clocks in FOE, likewise
   * - ACQ_FRAME (0x0250)
     - 15:0
     - RO
     - 0
     - clocks in FRAME, likewise
   * - ACQ_DD (0x0254)
     - 15:0
     - RO
     - 0
     - clocks in DD up to completion, 256 once complete
   * - ACQ_TOTAL (0x0258)
     - 31:0
     - RO
     - 0
     - clocks from the start of the current or last acquisition to its completion, retries
       and LOS waits included, saturating at 0xFFFFFFFF

Every attempt (leaving IDLE, a ``reacquire`` pulse in sequencer mode, or a reinit in DD after a
completion) clears the six state times, which then count the clocks their state is shown in
STATUS.SEQ_STATE. ACQ_TOTAL clears when an acquisition starts (leaving IDLE, or the first
``reacquire`` pulse or reinit in DD in sequencer mode after a completion). A read in the second clock of an attempt is the first to return the
cleared value. All
seven hold their values in manual mode and after completion. The acquisition sequencer
section of the kd_ctrl note gives the bounds, exits and restart rules.

Counters
~~~~~~~~

All counters are RO, 32 bits, reset 0, saturate at 0xFFFFFFFF and clear on CMD.COUNTER_CLEAR.

.. list-table::
   :header-rows: 1

   * - register
     - counts
   * - SLIPS (0x0300)
     - cycle slips corrected by kd_cpr (the per-clock count is added)
   * - REINITS (0x0304)
     - singularity reinitializations in kd_adapt
   * - REACQS (0x0308)
     - reacquisitions, by command or by the sequencer (the launch from manual mode is not one)
   * - CLIPS (0x030C)
     - ADC samples at full scale (the per-clock count is added)
   * - LOCK_LOSSES (0x0310)
     - superframe lock losses
   * - SAT_INGEST to SAT_CPR (0x0320 to 0x0338)
     - words with a saturation event in kd_ingest, kd_cdcomp, kd_timing, kd_mimo, kd_adapt,
       kd_foe and kd_cpr, in that address order

Address 0x033C is reserved. It is decoded as a read-only register, so a read returns 0 without
an error and a write gets PSLVERR. kd_demap has no saturation counter, because its only clip
(the LLR clip to 31) is normal operation and every other value is sized to its range.

Windows
~~~~~~~

.. list-table::
   :header-rows: 1

   * - window
     - address
     - access
     - word layout
   * - TAP[i], i = 0 to 59
     - 0x1000 + 4i
     - RW
     - RE 11:0, IM 27:16, both signed Q1.10
   * - CAPTURE[j], j = 0 to 8191
     - 0x8000 + 4j
     - RO
     - RE 12:0, IM 28:16, both signed

The tap index is i = (out_pol · 2 + in_pol) · 15 + tap. Tap writes go to the shadow set in
kd_adapt and CMD.TAP_LOAD hands the whole shadow set to the equalizer. Tap reads return the
set in use. Both sets reset to a centre spike, 0x400 (1.0) on tap 7 of XX and YY (indices
7 and 52), and zero elsewhere. In sequencer mode with ADAPT_ENABLE at 1, the start of CMA can
hand the equalizer the shadow set moved one tap towards tap 0 (the spike on tap 6), as the
start-spike section of the kd_adapt note describes. The shadow set itself is not changed. The
capture index is j = 2 · symbol +
pol, where symbol 0 is the first captured symbol.

Collisions and ordering
~~~~~~~~~~~~~~~~~~~~~~~

* Hardware set against software clear: an IRQ_STATUS bit that is set by its event in the
  clock of a write-one-to-clear stays set.
* Counter increment against clear: the clear wins and the increment of that clock is lost.
* Capture-window read during a capture: PSLVERR, no data. A read whose setup clock carries the
  last capture write gets one wait state and then the new data.
* COMMIT against a boundary: the marker of a COMMIT accepted in clock c is launched at the
  first boundary launch clock at or after c + 2. A COMMIT while COMMIT_PENDING is 1 joins a commit that has not launched yet, or is
  held for the first boundary after the marker in flight has left, and STAGING_LOCKED is 1
  until the held commit launches.
* Staging write while STAGING_LOCKED is 1: PSLVERR and no effect. The pending set is never a
  mixture of two staging states.
* Staging write in the launch clock of a commit: accepted, and not part of that launch. It
  waits in staging for the next commit.
* Tap write while ADAPT_ENABLE is 1 in the pending set or in the set in use: PSLVERR and no
  effect.
* CAPTURE_START during a running capture or while software reads the buffer: the capture
  restarts, and later reads get PSLVERR until it completes.
* Loss of lock during a capture: ignored. After any completed capture the loss-of-lock trigger
  stays disarmed until CMD.CAPTURE_REARM. A rearm in the clock a capture completes wins.
* Any transfer whose setup clock was in reset: one wait state, then the normal response and
  effect.
* CMD.REACQUIRE in the clock a sequencer timeout, loss of lock or LOS return fires: one
  ``reacquire`` pulse, REACQS counts one, SCAN_FORCED is cleared (the command wins over the
  set by the timeout) and the sequencer restarts at CD_SCAN, or at TIMING when
  CD_SCAN_ENABLE is 0.
* CMD.REACQUIRE in the clock after any reacquisition started (its pulse is high): no second
  pulse and no count. SCAN_FORCED is cleared and the sequencer restarts as for any command.
* CMD.REACQUIRE during LOS: one pulse and count, SCAN_FORCED cleared, the sequencer stays in
  LOS_WAIT and reacquires again when the signal returns.
* CMD.REACQUIRE against LOS rising in the same clock: LOS_WAIT, and the command still gives
  its pulse.
* State exit against the bound in the state's last clock: the exit wins. Loss of lock against
  an exit or the bound: the loss wins.
* COMMIT during CD_SCAN: the scan is neither stopped nor restarted. A committed CD_VALUE waits
  in kd_cdcomp until the scan ends. The sequencer takes SEQ_ENABLE, CD_SCAN_ENABLE and
  MODE_16QAM from the pending set one clock after the launch.
* COMMIT turning CD_SCAN_ENABLE on: in manual mode ``scan_start`` pulses one clock after the
  launch. In sequencer mode there is no pulse, and the scan runs at the next CD_SCAN.
* COMMIT turning SEQ_ENABLE off during an acquisition: IDLE one clock after the launch, the
  acquisition times hold, SCAN_FORCED is kept.
