// Exact sum of the 32 estimator terms, two adder levels per stage.
module kd_foe_detect_sum
  import kd_pkg::*;
#(
    parameter  int TERM_W = 17,
    localparam int TERMS  = NPOL * BLOCK,
    localparam int SUM_W  = TERM_W + $clog2(TERMS)
) (
    input  logic                                clk,
    input  logic signed [TERMS-1:0][TERM_W-1:0] sum_terms_e5,
    output logic signed [SUM_W-1:0]             sum_total_e8
);

  localparam int GROUPS = TERMS / 4;
  localparam int HALVES = GROUPS / 4;
  localparam int GROUP_W = TERM_W + 2;
  localparam int HALF_W = GROUP_W + 2;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [HALF_W-1:0] half_t;

  if (TERMS != 32) begin : g_bad_size
    $error("kd_foe_detect_sum is laid out for 32 terms, not %0d", TERMS);
  end

  // STAGE 6: GROUPS OF FOUR
  term_t  [ TERMS-1:0] term;
  group_t [GROUPS-1:0] sum_group_e6;

  assign term = sum_terms_e5;

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      sum_group_e6[group] <= (GROUP_W'(term[4*group]) + GROUP_W'(term[4*group+1])) +
          (GROUP_W'(term[4*group+2]) + GROUP_W'(term[4*group+3]));
    end
  end

  // STAGE 7: HALVES
  half_t [HALVES-1:0] sum_half_e7;

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      sum_half_e7[half] <= (HALF_W'(sum_group_e6[4*half]) + HALF_W'(sum_group_e6[4*half+1])) +
          (HALF_W'(sum_group_e6[4*half+2]) + HALF_W'(sum_group_e6[4*half+3]));
    end
  end

  // STAGE 8: TOTAL
  always_ff @(posedge clk) begin
    sum_total_e8 <= SUM_W'(sum_half_e7[0]) + SUM_W'(sum_half_e7[1]);
  end

endmodule
