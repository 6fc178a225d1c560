module kd_cpr_argmin_formal
  import kd_cpr_pkg::*;
(
    input logic                         clk,
    input kd_cpr_metric_t [ NANGLE-1:0] argmin_metric_s0,
    input logic           [ANGLE_W-1:0] argmin_index_s1
);

  // REFERENCE
  kd_cpr_metric_t [NANGLE-1:0] metric_s1;
  logic filled_q;

  initial filled_q = 1'b0;

  always @(posedge clk) begin
    metric_s1 <= argmin_metric_s0;
    filled_q  <= 1'b1;
  end

  // The winner is a smallest metric, and no lower index holds the same value.
  function automatic logic first_minimum(input kd_cpr_metric_t [NANGLE-1:0] metric,
                                         input logic [ANGLE_W-1:0] index);
    for (int angle = 0; angle < NANGLE; angle++) begin
      if (metric[angle] < metric[index]) return 1'b0;
      if (angle < int'(index) && metric[angle] == metric[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // SELECTION
  always_comb begin
    if (filled_q) begin
      selects_first_minimum : assert (first_minimum(metric_s1, argmin_index_s1));
    end
  end

endmodule

bind kd_cpr_argmin kd_cpr_argmin_formal u_formal (.*);
