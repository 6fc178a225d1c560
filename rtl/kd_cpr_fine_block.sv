// Fine phase search of one block around its coarse winner.
module kd_cpr_fine_block
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                                      clk,
    input  kd_cpr_dist_t [CPR_WINDOW-1:0][NANGLE-1:0] block_dist_s10,
    input  logic         [   ANGLE_W-1:0]             block_coarse_angle_s7,
    output kd_cpr_raw_t                               block_raw_s15
);

  // WINDOW
  kd_cpr_metric_t [NANGLE-1:0] window_s13;

  kd_cpr_fine_window u_window (
      .clk              (clk),
      .window_dist_s10  (block_dist_s10),
      .window_metric_s13(window_s13)
  );

  // COARSE ANGLE DELAY
  logic [ANGLE_W-1:0] coarse_s8;
  logic [ANGLE_W-1:0] coarse_s9;
  logic [ANGLE_W-1:0] coarse_s10;
  logic [ANGLE_W-1:0] coarse_s11;
  logic [ANGLE_W-1:0] coarse_s12;
  logic [ANGLE_W-1:0] coarse_s13;
  logic [ANGLE_W-1:0] coarse_s14;
  logic [ANGLE_W-1:0] coarse_s15;

  always_ff @(posedge clk) begin
    coarse_s8  <= block_coarse_angle_s7;
    coarse_s9  <= coarse_s8;
    coarse_s10 <= coarse_s9;
    coarse_s11 <= coarse_s10;
    coarse_s12 <= coarse_s11;
    coarse_s13 <= coarse_s12;
    coarse_s14 <= coarse_s13;
    coarse_s15 <= coarse_s14;
  end

  // ARGMIN
  // The estimate 32c + 4f + 2 of 1024 is the concatenation of the two winners.
  logic [ANGLE_W-1:0] fine_s14;
  logic [ANGLE_W-1:0] fine_s15;

  kd_cpr_argmin u_argmin (
      .clk             (clk),
      .argmin_metric_s0(window_s13),
      .argmin_index_s1 (fine_s14)
  );

  always_ff @(posedge clk) begin
    fine_s15 <= fine_s14;
  end

  assign block_raw_s15 = {coarse_s15, fine_s15, 2'b10};

endmodule
