// Rotations of one symbol by the eight test angles of a search stage, and their distances.
module kd_cpr_search_symbol
  import kd_pkg::*;
  import kd_cpr_pkg::*;
#(
    parameter bit FINE = 1'b0  // fine offsets, or else the coarse angles
) (
    input  logic                      clk,
    input  kd_cpr_rot_t               search_symbol_s0,
    input  logic                      search_mode_16qam_s0,
    output kd_cpr_dist_t [NANGLE-1:0] search_dist_s2
);

  // ROTATION
  // The grid select is registered here too, because it fans out to every distance and a module
  // input is budgeted only half of the period.
  kd_cpr_rot_t [NANGLE-1:0] rotated_s1;
  logic mode_16qam_s1;

  always_ff @(posedge clk) begin
    mode_16qam_s1 <= search_mode_16qam_s0;
    for (int angle = 0; angle < NANGLE; angle++) begin
      rotated_s1[angle] <= FINE ? rotate_fine(search_symbol_s0, angle) :
          rotate_coarse(search_symbol_s0, angle);
    end
  end

  // DISTANCE
  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      search_dist_s2[angle] <= distance(rotated_s1[angle], mode_16qam_s1);
    end
  end

endmodule
