// Coarse phase search of one polarization over eight constant angles.
module kd_cpr_coarse
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                              clk,
    input  kd_sym_t [     P-1:0]              coarse_symbol_s0,
    input  logic                              coarse_mode_16qam_s0,
    output logic    [NBLOCK-1:0][ANGLE_W-1:0] coarse_angle_s7
);

  // LANES
  kd_cpr_dist_t [P-1:0][NANGLE-1:0] dist_s2;

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    kd_cpr_search_symbol #(
        .FINE(1'b0)
    ) u_lane (
        .clk                 (clk),
        .search_symbol_s0    (widen(coarse_symbol_s0[lane])),
        .search_mode_16qam_s0(coarse_mode_16qam_s0),
        .search_dist_s2      (dist_s2[lane])
    );
  end

  // WINDOWS
  kd_cpr_metric_t [NBLOCK-1:0][NANGLE-1:0] window_s5;

  kd_cpr_coarse_window u_window (
      .clk             (clk),
      .window_dist_s2  (dist_s2),
      .window_metric_s5(window_s5)
  );

  // ARGMIN
  for (genvar block = 0; block < NBLOCK; block++) begin : g_argmin
    kd_cpr_argmin u_argmin (
        .clk             (clk),
        .argmin_metric_s0(window_s5[block]),
        .argmin_index_s2 (coarse_angle_s7[block])
    );
  end

endmodule
