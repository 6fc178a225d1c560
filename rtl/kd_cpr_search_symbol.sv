// Rotations of one symbol by the eight coarse angles, and their distances.
module kd_cpr_search_symbol
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  kd_cpr_rot_t               search_symbol_s0,
    input  logic                      search_mode_16qam_s1,
    output kd_cpr_dist_t [NANGLE-1:0] search_dist_s3
);

  // SYMBOL
  // The rotations take more than the half period that a module input is budgeted, so they start
  // from a register of this slice.
  kd_cpr_rot_t symbol_s1;

  always_ff @(posedge clk) begin
    symbol_s1 <= search_symbol_s0;
  end

  // ROTATION
  // The grid select is registered here too, because it fans out to every distance.
  kd_cpr_rot_t [NANGLE-1:0] rotated_s2;
  logic mode_16qam_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_16qam_s2 <= 1'b0;
    end else begin
      mode_16qam_s2 <= search_mode_16qam_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      rotated_s2[angle] <= rotate_coarse(symbol_s1, angle);
    end
  end

  // DISTANCE
  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      search_dist_s3[angle] <= distance(rotated_s2[angle], mode_16qam_s2);
    end
  end

endmodule
