module kd_cpr_argmin_props_checker
  import kd_cpr_pkg::*;
(
    input logic                         clk,
    input kd_cpr_metric_t [ NANGLE-1:0] argmin_metric_s0,
    input logic           [ANGLE_W-1:0] argmin_index_s1
);

  default clocking @(posedge clk);
  endclocking

  function automatic logic first_minimum(input kd_cpr_metric_t [NANGLE-1:0] metric,
                                         input logic [ANGLE_W-1:0] index);
    for (int angle = 0; angle < NANGLE; angle++) begin
      if (metric[angle] < metric[index]) return 1'b0;
      if (angle < int'(index) && metric[angle] == metric[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // SELECTION
  a_selects_first_minimum :
  assert property (##1 first_minimum($past(argmin_metric_s0), argmin_index_s1))
  else $error("argmin index %0d is not the lowest index of a smallest metric", argmin_index_s1);

  c_tie :
  cover property (argmin_metric_s0[0] == argmin_metric_s0[1]);

endmodule

bind kd_cpr_argmin kd_cpr_argmin_props_checker u_kd_cpr_argmin_props_checker (.*);
