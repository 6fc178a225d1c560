// Index of the smallest of eight window metrics, the lowest index on ties.
module kd_cpr_argmin
  import kd_cpr_pkg::*;
(
    input  logic                         clk,
    input  kd_cpr_metric_t [ NANGLE-1:0] argmin_metric_s0,
    output logic           [ANGLE_W-1:0] argmin_index_s1
);

  // LEVELS ONE AND TWO
  kd_cpr_metric_t [NANGLE/2-1:0] level1_metric;
  logic [NANGLE/2-1:0][ANGLE_W-1:0] level1_index;
  kd_cpr_metric_t [1:0] level2_metric;
  logic [1:0][ANGLE_W-1:0] level2_index;
  kd_cpr_metric_t [1:0] metric_s1;
  logic [1:0][ANGLE_W-1:0] index_s1;

  always_comb begin
    for (int pair = 0; pair < NANGLE / 2; pair++) begin
      if (argmin_metric_s0[2*pair+1] < argmin_metric_s0[2*pair]) begin
        level1_metric[pair] = argmin_metric_s0[2*pair+1];
        level1_index[pair]  = ANGLE_W'(2 * pair + 1);
      end else begin
        level1_metric[pair] = argmin_metric_s0[2*pair];
        level1_index[pair]  = ANGLE_W'(2 * pair);
      end
    end

    for (int pair = 0; pair < 2; pair++) begin
      if (level1_metric[2*pair+1] < level1_metric[2*pair]) begin
        level2_metric[pair] = level1_metric[2*pair+1];
        level2_index[pair]  = level1_index[2*pair+1];
      end else begin
        level2_metric[pair] = level1_metric[2*pair];
        level2_index[pair]  = level1_index[2*pair];
      end
    end
  end

  always_ff @(posedge clk) begin
    metric_s1 <= level2_metric;
    index_s1  <= level2_index;
  end

  // LEVEL THREE
  // One compare is left, so the index leaves without a register and the user registers it with
  // its own logic.
  assign argmin_index_s1 = (metric_s1[1] < metric_s1[0]) ? index_s1[1] : index_s1[0];

endmodule
