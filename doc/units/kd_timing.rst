kd_timing
=========

kd_timing recovers the symbol timing. Its detector works on the compensated bins that kd_cdcomp
hands over, and a second-order loop on the detector error steers the sampling-clock synthesizer
through ``timing_synth_clkctl``. The data path resamples the S samples per polarization of each
word (5/4 samples per symbol) to 2P samples at T/2 with a fixed 8/5 polyphase filter, and then a
four-tap cubic interpolator applies a fine phase derived from the same loop error. The data path
is 16 clocks deep at every P. The detector is a loop and not part of the data path, so its own
latency is longer, but it is one constant per build.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - path
     - stages
     - clocks
   * - data (cdcomp word to MIMO word)
     - pad 10, resampler 4, interpolator 2
     - 16 (``TIMING_DEPTH``)
   * - bins to detector error
     - B1 to B22
     - 22
   * - bins to ``timing_cdcomp_metric``
     - B1 to B22
     - 22
   * - error to ``timing_synth_clkctl``
     - L1 (unwrap, sum with COG), L2 (integrator), L3 (output word)
     - 3
   * - bins to control word
     -
     - 25

The padding sits ahead of the resampler, where a word is S samples wide rather than 2P. Its last
register is the input register of each resampler, so the resampler slices read flops of their
own parent and not its input port. The
output sideband is the input sideband delayed by 16 clocks, except that ``clean`` is the AND of
the clean bits of the word and of the word before it, because both the resampler (15 samples of
history) and the interpolator (4 samples of history, all from the same previous input word) reach
back exactly one word.

Modules
-------

Every datapath that repeats per output or per bin pair is a slice module in a generate loop, so
the hierarchical synthesis maps each distinct slice once, whatever P is. Every slice registers
its outputs and takes its inputs from registers.

.. list-table::
   :header-rows: 1

   * - module
     - contents
     - stages
     - instances at P = 16
     - instances at P = 128
   * - ``kd_timing``
     - active configuration, new-set restart delay, sideband, padding, saturation register
     - pad
     - 1
     - 1
   * - ``kd_timing_resamp``
     - resampler of one polarization, the last pad register, 15 samples of history and the
       output slices
     - pad 10, resampler 1 to 4
     - 2
     - 2
   * - ``kd_timing_resamp_sample``
     - one resampler output (slice)
     - resampler 1 to 4
     - 64
     - 512
   * - ``kd_timing_farrow``
     - interpolator of one polarization, the last weight register, 4 samples of history and the
       output slices
     - W8, interpolator 1 and 2
     - 2
     - 2
   * - ``kd_timing_farrow_sample``
     - one interpolator output (slice)
     - interpolator 1 and 2
     - 64
     - 512
   * - ``kd_timing_ted``
     - detector from the pair slices to the error word, the metric and the confidence test
     - B1 to B22
     - 1
     - 1
   * - ``kd_timing_ted_pair``
     - partner difference, pre-adds and the twelve multiplies of one bin pair (slice)
     - B1, B2
     - 6
     - 44
   * - ``kd_timing_ted_tree``
     - sum of one cross product (XX*, XY*, YX*, YY*) over the pairs (slice)
     - B3 to B6
     - 4
     - 4
   * - ``kd_timing_loop``
     - restart rule, unwrap, PI filter, control word, lock indicator, fine phase and its
       saturation register
     - L1 to L3
     - 1
     - 1
   * - ``kd_timing_weights``
     - cubic weights of the fine phase
     - W1 to W7
     - 1
     - 1

Two packages go with them. ``kd_timing_pkg`` holds the constant tables and is written by
``rtl/gen/gen_kd_timing.py``. ``kd_timing_ted_pkg`` holds the detector pairing, widths and types
that the detector slices share.

The resampler slice takes its filter phase as a parameter, so its coefficients are constants
inside the slice. The prototype filter is symmetric, and phase ``7 - p`` holds the taps of phase
``p`` in reverse order. Outputs of phases 4 to 7 therefore use the slice of phase ``7 - p`` with
their sixteen samples in reverse order. The sums are exact, so no output bit changes. This
leaves four distinct resampler slices (phases 0 to 3) with 128 instances each at P = 128.
``kd_timing_resamp`` stops elaboration if the coefficient table ever loses the symmetry.

The interpolator slice has one body for all its instances. It takes samples ``i - 4`` to ``i``,
and the stencil select, which every instance shares with the four weights, picks four of them.

The pair slice forms the pre-adds and the twelve multiplies of one bin pair, for both
polarizations. In the reduced build it first forms the tapered partner (below) in B1, so B1 holds
two narrow adder levels there, and the partner operands are one bit wider (multiplies of up to
12 by 15 bits instead of 12 by 14). Each tree sums one cross product over all pairs, with the three multiplier
outputs summed separately. It adds one level in B3, two levels in each of B4 and B5, and the last
level in B6, where the post-add follows and a block that is not clean is replaced by zero. B3
thus holds a single adder level behind the slice boundary. Every sum wraps at the same width, so
the result equals that of a post-add per pair. The tree is sized for up to 64 pairs, so its depth
is the same at every P.

The window sum, the normalizations, the determinant, the CORDIC and the metric work on four
correlations at every P and stay in ``kd_timing_ted``.

Each slice registers its own saturation flag. The OR of the 4P flags of each kind is the only
logic ahead of the ``timing_ctrl_sat`` register in ``kd_timing``. The slice flags have no reset,
like the samples they belong to, and count only with the reset valid bit of their word. The
zero flag and exponent of the detector's normalization are data of the same kind. ``kd_timing_loop`` registers
its own event as well, because the integrator clamp only counts when the write is not dropped,
and without the register the restart, freeze, stop and shift inputs would reach its port through
logic. For the same reason the loop takes the reacquire pulse and the delayed new-set flag and
forms the restart itself, next to its own lock indicator, instead of taking a restart that
``kd_timing`` forms from the lock output.

``make synth UNITS=kd_timing`` (P = 128, slow corner, before placement) gives 6,543,337 cells and
no failing register path. The worst register path of the unit is +155 ps in ``kd_timing_loop``,
from ``loop_ki_shift`` to a loop register through 24 cells. The detector follows with +179 ps in
``kd_timing_ted`` (from a tree output) and every other module has at least +272 ps. Five paths
run from a module input straight to an output, and each is a wire with no cell or one cell on it:
the data input of ``kd_timing_farrow`` to its sample slices (-131 ps), the Farrow weight from the
loop to the interpolator in ``kd_timing`` (-100 ps), the weights to ``loop_farrow_weight`` in
``kd_timing_loop``, a resampler slice output to the ``kd_timing_resamp`` output and a bin to a
detector pair in ``kd_timing_ted`` (-95 ps each). The one cell on the Farrow path is a BUFx2
that the timing run's gain buffering puts on the wire from an input sample to the five slices
that read it. We count it as part of the wire and not as logic, so the path is left unregistered,
which keeps the interpolator depth. The loop alone, run earlier through the same script with its own
ports at 30 % of the period, had 5,834 cells and +684 ps from ``loop_ki_shift``.

Configuration
-------------

The unit keeps an active copy of ``timing_enable``, ``timing_kp_shift`` and
``timing_ki_shift``. It is loaded from ``ctrl_all_cfg`` in every cycle in which
``cdcomp_timing_sb.commit`` is set. The reset values are ``timing_enable`` = 1,
KP_SHIFT = 6 and KI_SHIFT = 8 (KI_SHIFT 9 in the reduced build), the reset values of the TIMING
register.

The loop runs when the active ``timing_enable`` is set and ``ctrl_all_seq.timing_track`` is
high. The register enables the loop and the sequencer schedules it, as for adaptation. The
sequencer holds ``timing_track`` low in CD_SCAN, so the loop is stopped through the scan. There
the detector follows the clock tone of each CD hypothesis, and a loop left running could enter
TIMING with a control word far from the one that cancels the clock offset. In manual mode the
sequencer holds ``timing_track`` high, so ``timing_enable`` alone decides. How the loop meets
freeze, reacquisition and a new CD set is given under loop control below.

Resampler
---------

Output ``m`` of a polarization (global index, ``m = 2P*w + i`` for sample ``i`` of word ``w``)
is

.. code-block:: text

   phase = (5*m) mod 8,   base = floor(5*m/8)
   acc   = sum over j = 0..15 of x[base - j] * RESAMP_COEF[phase][j]
   y     = sat511((acc + 512) >>> 10)

Here ``x`` is the cdcomp sample stream of that polarization, real and imaginary parts are
filtered separately, ``>>>`` is an arithmetic shift (floor) and ``sat511`` clamps to
[-511, +511]. Because 2P is a multiple of 8, ``phase`` and ``base - S*w`` depend only on ``i``.
The products are exact (10 by 12 bits), the sum is exact in 26 bits, and no other rounding
takes place.

``RESAMP_COEF`` is a 128-tap Kaiser-windowed sinc (attenuation parameter 48 dB, cutoff at half
the input sample rate, gain 8), split into 8 phases of 16 taps and quantized to 12 bits with
1.0 = 1024. Each phase is rounded and then its largest taps are moved by one LSB until the phase
sums to exactly 1024, so DC passes every phase at unity gain. The group delay is 63.5/8 input
samples. The designed response at P = 128, scaled by P/128 at other sizes, is:

- passband to 24.6 GHz (0.4004 of the input rate) within -0.018 to +0.040 dB,
- stopband from 36.8 GHz (0.599 of the input rate) at -47.4 dB or lower.

Interpolator
------------

The fine phase ``mu`` (below) is one value per clock in units of 2\ :sup:`-10` of a T/2 sample,
in [-512, +512]. A non-negative phase uses the stencil that ends at the current sample, a
negative phase uses the stencil one sample earlier, so the position ``t`` inside the stencil is
always in [0, 1]:

.. code-block:: text

   back = (mu < 0),   t = back ? mu + 1024 : mu          (0..1024)
   y[i] = sat511((w0*x[i-3-back] + w1*x[i-2-back] + w2*x[i-1-back] + w3*x[i-back] + 512) >>> 10)

Output ``i`` therefore sits at resampled position ``i - 2 + mu/1024``. Indices below zero come
from the previous resampled word.

The weights are the cubic Lagrange weights for nodes -1, 0, 1, 2, evaluated once per clock in
seven registered stages (W1 to W7) with these integer operations:

.. code-block:: text

   t2 = (t*t + 512) >> 10
   t3 = (t2*t + 512) >> 10
   a  = -t3 + 3*t2 - 2*t              (6 * weight of node -1, times 1024)
   c  = 3*(-t3 + t2 + 2*t)            (6 * weight of node +1)
   d  = t3 - t                        (6 * weight of node +2)
   w0 = (a*10923 + 32768) >>> 16
   w2 = (c*10923 + 32768) >>> 16
   w3 = (d*10923 + 32768) >>> 16
   w1 = 1024 - w0 - w2 - w3

The weights sum to exactly 1024, and ``mu = 0`` gives ``w = (0, 1024, 0, 0)``, a pure delay of
two samples. After reset the weight pipeline holds that set. The phase is formed from ``sm``
without a register, and a copy of the weights is registered once more in each interpolator (W8),
so that they reach the 2P interpolator slices from flops of that module. The weights therefore
reach the data multipliers eight clocks after the ``sm`` value they come from, and a word always
uses one weight set for all of its samples.

At ``|mu|`` = 512 the cubic stencil loses about 1.1 dB at the passband edge. In tracking the
fine phase returns to zero, where the interpolator is flat.

Timing detector
---------------

Bin ``k`` is paired with bin ``(k - LAG) mod N`` for ``k = FIRST..LAST``. In a tapered build
(``TAPER`` = 1, only P = 16) the partner is instead the difference of bins ``k - LAG`` and
``k - LAG + 1``. ``LAG`` is ``round(1.6P + TAPER/2)``, and ``FIRST..LAST`` covers every bin whose
pair can carry signal with 0.1 roll-off and up to 2.5 GHz offset (scaled by P/128).

.. list-table::
   :header-rows: 1

   * - P
     - LAG
     - FIRST
     - LAST
     - pairs
     - WINDOW
     - TAPER
     - BIAS
   * - 16
     - 26
     - 10
     - 15
     - 6
     - 16
     - 1
     - 734003
   * - 32
     - 51
     - 20
     - 31
     - 12
     - 8
     - 0
     - 730726
   * - 64
     - 102
     - 40
     - 62
     - 23
     - 4
     - 0
     - 730726
   * - 128
     - 205
     - 81
     - 124
     - 44
     - 2
     - 0
     - 734822

Per clean block the unit forms the four cyclic correlations exactly, with ``X`` and ``Y`` the 12-bit
bins of the two polarizations and ``k' = (k - LAG) mod N``:

.. code-block:: text

   G'[k] = G[k'] - TAPER * G[(k' + 1) mod N]
   C_fg  = sum over k of F[k] * conj(G'[k])    for (f, g) = XX, XY, YX, YY

The taper is there because a block of 32 samples is short. A stationary signal cut to a short
block leaks its spectrum into every bin pair, so each correlation carries a term that does not
turn with the timing phase. At the two lock points the timing term has opposite signs, so the
leak adds to the correlation at one of them and subtracts at the other. With plain pairing at
P = 16 the leak was about 0.28 of the timing term, and at 9 dB the detector error had an rms of
0.128 T/2 at one lock point and 0.056 T/2 at the other. Taking the difference of two neighbouring
partner bins multiplies the partner block by ``1 - exp(-2j pi n/N)``, a sine window that falls to
zero at both block edges, and moves the pairing half a bin below ``LAG``, to 0.1 bin from the
symbol rate. The leak falls to about 0.02 of the timing term, and both lock points show an rms
of 0.070 T/2 at 9 dB and 0.010 T/2 without noise (0.020 and 0.053 T/2 before). We measured these
figures in open loop on the C channel of the unit testbench, outside ``make test``, over 2,000
clocks (1,500 without noise) at each of 40 sampling phases. At P = 128 the blocks are long, and
the same measurement over 600 clocks gave 0.059 and 0.068 T/2 at 9 dB with plain pairing, which
the P = 128 build keeps.

Each product is a three-multiply complex product (B1 pre-add, B2 multiply), and the post-add is
applied once to the sums over the pairs (B6), so the result is exact. A block that is not clean
(``valid & clean`` of ``cdcomp_timing_bins_sb``) enters as zero. The four sums are then summed
again over the last ``WINDOW`` blocks with an exact running sum (B7, B8), so the window holds
about 100 bin pairs at P = 16 and the estimate is not dominated by single blocks.

Normalization and determinant:

.. code-block:: text

   M1 = OR over the 8 real components v of (v XOR sign(v)), in 35 bits
   s1 = 0 if M1 < 2**15, else (index of the highest set bit of M1) - 14
   Cn = C >>> s1                          (16-bit signed per component)
   det = Cn_XX * Cn_YY - Cn_XY * Cn_YX    (exact, 35-bit signed per component)
   M2 = (re XOR sign(re)) OR (im XOR sign(im))
   s2 = 0 if M2 < 2**19, else (index of the highest set bit of M2) - 18
   v  = det >>> s2                        (20-bit signed per component)

The vector ``v`` goes through a vectoring CORDIC with a 20-bit angle (2\ :sup:`20` = 2 pi).
Pre-rotation uses one's complement and is therefore exact only to one LSB:

.. code-block:: text

   re >= 0:            (x, y, z) = (re, im, 0)
   re < 0, im >= 0:    (x, y, z) = (im, ~re, 2**18)
   re < 0, im < 0:     (x, y, z) = (~im, re, 3 * 2**18)
   for i = 0..11:
     if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + ATAN[i]
     else:       x, y, z = x - (y >>> i), y + (x >>> i), z - ATAN[i]
   ATAN = 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81

``x`` and ``y`` are 22-bit signed, ``z`` wraps modulo 2\ :sup:`20`. The detector error, in
2\ :sup:`-16` of a T/2 sample, is

.. code-block:: text

   e = (M2 == 0) ? 0 : signed20(z - BIAS) >>> 4

The determinant phase is twice the timing phase, so one turn of ``z`` is one T/2 sample and the
loop settles at one of two points T/2 apart. ``BIAS`` removes the pairing misalignment
``delta = LAG - 1.6P`` and sets the lock point so that T/2 outputs land on the symbol grid:

.. code-block:: text

   centre = (N-1)/2 plain, N/2 tapered
   BIAS   = round(frac(2 * (0.35 - 0.3*P - delta*centre/N)) * 2**20)

The 0.35 symbol is the sampling phase, against the cdcomp output sample times, at which the
resampler delay (63.5/8 input samples) and the interpolator delay (2 T/2 samples) put the outputs
on the grid. The 0.3P symbols are the offset of the block start, (N-S)/2 samples ahead of the
first kept sample.

Metric and confidence
---------------------

The CD-scan metric is the determinant magnitude of one window, scaled back to per-block units:

.. code-block:: text

   mag    = x_final * 39797                                  (2**16 / CORDIC gain)
   metric = sat32(((((mag + 2**15) >> 16) << (2*s1 + s2)) >> (16 + 2*log2(WINDOW))))

``timing_cdcomp_metric_valid`` is high when every block of the window was clean. The metric
follows the bins by 22 clocks and needs no averaging in kd_cdcomp beyond what the scan does.

The determinant can collapse for a few windows when the data pattern leaves the matrix nearly
singular, and its angle is then meaningless. We keep a running mean of the metric
(``sum += metric - sum >> 4`` on every metric word, ``mean = sum >> 4``) and withhold the error
from the loop when the metric is below ``mean >> 1``.

Loop
----

All loop quantities are in 2\ :sup:`-16` of a T/2 sample. Positive error means the samples are
late, and the loop then raises the control word, which shortens the sample period.

Unwrap. The loop works on an unwrapped error so that a frequency offset cannot make it slip
cycles during acquisition. A wrap is a previous error above +16384 followed by an error below
-16384 (up), or the reverse (down). A wrap up adds one turn and a wrap down takes one away.
Turns are counted only during acquisition, which ends in the first clock the lock indicator is
set and starts again at the next restart or stop. The count is limited to +/-3, and a detector
word whose wrap would take it past the limit is not used at all (see loop control).

We count no turns in tracking, even after the lock indicator has dropped again, because at low
SNR single detector words land near +/-1/2 T/2. Counted, their wraps walk the turn count, and the
loop follows it onto a neighbouring lock point one T/2 sample away, which puts the symbol-rate
outputs of kd_mimo between symbols. The limit matters before the CD in use is right, when the
bins carry no clock tone and the error is noise. Dropping the words at the limit keeps the loop
inside its unwrap range until the restart on the new CD set, and the limit is never a saturation
event.

.. code-block:: text

   u   = turns * 65536 + e                              (19-bit signed)
   err = u + adapt_timing_cog                           (20-bit signed, exact)

``adapt_timing_cog`` uses the same unit and sign: a positive COG moves the sampling earlier.

PI filter. With ``pn = log2(128/P)`` the gains are scaled so that a register value gives the same
loop dynamics in clocks at every P. The integrator ``acc`` is 38-bit signed with 22 fraction bits
(units of control-word LSBs):

.. code-block:: text

   acc  = clamp(acc + (err << (16 + pn - KI_SHIFT)), -(2**37 - 1), 2**37 - 1)
   prop = err << (22 + pn - KP_SHIFT)                   (registered with acc)
   word = clamp((acc + prop + 2**21) >>> 22, -32768, 32767)

``acc`` and ``prop`` update only on loop updates. ``word`` is registered every clock and is zero
in reset. The effective gains are ``Kp = 2**(pn - KP_SHIFT)`` and ``Ki = 2**(pn - KI_SHIFT - 6)``
control-word LSBs per error LSB.

Lock. A filter ``f`` follows ``|err|`` on every update. With ``H = 4 + log2(WINDOW)`` (8 at
P = 16, 5 at P = 128) it has ``20 + H`` bits, of which ``H`` are fraction bits, and it is reset to
all ones. Its length is 32 updates while the lock indicator is low and ``2**H`` updates, which is
16 detector windows, while it is high:

.. code-block:: text

   f = f - (f >> 5) + (|err| << (H - 5))     (lock indicator low in the clock of the write)
   f = f - (f >> H) + |err|                  (lock indicator high)
   level = f >> H

``timing_ctrl_locked`` is set when the level has been below 6554 (0.1 T/2) at 32 judgements in a
row, and it is cleared when the level reaches 13107 (0.2 T/2). The exact clocks are given under
loop control. A lock indicator that drops in tracking leaves the loop out of acquisition, and only
a restart or a stop brings it back (the sequencer reacquires on the loss).

Neighbouring detector words share all but one block of their window, so the noise of the level is
set by the number of windows the filter spans rather than by its number of updates. Thirty-two
updates span 16 windows at P = 128 but only two at P = 16, where the level of a locked loop at
the Es/N0 of a 1.0e-2 QPSK BER (7.33 dB) can reach the drop level on noise alone, and each drop
restarts the sequencer at TIMING. The locked length therefore spans 16 windows at every P (256
updates at P = 16 and 32 at P = 128, where both lengths are equal). The short length while
unlocked keeps the lock time of acquisition. Because ``f`` keeps ``H`` fraction bits at both
lengths, the level carries over unchanged when the length switches. The highest levels seen while
locked are given under known limits.

A real loss is still seen. When the loop stops steering the sampling clock, the detector error
sweeps the whole T/2 sample and ``|err|`` averages 0.25 T/2, so the level passes 0.2 T/2 about
1.6 filter lengths after the sweep starts. In the loss case of the unit testbench (below) the
indicator falls 401 clocks after the synthesizer is held at P = 16 and 98 clocks after it at
P = 128, including the detector depth and the first ramp of the error. A loop that stays on a
constant offset below 0.2 T/2 is not seen as lost.

Fine phase. The same ``err`` is smoothed and fed forward:

.. code-block:: text

   sm = sm - (sm >>> 5) + err                           (on every update, 25-bit)
   mu = clamp(-((sm >>> 5) >>> 6), -512, 512)           (every clock, from sm as it stands)

The smoothed error goes to zero as the loop settles, so the fine phase returns to zero. Because
the interpolator and the PLL take the same combined error, the COG steer moves both together and
the interpolator never has to hold it on its own.

Saturation events (``timing_ctrl_sat``, one per clock): resampler or interpolator output clamp on
a valid word, integrator clamp and control-word clamp. An integrator clamp on the write at the
end of clock ``t``, or a control word clamped at the end of ``t`` (the word on
``timing_synth_clkctl`` in ``t + 1``), shows on ``timing_ctrl_sat`` in clock ``t + 2``.

The resampler and interpolator keep the RMS of a band-limited input, so their limit of 511 lies 8
standard deviations above the AGC target's RMS of 64. The signal of the CD scan is close to
Gaussian at a hypothesis far from the link's CD, and its 900,096 output components of one scan at
P = 128 pass 511 with a probability of about 1e-9. Over the scan of the top-level test sat_scan the
output RMS was 60.0 per component and the largest component 313, 5.22 times the RMS, and with the
+2,048 ps/nm set held for 16,384 clocks 63.8 and 335 (5.25 times the RMS) over 16.8 million
components.

Loop control
------------

We call the clock in which a detector word reaches the loop ``t``. Its bins left kd_cdcomp in
clock ``t - 22``. In clock ``t`` the loop takes exactly one of these actions, chosen in this order
from the inputs of that clock:

.. list-table::
   :header-rows: 1

   * - action
     - condition in clock ``t``
     - effect
   * - restart
     - ``ctrl_all_seq.reacquire`` is high, or a new CD set arrives (below) while
       ``timing_ctrl_locked`` is low
     - every loop register returns to its reset value: turns 0, previous error 0, ``acc`` 0,
       ``prop`` 0, ``sm`` 0, ``f`` all ones, lock count 0, lock indicator 0, and the loop is in
       acquisition
   * - freeze
     - ``ctrl_all_seq.freeze`` is high
     - every loop register holds
   * - stop
     - the loop does not run (``timing_enable`` or ``timing_track`` is low)
     - turns 0, ``f`` all ones, lock count 0, lock indicator 0, and the loop is in acquisition.
       ``acc``, ``prop``, ``sm`` and the previous error hold
   * - update
     - a detector word arrives whose window was clean, that passes the confidence test and whose
       wrap, in acquisition, would not take the turn count past +/-3
     - the word is used as described under loop
   * - none
     - otherwise
     - every loop register holds

Restart takes effect whatever ``freeze`` is. A restart, a freeze and a stop drop the detector
word of their clock, so the previous error and the turn count move only on updates. The
confidence mean is not a loop register. It follows every clean metric word in every case.

An update is spread over three clocks. Once taken in clock ``t``, its writes fall at these
edges:

- end of ``t``: turn count and previous error (the wrap test reads whether the loop is in
  acquisition in clock ``t``, which is the case when ``timing_ctrl_locked`` has been low in every
  clock from the last restart or stop up to ``t``),
- end of ``t + 1``: ``acc``, ``prop``, ``sm`` and ``f``,
- end of ``t + 2``: lock count and lock indicator, judged on the value of ``f`` in clock ``t + 2``.

A freeze or a clock with no action lets the pending writes complete. A restart or a stop in clock ``u``
writes its own values at the end of ``u``, and every update write due at that edge is dropped.
This holds for the registers a stop leaves alone as well, so an update taken in ``u - 1`` leaves
``acc``, ``prop`` and ``sm`` as they were, and an integrator clamp on the dropped write is not a
saturation event. The lock judgement reads ``f`` as it is, so an update whose filter value was
cleared in between judges the all-ones value, which clears the count.

The lock judgement is:

- level below 6554: the count goes up by one and stops at 32, and the lock indicator is set in
  the clock in which the count becomes 32,
- otherwise the count goes to 0,
- level at 13107 or more: the lock indicator is cleared.

The filter write at the end of ``t + 1`` takes its length from the lock indicator in clock
``t + 1``, so the first write at the long length follows the judgement that sets the indicator.

``timing_synth_clkctl`` is registered in every clock from ``acc`` and ``prop``, and ``mu`` is
formed in every clock from ``sm``. After a restart in clock ``u`` the word is 0 from clock
``u + 2`` and ``mu`` from clock ``u + 1``. A stop or a freeze leaves both where they were.

New CD set. kd_cdcomp raises ``cdcomp_timing_bins_new`` with the first bins block of every new
coefficient set, so with every bank flip, both for a commit and for each hypothesis of the blind
CD scan. The flag is delayed by ``20 + WINDOW`` clocks (36 at P = 16, 22 at P = 128) to the clock
of the last detector word whose window still holds a block of the old set. That clock is a
restart if the loop is unlocked in it. The first word of the new set therefore starts a fresh
acquisition, and the integrator never carries a frequency learnt on bins that were not
compensated. A locked loop is left alone, so a commit that does not change the CD (or changes it
by a small amount) does not disturb tracking. During the scan a new set arrives every 16 clocks,
so an unlocked loop stays at its reset values until the final set is in use.

Under the sequencer every attempt starts the loop cleanly. The launch or reacquisition pulse
falls in the first clock of the attempt and restarts the loop. When the attempt opens with
CD_SCAN, ``timing_track`` is low from that clock on, so the stop holds the word at 0 and every
loop register at its reset value through the scan. TIMING raises ``timing_track`` and the loop
acquires from there. A final-set restart that falls after TIMING has begun drops the updates
taken on windows that still held blocks of the last hypothesis.

Loop gains, delay and lock time
-------------------------------

The loop delay from a control word to its effect on the detector error is the synthesizer (2
clocks) plus the path to the bins (kd_ingest 12 clocks and the kd_cdcomp bin latency) plus 25
clocks in this unit, plus half a window of averaging, (WINDOW - 1)/2 clocks. The unit testbench
models the first two parts with 28 clocks, which gives about 54 clocks in total at P = 128 and
61 at P = 16.

With ``Kvco = 2P * 2**-24`` T/2 samples per clock per control-word LSB and a detector gain of
2\ :sup:`16` per T/2 sample, the proportional loop gain per update is ``2**-KP_SHIFT`` at every P.
The reset values (KP_SHIFT 6, KI_SHIFT 8) give a loop gain of 1/64 per clock and a damping factor
of about 1. From +20 ppm (control word 336 at the end) and 0.3 sample of initial phase we expect
and measure lock in about 360 clocks at P = 128. At P = 16 the detector has only six bin pairs
and is much noisier, so the reduced build resets to KI_SHIFT 9. The integral gain is half that of
P = 128, the natural frequency falls by a factor of the square root of 2 and the damping factor is
about 1.4.

KP_SHIFT stays at 6 at P = 16 because of the start after the CD scan. The word is held at 0
through the 879 clocks of the scan, and at +20 ppm the sampling phase drifts by about 0.56 T/2
in that time, so TIMING starts from any phase. Started near half a T/2 sample, the loop
integrates a large word against the clock offset while it pulls in. With KP_SHIFT 7 and KI_SHIFT
10 the phase then stayed above the 0.1 T/2 lock threshold while the integrator recovered, with a
time constant of 512 updates, and TIMING ran into its bound in most visits. The specification's
TIMING bound is 512 clocks, and the P = 16 figures after the scan are in the verification notes
(Acquisition).

Verification
------------

The unit testbench (``dv/unit/kd_timing``) drives the unit directly from a double-precision model
in C: random QPSK on both polarizations, RRC pulses with 0.1 roll-off, DGD and SOP, sampling at
5/4 samples per symbol with a synthesizer that follows the interface contract, and bins formed
from the same samples by a DFT as kd_cdcomp would hand them over at zero dispersion. The words
reach the unit 26 clocks after they are made. The checker ``kd_timing_checker`` is bound in every
run.

.. list-table::
   :header-rows: 1

   * - test
     - check
     - P = 16
     - P = 128
   * - resampler mask
     - tones over the band, gain within 0.1 dB to 24.6 GHz, every image 40 dB down
     - 0.038 dB, -48.8 dB
     - 0.026 dB, -54.7 dB
   * - detector against the reference
     - per window, error within 64 LSB and metric within 1 %
     - 6 LSB, 0.03 %
     - 6 LSB, 0.01 %
   * - Godard case (30 ps DGD, 45 degree SOP)
     - determinant keeps at least 0.5 of its magnitude, plain Godard sum falls below 0.25
     - 1.06 and 0.08
     - 1.06 and 0.11
   * - closed loop, +20 ppm and 0.3 sample, and -20 ppm and -0.3 sample
     - lock within 512 clocks, integrator within 20 % of the ppm value, outputs within 0.05 T/2
       of the grid
     - 280 and 378 clocks, 0.009 T/2
     - 354 and 364 clocks, 0.004 T/2
   * - static bias of 0.2 T/2 through a COG integrator
     - output reaches the COG target, COG settles, fine phase near zero
     - output 0.200, COG -0.198, fine phase 0.000
     - output 0.199, COG -0.203, fine phase 0.000
   * - control-word clamp, synthesizer model held at word 0 with a slip of 0.1 T/2 per clock
       (3000 ppm scaled by 16/P) in both directions
     - ``timing_synth_clkctl`` is exactly +32767 or -32768 with a saturation event on each of
       the last 500 of 1000 clocks, it never steps by more than 32767 between clocks, and the
       first saturation event comes one clock after the first word at the limit
     - held from clock 225 and 203, first word at the limit in clocks 175 and 148, first
       event in 176 and 149
     - held from clock 193 and 193 (run before the first-event check was added)
   * - restart, closed loop from +20 ppm: a new CD set flagged at clock 150 while unlocked, another
       at clock 1200 while locked, a reacquire pulse at clock 1500
     - exactly two restart clocks, the first at 150 + 20 + WINDOW, control word 0 two clocks
       after each restart, lock within 512 clocks of each restart and never lost before the
       reacquire
     - restart at 186, lock at 492 and 1718
     - not run
   * - loss of lock (``+test=loss``, in ``all``), QPSK at 9 dB from +20 ppm and 0.3 sample, the
       synthesizer held from clock 1200 at the control word of that clock plus a slip of
       0.01 T/2 per clock
     - lock within 512 clocks and never lost before clock 1200, lock indicator low within
       ``2 * 4096/P + 72`` clocks of the hold (584 at P = 16, 136 at P = 128)
     - lock at 372, low 258 clocks after the hold
     - lock at 443, low 98 clocks after the hold
   * - run condition (``+test=run``, in ``all``), closed loop from +20 ppm with
       ``timing_track`` low up to clock 300, then stopped by ``timing_track`` over clocks 1000 to
       1149 and by a committed ``timing_enable`` of 0 over clocks 1500 to 1649
     - control word 0 and no lock before the track opens, lock within 512 clocks of the opening
       and of each stop's end, and across each stop the lock indicator low and the control word
       held from the first stopped clock on
     - lock at 607, relock 204 and 204 clocks after the stops
     - not run
   * - interpolator at fine phases -448, -160, 0, 96, 320 and 500, set by a constant COG with
       all-zero bins
     - every T/2 output within 0.5 + 5.1 * peak / 1024 LSB of the double-precision cubic
       Lagrange interpolation of the bit-exact resampler output, where peak is the largest
       magnitude in the stencil
     - 0.57 LSB
     - 0.58 LSB
   * - low SNR (``+test=low_snr``), QPSK at 9 dB Es/N0 from +20 ppm and 0.3 sample, for
       2\ :sup:`20` symbols per polarization plus 512 clocks and at least 12,000 clocks, seed 21
     - lock within 512 clocks, the lock indicator never low after the first lock, sampling phase
       always less than 0.5 T/2 from its value at the first lock
     - lock at 329, no loss, 0.180 T/2
     - lock at 378, no loss, 0.151 T/2

In every test the output sideband must equal the input sideband of ``TIMING_DEPTH`` clocks
earlier, with ``clean`` also requiring the word before, and a word that met a reset on its way
must leave idle. The check skips the clocks in reset, because the tests enter reset at a falling
edge. In ``all`` at P = 16 it compared 23,625 valid words, 19 of them not clean.

The clamp case commits KP_SHIFT 3 + pn and KI_SHIFT 5 + pn, which give the same ramp of the word
in LSB at every P. It cannot use the closed synthesizer, because at large P any frequency beyond
the pull range slips more than the detector can follow from one block to the next.

In the interpolator case the all-zero bins make the detector error exactly zero, so the loop
error equals the COG and the fine phase settles at ``-(COG >>> 6)`` after about 350 updates of
the smoother. The bound follows from the weight arithmetic. The roundings of ``t2`` and ``t3``
and the division by six leave at most 0.84, 1.02 and 0.67 LSB of error on ``w0``, ``w2`` and
``w3``, and ``w1`` carries their sum, so the weight errors add up to at most 5.1 LSB of
2\ :sup:`-10`. The output rounding adds 0.5 LSB.

The low SNR case is a test of its own, outside ``all``. ``make unit`` runs it at P = 16 and
``make unit128`` at P = 128, and ``+snr_db``, ``+snr_seed`` and ``+snr_clocks`` change its Es/N0,
seed and length. Its noise is set per real component to
``sqrt(64**2 / (1.6 * 10**(EsN0/10)))`` LSB, for unit-energy pulses at a scale of 64 LSB and 5/4
samples per symbol. The testbench transmitter draws symbols without end, so a closed-loop run
can outlast 2\ :sup:`20` symbols at any P.

The P = 16 build compiles in about 15 seconds and runs ``all`` in about 6 seconds. The P = 128
build compiles in about 45 seconds and runs ``all`` in about 95 seconds. On a shared, loaded
machine the low SNR case took 34 seconds at P = 16 and 164 seconds of processor time at
P = 128.

With plain pairing the Godard case could not be judged at P = 16, because the leak of the short
block dominated both sums and the plain Godard sum kept about half its magnitude. The tapered
pairing removes that leak, and the case is judged at every P.

Known limits
------------

- At P = 16 the detector reads within 0.006 T/2 of the lock point without noise, and in a
  noise-free closed loop from +20 ppm its integrator reads 20.0 ppm with an rms wander of 0.2 ppm
  (0.8 ppm with plain pairing). P = 128 is unbiased to within 0.005 T/2.
- At P = 16 the gains of the full build (KP_SHIFT 6, KI_SHIFT 8) lock in about 375 clocks from
  +/-20 ppm without noise, but at 9 dB they dropped the lock indicator in four of six seeds. The
  reduced build resets to KP_SHIFT 6, KI_SHIFT 9, and the testbench commits them.
- P = 32 and P = 64 are lint-clean but have not been run closed loop. In open loop at 9 dB the
  plain pairing of P = 32 shows an rms of 0.064 T/2 at one lock point and 0.098 T/2 at the
  other, and a tapered pairing with ``LAG`` = 52 shows 0.071 and 0.074 T/2. The taper is not
  applied there, because that build has never run.
- At P = 128 with 1,600 ps/nm and no compensation yet, the loop runs on bins whose angle is
  noise until the CD commit arrives. Its integrator drifts in that time (the turn count sits near
  its limit), and the restart on the new CD set clears it.
- At P = 16 and 9 dB the low SNR case runs 66,048 clocks, against 12,000 at P = 128. With the
  tapered pairing the mean of ``|err|`` after the first lock was 0.055 to 0.058 T/2 in 60 seeds
  (0.050 to 0.051 T/2 at P = 128). With the RTL at KP_SHIFT 6 and KI_SHIFT 9
  (``+test=low_snr +snr_seed=N`` for N = 1 to 60, run by hand) every seed passes. The first lock
  comes at clocks 281 to 474, no seed loses lock, the phase stays within 0.33 T/2, and the lock
  level while locked stays at or below 0.096 to 0.148 T/2 against the drop level of 0.2 T/2. At
  the earlier reset of KP_SHIFT 7 and KI_SHIFT 10 seed 47 first locked at clock 801, the phase
  stayed within 0.18 T/2 and the level at or below 0.099 T/2, so the wider loop trades phase
  wander for pull-in. With plain pairing the lock indicator chattered at the noisier lock point,
  and each of nine seeds either locked after clock 512 or lost lock.
- At 7.33 dB the P = 16 RTL held lock over 30,000 clocks in each of six seeds
  (``+test=low_snr +snr_db=7.33 +snr_clocks=30000``, seeds 1 to 6), with the lock level while
  locked at most 0.098 to 0.112 T/2. Seed 1 first locked at clock 835. In the top-level
  ``timing_step_low_snr`` (draws 6 and 9 by hand) the highest level while locked after the step
  to 7.33 dB was 0.098 to 0.107 T/2. These runs used KP_SHIFT 7 and KI_SHIFT 10 and were not
  repeated. At KP_SHIFT 6 and KI_SHIFT 9 draw 1 (``make top16``) held lock with a highest level
  of 0.150 T/2.
- At the Es/N0 of a 1.0e-2 QPSK BER (7.33 dB) the P = 128 loop held lock over 20,000 clocks with
  the testbench channel in each of three seeds, but one of them first locked after 642 clocks.
  With the top-level channel model ahead of the bit-exact kd_ingest and kd_cdcomp models, six
  seeds held lock over 12,000 to 14,000 clocks with the phase within 0.21 T/2, and two of them
  first locked after 628 and 731 clocks. At this Es/N0 the first lock can therefore miss the
  sequencer's TIMING bound of 512 clocks.
- The seed figures of the items on gains, the mean of ``|err|`` and 7.33 dB at P = 128 come from
  closed loops around the bit-exact models, outside ``make test``, and were taken with a lock
  filter of 32 updates at every P. That filter is the one P = 128 still has. The P = 16 figures
  of the lock clock, the losses, the phase and the lock level come from runs of the unit
  testbench with the RTL, also outside ``make test``.
