// Quarter turn of the known symbols of one polarization from their sums over the block.
module kd_adapt_error_pilot
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                           clk,
    input  logic signed [PILOT_TERM_W-1:0] term_u_s34    [BLOCK],
    input  logic signed [PILOT_TERM_W-1:0] term_v_s34    [BLOCK],
    input  logic                           pilot_s35,
    output logic        [             1:0] pilot_turn_s36
);

  localparam int TERM_W = PILOT_TERM_W;
  localparam int HALF_SUM_W = TERM_W + 2;
  localparam int SUM_W = TERM_W + 4;
  localparam int GROUPS = 4;  // known-symbol sums of four lanes

  // STAGE 34: SUMS OF FOUR LANES
  logic signed [HALF_SUM_W-1:0] pilot_u_s35[GROUPS];
  logic signed [HALF_SUM_W-1:0] pilot_v_s35[GROUPS];

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      pilot_u_s35[group] <= HALF_SUM_W'(term_u_s34[4*group]) + HALF_SUM_W'(term_u_s34[4*group+1])
          + HALF_SUM_W'(term_u_s34[4*group+2]) + HALF_SUM_W'(term_u_s34[4*group+3]);
      pilot_v_s35[group] <= HALF_SUM_W'(term_v_s34[4*group]) + HALF_SUM_W'(term_v_s34[4*group+1])
          + HALF_SUM_W'(term_v_s34[4*group+2]) + HALF_SUM_W'(term_v_s34[4*group+3]);
    end
  end

  // STAGE 35: BLOCK SUMS
  logic signed [SUM_W-1:0] pilot_u_s36;
  logic signed [SUM_W-1:0] pilot_v_s36;
  logic                    pilot_s36;

  always_ff @(posedge clk) begin
    pilot_s36 <= pilot_s35;
    pilot_u_s36 <= SUM_W'(pilot_u_s35[0]) + SUM_W'(pilot_u_s35[1]) + SUM_W'(pilot_u_s35[2])
        + SUM_W'(pilot_u_s35[3]);
    pilot_v_s36 <= SUM_W'(pilot_v_s35[0]) + SUM_W'(pilot_v_s35[1]) + SUM_W'(pilot_v_s35[2])
        + SUM_W'(pilot_v_s35[3]);
  end

  // STAGE 36: QUARTER TURN
  always_comb begin
    pilot_turn_s36 = 2'b00;
    if (pilot_s36) begin
      pilot_turn_s36 = {pilot_u_s36 < 0, (pilot_u_s36 < 0) ^ (pilot_v_s36 < 0)};
    end
  end

endmodule
