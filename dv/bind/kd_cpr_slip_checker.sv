// Cover points of the pilot slip check.
module kd_cpr_slip_checker
  import kd_cpr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  measure_s19,
    input logic                  applied,
    input logic [QUADRANT_W-1:0] candidate,
    input logic [QUADRANT_W-1:0] candidate_next
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // PILOT AGREEMENT
  c_slip_applied :
  cover property (measure_s19 && applied);
  c_pilot_disagreement_held :
  cover property (measure_s19 && !applied && candidate_next != '0);
  c_pilot_disagreement_dropped :
  cover property (measure_s19 && !applied && candidate != '0 && candidate_next == '0);

endmodule

bind kd_cpr_slip kd_cpr_slip_checker u_kd_cpr_slip_checker (.*);
