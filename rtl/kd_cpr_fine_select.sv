// Coarse winners of one extended-word symbol for every block whose fine window covers it.
module kd_cpr_fine_select
  import kd_pkg::*;
  import kd_cpr_pkg::*;
#(
    parameter int NWINDOW = 3  // windows that hold the symbol
) (
    input  logic                                   clk,
    input  kd_sym_t                                select_symbol_s6,
    input  logic        [NWINDOW-1:0][ANGLE_W-1:0] select_coarse_angle_s7,
    output kd_cpr_rot_t [NWINDOW-1:0]              select_rotated_s8
);

  // SYMBOL
  // The rotations and the select take most of a period, more than the half that a module input
  // is budgeted, so they start from a register of this slice.
  kd_sym_t symbol_s7;

  always_ff @(posedge clk) begin
    symbol_s7 <= select_symbol_s6;
  end

  // COARSE ROTATIONS
  // We repeat the coarse rotations here and select, because holding all eight rotated words
  // through the coarse search costs more flops than the shift-add logic.
  kd_cpr_rot_t [NANGLE-1:0] rotated;

  kd_cpr_coarse_rotations u_rotations (
      .rotations_symbol (symbol_s7),
      .rotations_rotated(rotated)
  );

  // WINNER PER BLOCK
  always_ff @(posedge clk) begin
    for (int window = 0; window < NWINDOW; window++) begin
      select_rotated_s8[window] <= rotated[select_coarse_angle_s7[window]];
    end
  end

endmodule
