// Fine phase search of one polarization around the coarse winner of each block.
module kd_cpr_fine
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                                   clk,
    input  kd_sym_t     [      P-1:0]              fine_symbol_s7,
    input  kd_sym_t     [HISTORY-1:0]              fine_history_s7,
    input  logic        [ NBLOCK-1:0][ANGLE_W-1:0] fine_coarse_angle_s7,
    input  logic                                   fine_mode_16qam_s9,
    output kd_cpr_raw_t [ NBLOCK-1:0]              fine_raw_s15
);

  localparam int EXTENDED = P + BLOCK + 1;  // lanes -24 .. P-8 around the word

  // EXTENDED WORD
  kd_sym_t [EXTENDED-1:0] extended;

  always_comb begin
    for (int index = 0; index < EXTENDED; index++) begin
      extended[index] = (index < HISTORY) ? fine_history_s7[index] : fine_symbol_s7[index-HISTORY];
    end
  end

  // COARSE ROTATIONS
  // We repeat the coarse rotations here and select, because holding all eight rotated words
  // through the coarse search costs more flops than the shift-add logic.
  kd_cpr_rot_t [EXTENDED-1:0][NANGLE-1:0] recomputed;

  for (genvar index = 0; index < EXTENDED; index++) begin : g_symbol
    kd_cpr_coarse_rotations u_rotations (
        .rotations_symbol (extended[index]),
        .rotations_rotated(recomputed[index])
    );
  end

  // BLOCKS
  for (genvar block = 0; block < NBLOCK; block++) begin : g_block
    kd_cpr_fine_block u_block (
        .clk                  (clk),
        .block_rotated_s7     (recomputed[BLOCK*block+CPR_WINDOW-1:BLOCK*block]),
        .block_coarse_angle_s7(fine_coarse_angle_s7[block]),
        .block_mode_16qam_s9  (fine_mode_16qam_s9),
        .block_raw_s15        (fine_raw_s15[block])
    );
  end

endmodule
