Microarchitecture
=================

The data path is one straight pipeline from the ADC lanes to the output register. Every unit
takes one word per clock and emits one word per clock, and every unit has a fixed depth, so
the path has no elastic buffer and no stall. kd_adapt, kd_frame and kd_ctrl sit beside the path.
They read words off it and feed coefficients, taps, positions and configuration back, but never
add a cycle to it.

.. code-block:: text

   ADC lanes
      |
   kd_ingest -> kd_cdcomp -> kd_timing -> kd_mimo -> kd_foe -> kd_cpr -> kd_demap -> output
   deskew,      overlap-save  TED, loop,   2x2 x 15   NCO        blind     max-log     register
   DC, AGC,     FFT, CD,      8/5 resamp,  taps,      derotate   phase     LLRs
   IQ, skew     IFFT          Farrow       aligner               search
                    ^   bins      |  clkctl_word        ^    |       |          ^
                    |   metric    v                     |    v       v          |
                    +------------ kd_adapt (taps) ------+  kd_frame (position, lock, swap)
                                      kd_ctrl (APB, staging, commit, monitors, capture)

Sizes
-----

We call the symbols per polarization per clock P. The samples per lane per clock are
S = 5P/4, the overlap-save block has N = 2P points and the overlap is N - S. Every unit is
written for P in {16, 32, 64, 128}. The shipped build has P = 128, and the reduced build has
P = 16. All sizes, widths and depths are in ``kd_pkg``.

.. list-table:: Word formats
   :header-rows: 1

   * - Point
     - Format
   * - ADC input
     - 4 lanes x S x 8-bit signed
   * - ingest, cdcomp, timing outputs
     - 2 polarizations x complex 10-bit (``kd_smp_t``). The AGC target is a mean power of 4096
       per real component (RMS 64 LSB).
   * - compensated bins to the TED
     - 2 x N x complex 12-bit (``kd_bin_t``)
   * - timing output
     - 2 x 2P T/2 samples, complex 10-bit
   * - MIMO output on
     - 2 x P symbols, complex 13-bit (``kd_sym_t``, ``SYM_W``), each component within
       +/-3,761 and the magnitude at most 4,073 at the MIMO output. Decisions lie on +/-256 and
       +/-768 (16QAM) or +/-512 (QPSK).
   * - taps
     - complex 12-bit, 1.0 = 1024

Sideband
--------

Every data register has a sideband register beside it (``kd_sb_t``). Sideband registers are
reset and data registers are not, so nothing unknown reaches a loop or the output after reset.
Per-word flags that travel with the data (saturation, clip counts) count as data and are read
only with the reset valid or clean bit of their word. The RAM wrappers have no reset, because
their contents, read data and the row select of a tiled read are data of the words or symbols
stored in them. TDATA of the output register is data beside the reset TVALID and TUSER.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - The ADC word was valid
   * - ``clean``
     - Every ADC word this word depends on was valid
   * - ``tag``
     - Latency tag
   * - ``commit``
     - Configuration marker
   * - ``pos_valid``, ``pos``
     - Superframe position of lane 0, stamped at the MIMO output

A stage with history (deskew, fractional skew, overlap, resampler, Farrow, MIMO, phase-search
window) ANDs the clean bits of every word it used. No estimator, loop or adaptation updates on a
word that is not clean, and kd_demap sends zero LLRs for it. TVALID always follows the word's own
valid bit, so a spoiled neighbour of an invalid word leaves as an erasure with TVALID high.

Clamps along the symbol path
----------------------------

Only one clamp on the symbol path can act, the one at the kd_mimo output. Every unit after it
works in the symbol word of ``SYM_W`` = 13 bits per component and saturates only at the rails of
that word (-4096 and +4095), which a symbol that passed the clamp cannot reach.

- kd_mimo passes a symbol inside the square of +/-``SYM_CLAMP`` = 2,880 (45/64 of the rail) or
  inside the regular octagon inscribed in the circle of radius 4,073 (components within 3,761,
  ``|re| + |im|`` within 5,319), and clamps each component of any other symbol to 2,880. A
  symbol then has a magnitude of at most 4,073.
- kd_foe rotates with its table (1.0 = 2048) and rounds once. That grows a magnitude by at most
  0.035 % plus 0.71 LSB, to 4,075.
- kd_cpr rotates with its tables (1.0 = 1024), by at most 0.07 % plus 0.71 LSB per rotation. The
  output rotation gives at most 4,079, and the coarse and fine search rotations at most 4,083.
- kd_demap conjugates and negates in 14 bits.

A unit that adds a rotation, a gain or a sum to the path must recheck this bound, and a change of
``SYM_W`` moves ``SYM_CLAMP`` and the octagon with it. The octagon's faces lie 7.35 standard
deviations above the output RMS of 512 per component that unit taps give at the AGC target. That
is the headroom the CD scan needs, because the reset spike stays in use through the scan and a
hypothesis far from the link's CD leaves a signal close to Gaussian (kd_mimo note, saturation
event). The largest symbol seen at the top level with a compensated signal, 2,069 in magnitude
with static taps at the wrong T/2 position, lies inside the square.

Side consumers of the symbols keep their own ranges, and their limits are not saturation events:
kd_frame quantizes to ``z / 64`` and saturates to 6 bits, the kd_foe estimator clips its scaled
products to 12 bits, and kd_adapt clamps its errors and its turned symbols to 12 bits, each as
its note gives.

Depth budget
------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Budget
     - Built
   * - kd_ingest
     - 12
     - 12
   * - kd_cdcomp
     - 30
     - 30
   * - kd_timing
     - 16
     - 16
   * - kd_mimo
     - 9
     - 9
   * - kd_foe
     - 6
     - 6
   * - kd_cpr
     - 26
     - 26
   * - kd_demap
     - 5
     - 5
   * - output register
     - 1
     - 1
   * - total
     - 105
     - 105

Each unit pads itself to its own figure, so the depth does not depend on P, and the tag latency
is the path depth by construction. The figures are constants in ``kd_pkg`` and each unit's
checker asserts that its sideband leaves exactly that many clocks after it entered.

Configuration and commit
------------------------

Software writes staging registers and issues COMMIT. kd_ctrl launches a one-clock marker in the
``commit`` bit of the input sideband and at the same time copies staging into a pending set,
which stays frozen until the marker has left kd_demap. Every unit keeps its own active copy of
the fields it uses and loads it from the pending set in the clock in which the marker is at its
input. Every word is therefore processed under exactly one configuration from input to output.

The launch is placed so that the marker reaches the MIMO output on the first word of a
superframe. kd_ctrl predicts the position of the input word from the position at the MIMO
output plus the input-to-MIMO depth (67 words). Before lock a free-running timer of one
superframe stands in. From COMMIT until the launch, staging writes are refused, so the launched
set is exactly what software committed.

Loops
-----

.. list-table::
   :header-rows: 1

   * - Loop
     - Path
     - Status
   * - Timing
     - cdcomp bins, TED, loop filter, ``clkctl_word``, synthesizer, ADC
     - built
   * - Tap update
     - MIMO output, FOE and CPR phase, gradient, taps
     - built, 44 clocks from tap set to tap set in every mode
   * - Fine frequency
     - FOE differential-phase estimator, NCO
     - built, coarse load from kd_frame, then a second-order loop
   * - CD scan
     - cdcomp hypothesis, timing metric
     - built

Unit notes
----------

The exact arithmetic of each unit is in its own note.

.. toctree::
   :maxdepth: 1

   units/kd_ingest
   units/kd_cdcomp
   units/kd_timing
   units/kd_mimo
   units/kd_adapt
   units/kd_foe
   units/kd_cpr
   units/kd_frame
   units/kd_demap
   units/kd_dgd
   units/kd_ctrl
