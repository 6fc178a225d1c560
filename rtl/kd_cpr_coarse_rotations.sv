// The eight coarse rotations of one symbol, recomputed for the fine search.
module kd_cpr_coarse_rotations
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  kd_sym_t                  rotations_symbol,
    output kd_cpr_rot_t [NANGLE-1:0] rotations_rotated
);

  always_comb begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      rotations_rotated[angle] = rotate_coarse(widen(rotations_symbol), angle);
    end
  end

endmodule
