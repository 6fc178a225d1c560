kd_ingest ADC ingest
====================

kd_ingest takes the four ADC lanes (XI, XQ, YI, YQ) and hands kd_cdcomp two polarizations of
10-bit complex samples (X = XI + j XQ, Y = YI + j YQ) at a fixed power. Each lane gets an integer
deskew, a short fractional-delay interpolator for I/Q skew, DC removal and a feedback AGC. Each
polarization then gets a Gram-Schmidt I/Q correction. The unit also reports clips, low input
power and qualified loss of signal. It is exactly 12 clocks deep.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input register (an invalid word enters as zeros), previous word kept
   * - 2
     - deskew window
   * - 3
     - interpolator products and pair sums
   * - 4
     - interpolator sum and rounding
   * - 5
     - DC subtraction
   * - 6
     - AGC multiply
   * - 7
     - AGC rounding and saturation
   * - 8
     - ``rho * I``
   * - 9
     - ``Q1 = Q - rho * I``
   * - 10
     - Q gain multiply
   * - 11
     - final rounding and saturation to 10 bits
   * - 12
     - output register

Every output word depends on its own input word and on the one before it, because the deskew
window and the interpolator reach back into the previous word. The output clean bit is therefore
``clean(n) AND clean(n-1)``, and the first word after reset is never clean.

Structure
---------

The unit is built from slice modules, so that hierarchical synthesis maps each datapath once
however large P is. A slice has one body for all its instances. The lane and polarization
modules keep the estimator loops and hand the slices the values in use (window samples, taps,
DC level, gains and ``rho``) through ports. Each word sum is an adder tree in ``kd_ingest_sum``
with a register after every second level.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
     - Instances at P = 128
   * - ``kd_ingest_lane``
     - one ADC lane, the DC and gain loops
     - 4
   * - ``kd_ingest_deskew``
     - deskew multiplexer of one window sample, stage 2
     - 656 (164 per lane)
   * - ``kd_ingest_sample``
     - interpolator, DC subtraction, gain, rounding and the square for the gain estimate of one
       sample, stages 3 to 8
     - 640 (160 per lane)
   * - ``kd_ingest_iq``
     - one polarization, the ``rho`` and Q gain loops
     - 2
   * - ``kd_ingest_iq_sample``
     - I/Q correction of one sample pair and the terms of both estimators, stages 8 to 12
     - 320 (160 per polarization)
   * - ``kd_ingest_sum``
     - word sums, six distinct sizes
     - 16
   * - ``kd_ingest_monitor``
     - input power, clips and LOS
     - 1
   * - ``kd_ingest_monitor_sample``
     - square and clip flag of one input sample, stage 2
     - 640

Deskew
------

Per lane we form a stream of ``2S`` samples, the previous word (indices 0 to S-1) followed by the
current one (S to 2S-1). With ``d`` the lane's DESKEW field, clamped to [-8, 8], the window for
the interpolator is

``u[j] = stream[S - 12 - d + j]`` for ``j = 0 .. S+3``.

Output sample ``n`` is centred on ``u[n+2]``, which is input sample ``n - 10 - d`` counted from
sample 0 of the current word. Every lane thus carries a fixed bulk delay of 10 samples, and a
positive DESKEW delays its lane by ``d`` more. The bulk delay of 10 is the only value for which the
whole range of ``d`` and the interpolator fit in two words at P = 16 (S = 20). The window reaches
back at most 20 samples into the previous word, so stage 1 keeps only those 20 samples of it.

Fractional I/Q skew
-------------------

The interpolator has five taps,

``y[n] = floor((h0*u[n+4] + h1*u[n+3] + h2*u[n+2] + h3*u[n+1] + h4*u[n] + 32) / 64)``

where ``h0..h4`` are row ``v + 32`` of the table in ``rtl/kd_ingest_skew_pkg.sv`` and ``v`` is the
lane's IQSKEW field clamped to [-32, 32]. A positive ``v`` delays the lane by ``v/64`` sample.
``y`` is in quarter ADC LSB and fits 11 bits without saturation, because the generator checks
that the tap magnitudes of every row add up to no more than 511.

The generator (``rtl/gen/gen_kd_ingest_skew.py``) fits ``exp(-j w v/64)`` by least squares over
the raised-cosine spectrum of the signal (symbol rate 0.8 of the sample rate, roll-off 0.1),
rounds the taps to 1/256 and puts the rounding remainder on the largest tap, so every row has unity
gain at DC. Row 32 is the identity, so IQSKEW = 0 passes the lane unchanged.

Five taps are what the two-word window leaves at P = 16, and they limit the accuracy at larger
skews. The error power of the fit, relative to the lane's signal power, is:

.. list-table::
   :header-rows: 1

   * - IQSKEW
     - 4
     - 8
     - 16
     - 24
     - 32
   * - residual (dB)
     - -36.0
     - -30.3
     - -24.9
     - -22.4
     - -21.5

DC removal
----------

Each lane holds an accumulator ``A_dc`` (reset 0) and subtracts ``dc = floor(A_dc / 2^K)`` with
``K = 10 + log2(P)``:

``z[n] = y[n] - dc`` (12 bits, no saturation), or ``z[n] = y[n]`` when DC_ENABLE is clear.

The update adds the word sum of the corrected output, ``A_dc += sum(z[n])``, clamped to
``[-256 * 2^K, 256 * 2^K - 1]`` (a DC of 64 ADC LSB). The loop settles where the output mean is
zero, with a time constant of about ``2^K / S`` = 820 words at every P.

Gain control
------------

The gain ``G`` is 12-bit unsigned, 1.0 = 1024, and is ``floor(A_g / 2^14)`` of a per-lane
accumulator that resets to ``364 * 2^14`` (a gain of 0.355). With AGC_ENABLE clear the multiply uses 1024, which
passes ``z`` unchanged.

``w[n] = sat11(floor((z[n] * G + 512) / 1024))``, in output LSB, saturated to [-1024, 1023].

The loop drives the mean power per real component to AGC.TARGET without a divide. With
``E = S * TARGET - sum(w[n]^2)``, where ``S * TARGET`` is formed as
``(TARGET << log2 P) + (TARGET << (log2 P - 2))``, the update is

``A_g += floor(E * 2^12 / 2^(SHIFT + log2 P))``

clamped so that ``16 <= G <= 4095``. For an input RMS of 30 ADC LSB the loop gain per word is
about ``4.7 * 2^-SHIFT``, which gives a time constant of about 220 words at the reset value
SHIFT = 10. The loop delay is 9 words, so a SHIFT below 6 is expected to be unstable. Only
SHIFT = 10 has been simulated.

The reset target of 4096 (RMS 64) leaves about 18 dB to full scale. The reset gain of 364 is
the one that brings an input RMS of 45 ADC LSB, the top of the specified input range, to that
target. Every input in the range therefore starts at or below the target and the loop settles
from below. The units after us size their headroom for an RMS of 64, and the MIMO reset taps add
a gain of 8, so a gain that starts high overloads them while it settles. With a reset gain of
1.0 an input RMS of 30 LSB started 5.5 dB hot, and the phase rotation of kd_cpr saturated on the
first 50 words after reset. At the bottom of the range (15 LSB) the output starts 9.5 dB low,
which costs only quantization noise while the loop settles.

I/Q correction
--------------

Per polarization, with ``I`` and ``Q`` the AGC outputs of its two lanes:

* ``Q1 = Q - floor((I * rho + 1024) / 2048)`` (12 bits, no overflow because ``|rho| <= 0.5``)
* ``Qout = sat10(floor((Q1 * g + 1024) / 2048))``
* ``Iout = sat10(I)``

``rho`` (1.0 = 2048) is ``floor(A_rho / 256)``, clamped to [-1024, 1023], and ``g``
(1.0 = 2048) is ``floor(A_q / 256)``, clamped to [1024, 4095]. They reset to 0 and 1.0. With
IQ_ENABLE clear the unit uses ``rho = 0`` and ``g = 2048``, which pass ``Q`` unchanged. Both
estimators are feedback loops with no divide:

* ``A_rho += floor(sum(I * Q1) / 2^(3 + log2 P))``, which drives the correlation of I with the
  corrected Q to zero,
* ``A_q += floor((sum(Iout^2) - sum(Qout^2)) / 2^(4 + log2 P))``, which drives the power of the
  corrected Q to that of I.

Their time constants are about 820 words at every P.

Estimator updates
-----------------

Each estimator takes the sums of one word and updates at the end of a fixed stage, so the loop
delays do not depend on P (adder trees are padded to 5 clocks, and the gain's power tree to 4 clocks
followed by a register of the error against the target). The update happens at the clock
edge that ends the clock in which the word sits in register k, which is the end of input clock
n + k for a word that entered in clock n. The DC update of word n is first used by word n + 7,
and the gain, ``rho`` and Q-gain updates by word n + 9.

.. list-table::
   :header-rows: 1

   * - Estimator
     - Sum taken in stage
     - Update at the end of stage
   * - DC
     - 5
     - 10
   * - gain
     - 7
     - 13
   * - ``rho``
     - 9
     - 15
   * - Q gain
     - 11
     - 17

The estimator accumulators themselves are clamped, not only the values derived from them:
A_dc to [-256 x 2^K, 256 x 2^K - 1], A_g to [16 x 2^14, 4096 x 2^14 - 1], A_rho to
[-1024 x 256, 1024 x 256 - 1] and A_q to [1024 x 256, 4096 x 256 - 1].

A word updates an estimator only when it is valid and clean, when neither it nor the word before
it is low in power, when ``ctrl_all_seq.freeze`` is low in the update cycle, and when the
estimator's enable was set for that word. The low-power test is the raw per-word flag, not the
qualified LOS. The gain therefore holds from the first zero word on and meets the returning
signal where it left it, instead of winding up to its clamp while LOS qualifies.

Configuration
-------------

The unit keeps an active copy of DESKEW, IQSKEW, the DC, AGC and IQ enables, AGC and LOS. It is
loaded from the pending set in the cycle when ``adc_ingest_sb.commit`` is high at the input.
Each field takes effect when the marker word reaches the stage that uses it (DESKEW in stage 1,
the interpolator taps in stage 2, DC_ENABLE in stage 4, AGC_ENABLE in stage 5, IQ_ENABLE and
LOS.THRESHOLD in stage 7, LOS.COUNT in stage 11, AGC.TARGET and AGC.SHIFT at the gain update),
so every word is processed under exactly one configuration. The reset values are those of the
registers (enables set, AGC 0x000A1000, LOS 0x01000040, DESKEW and IQSKEW 0).

The values formed from the configuration are held in registers of the slices, so that no
logic sits between a configuration input and a register or a slice port:

* Each lane keeps its DESKEW as the multiplexer select, clamped when it is loaded with the
  marker. The unit's active copy has no DESKEW field.
* Each lane registers its five interpolator taps, looked up from the active IQSKEW, when the
  marker is in stage 1, so their fan-out to the S sample slices starts at flops of the lane.
* Each lane registers ``S * AGC.TARGET`` and AGC.SHIFT from a stage 11 copy, and the error of
  the word power against the target in stage 13, so the gain update starts at registers.
* The DC and gain in use in each lane, and the ``rho`` in use in each polarization, are
  registered from the next value of their accumulator and a copy of the enable one stage early
  (stage 3, 4 and 6), so each equals the gated accumulator of the same cycle.

None of these changes the cycle in which a committed field applies, so the bit-exact model is
unchanged.

Every stage copy of an enable is reset to the register reset value, like the active copy. The
per-word saturation flags and clip counts have no reset. They travel with their word like its
samples, and the unit's outputs count them only on a valid word.

Loss of signal
--------------

The word power is the sum of ``x^2`` over all ``4S`` input samples, with invalid words as zeros.
A word is low in power when it is valid and that sum is below ``5P * LOS.THRESHOLD``, that is,
when its mean power per real component is below THRESHOLD (ADC LSB squared).

LOS counts valid words whose low-power flag differs from LOS, restarts the count on a valid word
that agrees, and toggles when the count is at least LOS.COUNT (a COUNT of 0 acts as 1), which
also clears the count. A commit that lowers COUNT below the running count therefore toggles LOS
at the next disagreeing word. Invalid words leave the count alone.

Control outputs
---------------

All four refer to the word leaving the unit in the same cycle (input cycle ``n + 12``).

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``ingest_ctrl_low_power``
     - the raw low-power flag of the word
   * - ``ingest_ctrl_los``
     - qualified LOS after this word
   * - ``ingest_ctrl_clips``
     - samples of the word at +127 or -128, 0 for an invalid word
   * - ``ingest_ctrl_sat``
     - the word was clipped at the AGC output (11 bits) or at the final 10 bits, valid words only

The interpolator, ``Q1`` and the DC subtraction are sized so that they cannot overflow, and the
clamps of the estimator accumulators limit state rather than data, so none of them counts as a
saturation.

Verification
------------

The unit testbench (``dv/unit/kd_ingest``) runs 11,000 words at P = 16 in three parts.

* Bit-exact part (2,400 words). DC, AGC and IQ correction are switched off, and the output is
  checked bit for bit against a model of the deskew window and the interpolator above. DESKEW
  steps through +8, -8, 0 and random values, IQSKEW through +32, -32, 0, 63 (clamped) and
  random values, all changed by commits while unrelated pending fields move between markers.
  Words are random at full scale, at low power and at the clip levels, with about 8 % invalid
  words. Clips, low power, LOS with random thresholds and counts, saturation and the full
  sideband are checked on every word. A three-clock reset falls in mid-traffic.
* Tracking part. A 24-tone signal of 28 LSB RMS per lane goes through a channel with XI 8 samples
  late, YQ 8 samples early, XQ a quarter sample late, DC offsets of +6, -4, +3 and -7 LSB, and
  I/Q imbalance of 1 dB and 5 degrees on X, -0.8 dB and -15 degrees on Y. The unit runs with
  DESKEW (-8, 0, 0, +8), IQSKEW (0, -16, 0, 0) and every correction on. Over words 9,400 to
  10,400 we fit each output polarization by least squares to the ideal signal as ``a*s + b*conj(s)``
  and report the image ``|b/a|`` and the residual. No saturation is allowed after the first 200
  words.
* Zero input. 300 words of zeros, then the signal returns. The state of every estimator must be
  the same just before the return is learned as during the gap, there must be no saturation, and
  the output power over the first 100 words after the gap must be within 0.5 dB of the target.

.. list-table:: Results
   :header-rows: 1

   * - Quantity
     - Limit
     - P = 16
     - P = 128
   * - lane mean after DC removal
     - 0.5 LSB
     - 0.053 LSB worst
     - 0.057 LSB worst
   * - lane power against 4096
     - 7 %
     - 4089 to 4096
     - 4089 to 4096
   * - image rejection X (uncorrected 23 dB)
     - 40 dB
     - 60.6 dB
     - 61.0 dB
   * - image rejection Y (uncorrected 17 dB)
     - 42 dB
     - 65.5 dB
     - 65.8 dB
   * - residual X, with the quarter-sample skew
     - 25 dB
     - 30.0 dB
     - 30.3 dB
   * - residual Y, limited by 8-bit quantization
     - 33 dB
     - 37.5 dB
     - 37.6 dB
   * - power after the zero gap (4096)
     - 0.5 dB
     - 4112
     - 4092

At P = 16 the test builds in about 60 s and runs in 1 s. At P = 128 it builds in 50 s and runs in
33 s. The residual on X is set by the five-tap interpolator at a quarter sample (the table above
gives -24.9 dB for the lane, about -28 dB against the complex signal).

The bound checker (``dv/bind/kd_ingest_checker.sv``) holds the sideband depth, the clean rule
over two input words, quiet control outputs for invalid words, the LOS edges and known control
outputs.

Synthesis and timing
--------------------

``make synth UNITS=kd_ingest`` (P = 128, slow corner, before placement) gives 3,483,741 cells and
no failing register path.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst register path slack
   * - ``kd_ingest_sample``
     - +228 ps, from the taps input
   * - ``kd_ingest_iq``
     - +281 ps, from the I power sum output (22 cells)
   * - ``kd_ingest_iq_sample``
     - +297 ps
   * - ``kd_ingest_lane``
     - +474 ps, from the DC sum output
   * - every other module
     - +507 ps and more

Four paths run from a module input straight to an output. In ``kd_ingest_lane`` the interpolator
taps went to the sample slices through three fanout buffers (-218 ps). The other three are wires
with no cell (-95 ps each), from a lane to the I/Q slice in ``kd_ingest``, from a sample to its
I/Q sample slice in ``kd_ingest_iq`` and from a sample to its monitor slice in
``kd_ingest_monitor``. We left them as they are.

The taps are now registered in the lane (see Configuration). ``make synth UNITS=kd_ingest_lane``
on the lane alone gives 595,643 cells, +224 ps in ``kd_ingest_sample`` and +521 ps in the lane,
in 68 s at 0.74 GB. Its one path from a module input straight to an output is a window sample of
a ``kd_ingest_deskew`` slice to the five sample slices that read it, through one BUFx2 that the
timing run inserts on the wire (-131 ps). We count that buffer as part of the wire and not as
logic. The unit has not been run again with the new lane.

The same flow on the unit before the register moves under Configuration gave 3,534,330 cells. The
path from the AGC.TARGET input through the target product, the error, the shift and the clamp to
the gain accumulator of ``kd_ingest_lane`` failed by 267 ps. The DESKEW input through the clamp
to the select of the ``kd_ingest_deskew`` multiplexers (7 cells) and the IQ_ENABLE input through
the ``rho`` gate to ``kd_ingest_iq_sample`` (5 cells) ran from a port straight to a port.
