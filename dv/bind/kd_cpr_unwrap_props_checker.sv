module kd_cpr_unwrap_props_checker
  import kd_pkg::*;
  import kd_cpr_pkg::*;
#(
    parameter int BLOCKS = NBLOCK
) (
    input logic                         clk,
    input logic                         rst_n,
    input kd_cpr_raw_t [    BLOCKS-1:0] unwrap_raw_s15,
    input logic                         unwrap_hold_s15,
    input logic        [QUADRANT_W-1:0] unwrap_quadrant,
    input logic                         unwrap_quadrant_valid,
    input kd_phase_t   [    BLOCKS-1:0] unwrap_phase_s18,
    input logic        [QUADRANT_W-1:0] quadrant_state,
    input kd_cpr_raw_t                  raw_last,
    input int unsigned                  unit_phase_bits
);

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  default clocking @(posedge clk);
  endclocking

  // Nothing is checked before the first reset, because the state is not known until then.
  logic seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  default disable iff (!rst_n || !seen_reset);

  // REFERENCE
  logic hold_s17;
  logic [1:0] run;
  quadrant_t ref_state;
  kd_cpr_raw_t ref_last;
  quadrant_t ref_batch_quadrant;
  kd_phase_t [BLOCKS-1:0] ref_phase;

  kd_cpr_unwrap_ref #(
      .BLOCKS(BLOCKS)
  ) u_ref (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unwrap_raw_s15       (unwrap_raw_s15),
      .unwrap_hold_s15      (unwrap_hold_s15),
      .unwrap_quadrant      (unwrap_quadrant),
      .unwrap_quadrant_valid(unwrap_quadrant_valid),
      .ref_hold_s17         (hold_s17),
      .ref_run              (run),
      .ref_state            (ref_state),
      .ref_last             (ref_last),
      .ref_batch_quadrant   (ref_batch_quadrant),
      .ref_phase            (ref_phase)
  );

  // UNWRAP
  a_state_matches :
  assert property (quadrant_state == ref_state)
  else $error("quadrant state %0d, rule gives %0d", quadrant_state, ref_state);

  a_last_matches :
  assert property (run >= 2'd2 |-> $past(raw_last, 2) == ref_last)
  else $error("carried raw estimate %0d, rule gives %0d", $past(raw_last, 2), ref_last);

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    a_phase_matches :
    assert property (run >= 2'd2 |=> unwrap_phase_s18[block] == $past(ref_phase[block]))
    else $error("block %0d unwrapped phase %0d differs from the prefix-sum rule", block,
                unwrap_phase_s18[block]);
  end

  // BINDING
  // A Verilator run that elaborates several tops can bind this checker with the BLOCKS of another
  // instance of the unit, and it then checks only the low blocks. The width seen in the unit
  // itself must therefore match.
  a_blocks_match :
  assert property (unit_phase_bits == $bits(unwrap_phase_s18))
  else $error("checker of %0d blocks bound to a unit of %0d phase bits", BLOCKS, unit_phase_bits);

  c_jump_up :
  cover property (run == 2'd3 && !hold_s17 && ref_batch_quadrant != ref_state);
  c_quadrant_pulse :
  cover property (unwrap_quadrant_valid && unwrap_quadrant != '0);

endmodule

bind kd_cpr_unwrap kd_cpr_unwrap_props_checker #(
    .BLOCKS(BLOCKS)
) u_kd_cpr_unwrap_props_checker (
    .*,
    .unit_phase_bits($bits(unwrap_phase_s18))
);
