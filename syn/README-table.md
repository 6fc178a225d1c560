## Synthesis and timing at P = 128

`make synth` synthesizes every unit at P = 128 on ASAP7 and times it before placement at the slow
corner (RVT, SS) and 2,604 ps. The hierarchy is kept. Copies of a module with the same body are
merged, so each unique module is mapped once, and the cell count adds up every instance. Each
unique module is then timed on its own, with a budget on its pins: 30 % of the period outside a
unit port, 50 % on each side of a cut between two modules of a unit and 10 % at a RAM macro pin.
A path that starts or ends at a register of the module is the unit's figure. A path that goes
from a module input straight to a module output gets only what its two budgets leave, which is
nothing between two cuts, so it is listed apart and is neither a pass nor a fail of the unit.

| Unit | Cells | Worst register path slack | Worst port-to-port path slack | Make target |
|---|---|---|---|---|
| kd_ctrl | 30,556 | +611 ps (kd_ctrl_seq) | -596 ps (kd_ctrl_regs read mux) | `make synth` |
| kd_demap | failed | failed | failed | `make synth` |
| kd_foe | failed | failed | failed | `make synth` |
| kd_ingest | failed | failed | failed | `make synth` |
| kd_frame | not run | not run | not run | `make synth` |
| kd_cpr | not run | not run | not run | `make synth` |
| kd_timing | not run | not run | not run | `make synth` |
| kd_adapt | not run | not run | not run | `make synth` |
| kd_cdcomp | not run | not run | not run | `make synth` |
| kd_mimo | not run | not run | not run | `make synth` |

What was run, one unit at a time at the lowest priority on a shared 8-core machine:

- kd_ctrl was synthesized with the frontend's hierarchy kept but before identical copies were
  merged, so its 13 event counters were mapped 13 times. Its figures are from the final timing
  script, run again on that netlist.
- kd_demap was stopped during its first synthesis, which still flattened the unit, and has not
  been run since.
- kd_foe was stopped after 29 minutes in resource sharing, which the flow has left out since.
- kd_ingest was stopped after 38 minutes, in the optimization that follows the generic gate
  mapping and before the mapping to ASAP7 cells. Its copies had been merged as intended: the
  four lanes into one kd_ingest_lane, the two polarizations into one kd_ingest_iq and 16 running
  sums into six kd_ingest_sum variants, which left 10 modules to map out of 24.
- The other units did not get a turn, so none of them has a figure. At the lowest priority on
  a machine loaded to 20 a unit got between 1 % and 40 % of one core.
- The kd_dgd unit was not on the main branch and is not in the list.

Weak points of these figures:

- They are from before placement, with ideal clocks and no wires. Gain buffering stands in for
  the placement-time repair of high-fanout nets.
- A path that crosses a cut is proven only when each side meets its half of the period. A chain
  of combinational logic through two modules is reported as two port-to-port paths and is not
  proven either way.
- Resource sharing is left out, so the cell counts can be a little above what the layout flow
  maps.
