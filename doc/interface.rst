Interface specification
=======================

Kiama-DSP is the receive equalizer and carrier-recovery block of a dual-polarization coherent
receiver. It takes four 8-bit ADC lanes at 5/4 samples per symbol and hands max-log soft bits
to the FEC, at P symbols per polarization per clock. Everything runs on one clock, ``clk``, at
384 MHz. The sampling clock is steered by the block's own timing loop, so every input word of S
samples per lane holds exactly P symbols per polarization, and every output beat carries exactly
P symbols per polarization.

The shipped build has P = 128 (S = 160). The reduced build has P = 16 (S = 20) and is used for
fast tests and per-unit layout. Every rate of the signal scales with P, because the clock stays
at 384 MHz: the symbol rate is P x 384 MHz (49.152 GBd at P = 128) and the sample rate is
5/4 of it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock. APB PCLK is ``clk``.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously and released through a two-flop
       synchronizer. APB PRESETn is ``rst_n``.
   * - ``adc_valid``
     - in
     - 1
     - The ADC word of this clock is valid.
   * - ``adc_tag``
     - in
     - 1
     - Latency tag, carried to ``m_axis_tuser``.
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - S x 8
     - Signed samples of the four lanes. Sample 0 (bits 7:0) is the earliest.
   * - ``clkctl_word``
     - out
     - 16
     - Signed frequency-control word to the sampling-clock synthesizer, every clock. Zero in
       reset.
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat valid. There is no TREADY.
   * - ``m_axis_tdata``
     - out
     - 2 x P x 24
     - Soft bits, four 6-bit LLRs per symbol.
   * - ``m_axis_tuser``
     - out
     - 2P + 2
     - Superframe start and known-symbol flags per lane, ``locked`` and the tag.
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``,
       ``pprot[2:0]``
     - in
     -
     - APB4 requester signals.
   * - ``pready``, ``prdata[31:0]``, ``pslverr``
     - out
     -
     - APB4 completer signals.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS & IRQ_MASK``.

Clock and reset
---------------

There is one clock domain, so the reset of a domain is the reset of the whole block. When
``rst_n`` falls, in mid-traffic or not, every control register, every sideband bit, the loop
states and all configuration return to their reset values at once. Data registers of the path
are not reset, but their contents never reach the output, because the valid bits travelling
beside them are cleared.

While the synchronized reset is asserted:

- ``m_axis_tvalid`` is low and ``m_axis_tuser`` is zero.
- ADC words are ignored. The synchronizer releases the reset at the second rising edge of
  ``clk`` after ``rst_n`` rises, and the first word taken is the one sampled at the third.
- ``pready`` is low, and nothing of an APB transfer is taken. A transfer whose setup phase
  falls in reset is served from its access phase alone. Its first access cycle after the
  release is a wait state, and it completes in the second cycle after the release with its
  normal effect. This holds for an access phase held across the reset as well. A transfer whose
  setup phase is in the first cycle after the release, or later, completes with zero wait
  states.
- ``clkctl_word`` is zero.

After the release the first output beat that carries data is the one for the first accepted
ADC word, L clocks later. Tags that entered before or during reset never come out.

ADC interface
-------------

The ADC word of a clock is taken when ``adc_valid`` is high. A word with ``adc_valid`` low is
processed as zeros, its output beat has TVALID low, and its neighbours that depend on it through
filter history leave as erasures (zero LLRs) with TVALID high. Loops, estimators and adaptation
hold on every word that is not clean. The NCO of kd_foe keeps turning through invalid words. If
the carrier moves more than about an eighth of a turn against it during a run of them, the phase
search resumes a quarter turn off, and its LLRs are confident and wrong until the pilots correct
the turn (kd_cpr note, Pilot slip correction). SLIPS counts the correction.

A sample at +127 or -128 counts as a clip. Clips are an input event, counted in ``CLIPS``, and
are not an internal saturation.

Test signals have an RMS of about 30 LSB per lane. The specified input range for the saturation
invariant is a framed signal with an RMS between 15 and 45 LSB per lane and no more than one clip
in 10^4 samples. Noise alone at that level is outside it, because the timing loop then has no
lock point. It can walk until ``clkctl_word`` reaches its limit, and SAT_TIMING counts there.

Output stream
-------------

The output follows AXI4-Stream with no TREADY, which the protocol treats as always high. The
FEC must accept every beat. The block cannot hold a beat back, because it has no elastic buffer
and dropping a beat would lose a tag.

TVALID is high exactly when the ADC word of L clocks earlier was valid, in every mode and
acquisition state. The ``locked`` bit tells the FEC when the LLRs mean something.

.. list-table:: TDATA layout
   :header-rows: 1

   * - Bits
     - Content
   * - ``24j+23 : 24j``
     - Symbol j of polarization X, j = 0 .. P-1, lane 0 earliest
   * - ``24(P+j)+23 : 24(P+j)``
     - Symbol j of polarization Y
   * - ``6k+5 : 6k`` within a symbol
     - LLR slot k

.. list-table:: LLR slots
   :header-rows: 1

   * - Slot
     - Bit
     - 16QAM
     - QPSK
   * - 0
     - c0
     - I sign
     - I sign
   * - 1
     - c1
     - Q sign
     - Q sign
   * - 2
     - c2
     - I magnitude
     - zero
   * - 3
     - c3
     - Q magnitude
     - zero

The mapping is Gray per dimension. The I level of a symbol is ``(1 - 2 c0)(1 + 2 c2)`` and the
Q level is ``(1 - 2 c1)(1 + 2 c3)`` in 16QAM, and ``1 - 2 c0`` and ``1 - 2 c1`` in QPSK.

An LLR is ``ln(P(c = 0) / P(c = 1))`` in max-log form, so a positive value means that the bit is
more likely 0. LLRs are 6-bit two's complement, saturated symmetrically to the range -31 to +31,
so -32 never appears. Zero is an erasure. The scale is the LLR register (1.0 is 0x0100), or the
noise-based scale that kd_frame computes from the pilots and training when MODE.LLR_SCALE_AUTO
is 1. The exact scaling of each slot is
given in the kd_demap unit note.

.. list-table:: TUSER layout
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - ``P-1 : 0``
     - ``sf_start``
     - Lane j holds superframe symbol 0
   * - ``2P-1 : P``
     - ``known``
     - Lane j holds a training or pilot symbol
   * - ``2P``
     - ``locked``
     - Superframe lock, with every setting of that lock applied to this word
   * - ``2P+1``
     - ``tag``
     - The tag of the ADC word of L clocks earlier

The flags describe polarization X. Both polarizations share the superframe timing after the
symbol aligner, so the flags hold for Y as well.

Lock indication
---------------

Lock brings several settings into the path: the symbol aligner, the coarse frequency offset, the
polarization swap and conjugation, and the initial quadrant of the phase search. The initial
quadrant comes last, because kd_frame measures it on the first clean training that reaches the
phase-search output after lock. Until it is applied, a polarization can be turned by a multiple
of 90 degrees, which makes about half of its bits wrong. A quarter-turn slip of the phase search
in the clocks between that training and the quadrant is kept, and an equalizer that is still
converging slips more often than a settled one.

We therefore hold the ``locked`` bit low until the pilots after the initial quadrant have shown
the phase of both polarizations to be right. kd_cpr measures every pilot against its known
symbol (kd_cpr note, Pilot slip correction), and the lock waits for a run of pilots:

- The run counts the pilots of the words that carry the initial quadrant. It is complete when
  each polarization has had ``LOCK_PILOTS`` pilots measured with no slip correction and with at
  most ``LOCK_WRONG_MAX`` of them off their known symbol.
- A correction on either polarization, or one wrong pilot more than ``LOCK_WRONG_MAX``, starts
  the run again from zero.
- With the sequencer running, the run counts from the clock STATUS.ACQUIRED is set on, which is
  DD state time 256, and earlier pilots do not count. The port's lock therefore rises about one
  run (128 clocks at P = 128) after ACQUIRED when no correction breaks the run. In manual
  operation (MODE.SEQ_ENABLE at 0) the run counts from the initial quadrant on.

.. list-table:: Pilot run
   :header-rows: 1

   * - P
     - ``LOCK_PILOTS`` per polarization
     - ``LOCK_WRONG_MAX``
     - Clocks of pilots at least
   * - 16
     - 64
     - 4
     - 256
   * - 128
     - 256
     - 16
     - 128

In general ``LOCK_PILOTS`` is the smaller of 4P and 256, and ``LOCK_WRONG_MAX`` is a sixteenth of
it. The rules at the port are:

- The first beat with ``locked`` high after a lock is the beat that reaches the kd_demap input
  in the clock after the run is complete. The last pilot of the run is in a word at most six
  words behind it, so the run covers every word from the initial quadrant to that beat. Every
  earlier beat leaves with ``locked`` low.
- The LLRs of the first beat with ``locked`` high and of every later clean beat with ``locked``
  high are meaningful. A slip of the phase search in lock is corrected at the pilots, and the
  symbols it turns until then are bounded in the kd_cpr note (Pilot slip correction). Such a
  slip does not lower ``locked``.
- From the first beat with ``locked`` high, every beat has ``locked`` high until lock ends.
- Lock ends when kd_frame loses lock (the fourth missed training, the second bad pilot group in
  a row, or a reinitialization of the Y row), on a reacquisition, or when the sequencer is started (MODE.SEQ_ENABLE taking
  effect). ``locked`` is low from the first word that reaches kd_demap after that clock. The
  words already past that point, at most 6 beats, still leave with ``locked``
  high. A link that goes bad is only found after its trainings or pilots fail, so beats before a
  loss of lock can carry errors. The next lock waits for a run of its own.
- With MODE.LLR_SCALE_AUTO at 1, the scale that was in use before kd_frame's lock (0x0100 after
  reset) stays until the first noise estimate of the new frame lock takes effect at a superframe
  start. With the sequencer the new scale can be in use before ``locked`` rises. The signs of
  the LLRs do not depend on the scale.

STATUS.LOCKED reads the ``locked`` bit of the beat on the output port in the same clock, so it
rises and falls with the stream. IRQ_STATUS.LOCK_GAINED is set in the clock STATUS.LOCKED rises.
IRQ_STATUS.LOCK_LOST and the LOCK_LOSSES counter are set when kd_frame loses lock, which is 5
clocks before STATUS.LOCKED falls. A reacquisition or the start of the sequencer clears lock
without LOCK_LOST.

The sequencer works from kd_frame's own lock, which comes before the output lock. With the
sequencer running, SEQ_STATE reads DD and STATUS.ACQUIRED is set before STATUS.LOCKED rises,
which is at least 384 clocks plus the length of the run after ACQUIRED (512 clocks at P = 128,
640 at P = 16), and later whenever the run starts again.

Latency
-------

The latency L is 105 clocks at every P, in every mode, CD setting and acquisition state: a tag
that is high in input clock n is high on ``m_axis_tuser`` in clock n + 105. The specification's
limit is 120 clocks (312.5 ns). No stage is ever bypassed, so the figure holds by construction
and every top-level test measures it.

.. list-table:: Path depth
   :header-rows: 1

   * - Unit
     - Clocks
   * - kd_ingest
     - 12
   * - kd_cdcomp
     - 30
   * - kd_timing
     - 16
   * - kd_mimo
     - 9
   * - kd_foe
     - 6
   * - kd_cpr
     - 26
   * - kd_demap
     - 5
   * - output register
     - 1
   * - total
     - 105

The data itself is delayed by the filters' group delays as well, which are fixed and do not
depend on CD (the overlap-save filter is zero phase). The testbench finds the symbol alignment
from the superframe start flag and does not rely on a group-delay figure.

Framing
-------

A superframe has 16,384 symbols per polarization, which is 128 words at P = 128 and 1,024 words
at P = 16. It starts on any lane.

- Symbols 0 to 255 are training: two identical halves of 128 QPSK symbols, with different
  sequences on X and Y.
- Symbol s, for s of 256 or more, is a QPSK pilot when s mod 64 is 0. There are 252 pilots,
  and the pilot sequence is the same in every superframe.
- Every other symbol carries data in the configured modulation.

Known symbols come from the PRBS15 generator x^15 + x^14 + 1. The state s is 15 bits, and each
step computes ``b = s[14] xor s[13]``, shifts ``s = (s << 1 | b) mod 2^15`` and outputs b. A
known symbol takes two successive output bits, c0 then c1.

.. list-table:: Known-symbol seeds
   :header-rows: 1

   * - Sequence
     - Seed
     - Symbols
   * - Training X
     - 0x4E37
     - 128, sent twice
   * - Training Y
     - 0x2A5A
     - 128, sent twice
   * - Pilots X
     - 0x1D0F
     - 252
   * - Pilots Y
     - 0x6B3C
     - 252

In QPSK mode a known symbol is the QPSK point ``(1 - 2 c0, 1 - 2 c1)``, at the same power as
data. In 16QAM mode it is the corner point ``3 (1 - 2 c0, 1 - 2 c1)`` of the 16QAM grid, which is
1.8 times the mean data power. Corner points keep the 16QAM phase search at the true angle inside
the training sequence, where a QPSK point at mean power would pull it 26.6 degrees off.

Data symbols in the testbench come from an independent PRBS31 (x^31 + x^28 + 1) per
polarization. The block does not depend on the data pattern.

Clock control
-------------

``clkctl_word`` is a signed frequency-control word. The synthesizer, which is a testbench model
of the analog PLL, sets the sample period of clock n to

``Ts(n) = Ts0 (1 + f0 - w(n - 2) 2^-24)``

where w is the word driven two clocks earlier, Ts0 is the nominal sample period and f0 is the
initial frequency error of the sampling clock. A positive word therefore raises the sampling
frequency. One LSB is 0.0596 ppm and the pull range is +/-1,953 ppm. The synthesizer always
delivers exactly S samples per lane per clock. Unless a test states otherwise, f0 is +20 ppm and
the initial sampling phase is 0.3 of a sample.

The timing loop must lock within the TIMING bound of 512 clocks from +20 ppm and 0.3 sample and
from -20 ppm and -0.3 sample, the only starts that have been run. From other initial phases the
bound is not established, and a start that reaches it sends the sequencer to a retry from
CD_SCAN. The acquisition target has been measured from 0.3 sample only.

Chromatic dispersion
--------------------

The CD register holds the accumulated dispersion D of the link in ps/nm. A channel with
dispersion D multiplies the field spectrum by ``exp(+j K D f^2)``, with
``K = pi lambda^2 / c``, lambda = 1550 nm and c = 299,792,458 m/s, and kd_cdcomp multiplies
bin k by ``exp(-j K D f_k^2)``. The bin frequency f_k is k x 240 MHz for k < N/2 and
(k - N) x 240 MHz otherwise, because the sample rate is S x 384 MHz at every P. The
specification's range is +/-1,600 ps/nm at P = 128. At P = 16 the same register value spreads
the pulse over one eighth of the samples, so reduced-build tests use larger values.

.. include:: units/kd_ctrl_regmap.rst

Monitor accuracy
~~~~~~~~~~~~~~~~

CD_IN_USE, CLKCTL, SF_POS and the counters are exact. SNR_X and SNR_Y have the tolerance of the
kd_frame note. FOE_INC_MON is an estimate of the link, and it is held to the tolerance below against
its true value. CD_SCAN_RESULT and DGD are estimates with no stated tolerance.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Monitor
     - Tolerance
     - Condition
   * - FOE_INC_MON
     - ``3.7 x 2^(-KI_SHIFT/2) x sigma_e + 3e-4`` rad per symbol, with ``sigma_e`` from the
       table below
     - Constant offset, frequency tracking on, at least ``16 x 2^KI_SHIFT`` clean words after
       the last coarse load, reacquire or start of tracking
   * - CD_SCAN_RESULT
     - None
     - After a completed scan
   * - DGD
     - None
     - Meaningful for DGD up to 1.475 T (30 ps at P = 128), taps adapted under DD, read at least
       1,680 clocks after adaptation enters DD

FOE_INC_MON is derived from the kd_foe note as follows:

- The loop integrates the frequency error, so a constant offset leaves no standing error. One NCO
  step (3.7e-7 rad per symbol) is far below the tolerance.
- Run with the loop rules of the note and an estimate delay of 25 clocks, a white estimate error
  of RMS ``sigma_e`` leaves an increment error of RMS ``g x 2^(-KI_SHIFT/2) x sigma_e``, where g
  is 0.92 at KI_SHIFT 8, 0.88 at 10 and 0.87 at 12. The tolerance is four times the largest.
- After ``16 x 2^KI_SHIFT`` updates the step response of the same loop stays below 4e-4 of its
  initial error. That is at most 3e-4 rad per symbol for any error inside the estimator's range
  of pi/4.
- ``sigma_e`` is the RMS scatter of one estimate of the note's estimator (16 symbols per
  polarization and the one before, both polarizations), evaluated in double precision on
  AWGN over 200,000 estimates. Equalizer ISI counts as noise, so static matched-filter taps
  (EVM -24.7 dB) turn 15 dB into 14.5 dB.

``make tolerance`` prints the loop gains, the step residual and the table below.

.. list-table:: Scatter of one frequency estimate
   :header-rows: 1

   * - Es/N0 (dB)
     - 8
     - 11
     - 14
     - 14.5
     - 15
     - 20
   * - QPSK ``sigma_e`` (rad per symbol)
     - 0.193
     - 0.063
     - 0.026
     - 0.023
     - 0.020
     - 0.0069
   * - 16QAM ``sigma_e`` (rad per symbol)
     - 0.40
     - 0.37
     - 0.34
     - 0.33
     - 0.33
     - 0.31

The 16QAM figures agree with the kd_foe note's expectation of about 0.3 rad per symbol. They are
dominated by the fourth-power pattern noise of 16QAM, so in 16QAM the tolerance is loose (0.020
rad per symbol at KI_SHIFT 12).

CD_SCAN_RESULT is the scan's best hypothesis after its fine step. The kd_cdcomp note estimates
its error at P = 128 as an RMS of 76 ps/nm and a largest error of 187 ps/nm at 15 dB over 30
runs. With DGD, a random SOP and a carrier offset the error is larger, and single acquisitions
have read more than 200 ps/nm off. At P = 16 the scan metric changes by a few per cent across
the whole range, and the result says nothing about the fibre. The register therefore carries no
tolerance. The tests require that CD_IN_USE equals CD_SCAN_RESULT while the scan is in use, and
the P = 128 acquisition tests compare it with the channel against a limit of their own.

DGD is computed from the adapted taps, which are not an exact inverse of the channel, so the
register estimates the link without a bound on its error. On the adapt_dgd channel the design
read 0.006 T off at P = 16 and 0.015 T off at P = 128 under DD (Verification, Results in detail).
The tests compare it with the channel against a limit of their own, 0.025 T, which is the kd_dgd
note's limit for the engine against the DGD that a tap set was built for. The register lags the
taps by up to two runs of the engine (1,636 clocks), and the taps lag the mode by the update
delay of 44 clocks, hence the 1,680 clocks. In sequencer mode adaptation enters DD at DD state
time 128. Under CMA the 16QAM taps never come to rest, and 1 to 2 % of the double-precision
receiver's estimates lie outside 0.025 T.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Response
   * - ``adc_valid`` low
     - Word processed as zeros, TVALID low on its beat, spoiled neighbours leave as erasures,
       loops and estimators hold
   * - ADC sample at full scale
     - ``CLIPS`` counts it, no other effect
   * - Internal overflow
     - The value saturates and the unit's saturation counter (SAT_INGEST to SAT_CPR) counts the
       word. kd_demap cannot overflow, and its LLR clip to 31 is not counted.
   * - Loss of signal
     - ``STATUS.LOS``, IRQ bit LOS, loops frozen. In sequencer mode the sequencer waits in
       LOS_WAIT and reacquires when the signal returns.
   * - Frame loss of lock
     - ``LOCK_LOSSES`` counts it, IRQ bit LOCK_LOST, a one-shot capture starts if armed. In
       sequencer mode it also starts a reacquisition
   * - Sequencer timeout
     - Reacquisition, counted in REACQS, IRQ bit REACQ
   * - Both equalizer outputs on one polarization
     - kd_adapt reinitializes the Y row, counted in REINITS. kd_frame searches again, and a lock
       ends with LOCK_LOST. In sequencer mode the sequencer returns to CMA and goes on only once
       both rows have passed the convergence test, and reacquires if they have not passed it
       within the CMA bound (kd_ctrl note, Reinitialization of the Y row)
   * - APB unmapped address, write to a read-only register, partial write
     - PSLVERR, no effect
   * - Staging write while ``STAGING_LOCKED``
     - PSLVERR, no effect
   * - Capture-window read while a capture runs
     - PSLVERR, PRDATA zero
