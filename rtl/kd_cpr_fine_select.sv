// One extended-word symbol of the fine search, for every block whose window covers it.
module kd_cpr_fine_select
  import kd_pkg::*;
  import kd_cpr_pkg::*;
#(
    parameter int NWINDOW = 3  // windows that hold the symbol
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  kd_sym_t                                 select_symbol_s6,
    input  logic         [NWINDOW-1:0][ANGLE_W-1:0] select_coarse_angle_s7,
    input  logic                                    select_mode_16qam_s8,
    output kd_cpr_dist_t [NWINDOW-1:0][ NANGLE-1:0] select_dist_s10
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
  // The coarse winners arrive late in the clock, straight from the last argmin level, and only
  // drive the select.
  kd_cpr_rot_t [NWINDOW-1:0] selected_s8;

  always_ff @(posedge clk) begin
    for (int window = 0; window < NWINDOW; window++) begin
      selected_s8[window] <= rotated[select_coarse_angle_s7[window]];
    end
  end

  // FINE ROTATIONS
  // The fine rotations stay in this slice, so they start from the select register and not from a
  // module input.
  kd_cpr_rot_t [NWINDOW-1:0][NANGLE-1:0] fine_s9;
  logic mode_16qam_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_16qam_s9 <= 1'b0;
    end else begin
      mode_16qam_s9 <= select_mode_16qam_s8;
    end
  end

  always_ff @(posedge clk) begin
    for (int window = 0; window < NWINDOW; window++) begin
      for (int angle = 0; angle < NANGLE; angle++) begin
        fine_s9[window][angle] <= rotate_fine(selected_s8[window], angle);
      end
    end
  end

  // DISTANCES
  always_ff @(posedge clk) begin
    for (int window = 0; window < NWINDOW; window++) begin
      for (int angle = 0; angle < NANGLE; angle++) begin
        select_dist_s10[window][angle] <= distance(fine_s9[window][angle], mode_16qam_s9);
      end
    end
  end

endmodule
