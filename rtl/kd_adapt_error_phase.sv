// Carrier phase index of one lane of the gradient block, held until the block phase arrives.
module kd_adapt_error_phase
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                      clk,
    input  logic signed [  NCO_W-1:0] foe_adapt_inc,
    input  logic        [  NCO_W-1:0] base_phase_s16,
    output logic        [INDEX_W-1:0] lane_index_s31
);

  // STAGE 15: LANE STEP
  logic [NCO_W-1:0] lane_step_s16;

  always_ff @(posedge clk) begin
    lane_step_s16 <= NCO_W'(LANE) * foe_adapt_inc;
  end

  // STAGE 16: LANE PHASE
  // Only the top bits are kept, and the carry from the low bits sets their rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NCO_W-1:0] lane_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGE_CPR:17][INDEX_W-1:0] lane_index_q;

  assign lane_phase = base_phase_s16 + lane_step_s16;

  always_ff @(posedge clk) begin
    lane_index_q[17] <= lane_phase[NCO_W-1-:INDEX_W];
    for (int stage = 18; stage <= STAGE_CPR; stage++) begin
      lane_index_q[stage] <= lane_index_q[stage-1];
    end
  end

  assign lane_index_s31 = lane_index_q[STAGE_CPR];

endmodule
