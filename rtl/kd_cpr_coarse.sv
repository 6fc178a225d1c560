// Coarse phase search of one polarization over eight constant angles.
module kd_cpr_coarse
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kd_sym_t [     P-1:0]              coarse_symbol_s0,
    input  logic                              coarse_mode_16qam_s1,
    output logic    [NBLOCK-1:0][ANGLE_W-1:0] coarse_angle_s7
);

  // LANES
  kd_cpr_dist_t [P-1:0][NANGLE-1:0] dist_s3;

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    kd_cpr_search_symbol u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .search_symbol_s0    (widen(coarse_symbol_s0[lane])),
        .search_mode_16qam_s1(coarse_mode_16qam_s1),
        .search_dist_s3      (dist_s3[lane])
    );
  end

  // WINDOWS
  kd_cpr_metric_t [NBLOCK-1:0][NANGLE-1:0] window_s6;

  kd_cpr_coarse_window u_window (
      .clk             (clk),
      .window_dist_s3  (dist_s3),
      .window_metric_s6(window_s6)
  );

  // ARGMIN
  // The last level leaves without a register, and the fine search selects with it in the same
  // clock. That takes back the stage that the input register of the lane slices adds.
  for (genvar block = 0; block < NBLOCK; block++) begin : g_argmin
    kd_cpr_argmin u_argmin (
        .clk             (clk),
        .argmin_metric_s0(window_s6[block]),
        .argmin_index_s1 (coarse_angle_s7[block])
    );
  end

endmodule
