kd_adapt
========

kd_adapt sits beside the data path and owns the equalizer taps. In this build it holds the tap
store and nothing else. The adaptive update (CMA, radius-directed, pilot-aided and
decision-directed LMS, tap leakage, centre-of-gravity control and the singularity reinit) is not
built. The taps are therefore static and change only when software writes and loads them over
the register port, whatever the sequencer state or MODE.ADAPT_ENABLE.

Tap store
---------

The store holds two sets of 60 complex taps in flip-flops: a shadow set that software writes and
the set in use that the MIMO receives. Each tap is 12-bit two's complement per component in
Q1.10 (1.0 = 1024). A tap is addressed as

.. math::

   \mathrm{addr} = (\mathrm{out\_pol} \cdot 2 + \mathrm{in\_pol}) \cdot 15 + \mathrm{tap}

with polarization 0 = X and 1 = Y, which gives the blocks XX (0 to 14), XY (15 to 29), YX (30 to
44) and YY (45 to 59). XY is the tap from input Y to output X.

Both sets reset to a centre spike: 1024 + j0 on tap 7 of XX and YY (addresses 7 and 52) and zero
everywhere else. This is also the reset set of kd_mimo, so the two agree from reset without a
load.

Operations
----------

.. list-table::
   :header-rows: 1

   * - operation
     - in cycle ``n``
     - effect
   * - write
     - ``ctrl_adapt_tap_write`` high, ``ctrl_adapt_tap_addr``, ``ctrl_adapt_tap_wdata``
     - shadow entry written at the end of cycle ``n``, set in use unchanged
   * - read
     - ``ctrl_adapt_tap_addr``
     - ``adapt_ctrl_tap_rdata`` in cycle ``n + 1`` is that entry of the set in use as it stood in
       cycle ``n``
   * - load
     - ``ctrl_adapt_tap_load`` high
     - set in use becomes the shadow set as it stood in cycle ``n``, ``adapt_mimo_taps_load``
       high in cycle ``n + 1``

Read data is registered and reads return the set in use, never the shadow. Addresses 60 to 63
are not mapped: writes to them are dropped and reads return zero. Read data is zero during
reset.

A write in the same cycle as a load is not part of the loaded set. It stays in the shadow and
goes out with the next load. Loads in consecutive cycles are allowed and each copies the shadow
as it stood in its own cycle.

Handoff to the MIMO
-------------------

``adapt_mimo_taps`` always shows the set in use. It changes only at the end of a load cycle, so
it is new in the same cycle in which ``adapt_mimo_taps_load`` is high. kd_mimo takes the whole
set in that cycle, and the word presented to kd_mimo in cycle ``n + 1`` (with the load command in
cycle ``n``) is the first one filtered with it. Reads of the new set are possible from an address
presented in cycle ``n + 1`` on.

Outputs held at rest
--------------------

Because the update is not built, these outputs are constant:

- ``adapt_timing_cog`` is 0, so kd_timing receives no centre-of-gravity steer.
- ``adapt_ctrl_reinit`` is 0, so no singularity reinit is ever counted.
- ``adapt_ctrl_sat`` is 0, because the store does no arithmetic.

The gradient-path inputs are accepted and not read: ``timing_adapt_data`` and its sideband,
``mimo_adapt_data`` and its sideband, ``foe_adapt_phase``, ``foe_adapt_inc``,
``cpr_adapt_phase`` and its valid bits, ``frame_adapt_same_pol``, ``ctrl_all_cfg`` and
``ctrl_all_seq``. Their lint waivers say so.

Verification
------------

The store is tested with kd_mimo in the kd_mimo unit testbench. It writes all 60 shadow entries
and reads every address before and after the load (before the load the reads must still return
the centre spike), loads new sets at random times, back to back and with a write in the load
cycle, and checks every word that kd_mimo filters against the set the load rule assigns to it.
It also resets in mid-traffic and writes a tap in the first cycle after reset. The bound checker
keeps its own copy of both sets from the port traffic and asserts that the taps offered to the
MIMO always equal the last loaded shadow set, that they change only with a load pulse, that the
pulse follows the command by one clock, that read data matches the set in use one clock after
the address, and that no output is unknown.
