// Fine phase search of one polarization around the coarse winner of each block.
module kd_cpr_fine
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  kd_sym_t     [      P-1:0]              fine_symbol_s6,
    input  kd_sym_t     [HISTORY-1:0]              fine_history_s6,
    input  logic        [ NBLOCK-1:0][ANGLE_W-1:0] fine_coarse_angle_s7,
    input  logic                                   fine_mode_16qam_s8,
    output kd_cpr_raw_t [ NBLOCK-1:0]              fine_raw_s15
);

  localparam int EXTENDED = P + BLOCK + 1;  // lanes -24 .. P-8 around the word

  // EXTENDED WORD
  kd_sym_t [EXTENDED-1:0] extended_s6;

  always_comb begin
    for (int index = 0; index < EXTENDED; index++) begin
      extended_s6[index] = (index < HISTORY) ? fine_history_s6[index] :
          fine_symbol_s6[index-HISTORY];
    end
  end

  // SYMBOLS
  // Window b is symbols 16b to 16b+32 of the extended word, so a symbol lies in one to three
  // windows. Each symbol is registered and rotated once, selected with the angle of every block
  // it serves, from the last such block down, and measured at the fine offsets once per block.
  kd_cpr_dist_t [NBLOCK-1:0][CPR_WINDOW-1:0][NANGLE-1:0] dist_s10;

  for (genvar index = 0; index < EXTENDED; index++) begin : g_symbol
    localparam int LAST = (index / BLOCK < NBLOCK) ? index / BLOCK : NBLOCK - 1;
    localparam int FIRST = (index < CPR_WINDOW) ? 0 : (index - CPR_WINDOW + BLOCK) / BLOCK;
    localparam int NWINDOW = LAST - FIRST + 1;

    logic [NWINDOW-1:0][ANGLE_W-1:0] angle;
    kd_cpr_dist_t [NWINDOW-1:0][NANGLE-1:0] symbol_dist_s10;

    for (genvar window = 0; window < NWINDOW; window++) begin : g_window
      assign angle[window] = fine_coarse_angle_s7[LAST-window];
      assign dist_s10[LAST-window][index-BLOCK*(LAST-window)] = symbol_dist_s10[window];
    end

    kd_cpr_fine_select #(
        .NWINDOW(NWINDOW)
    ) u_select (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .select_symbol_s6      (extended_s6[index]),
        .select_coarse_angle_s7(angle),
        .select_mode_16qam_s8  (fine_mode_16qam_s8),
        .select_dist_s10       (symbol_dist_s10)
    );
  end

  // BLOCKS
  for (genvar block = 0; block < NBLOCK; block++) begin : g_block
    kd_cpr_fine_block u_block (
        .clk                  (clk),
        .block_dist_s10       (dist_s10[block]),
        .block_coarse_angle_s7(fine_coarse_angle_s7[block]),
        .block_raw_s15        (fine_raw_s15[block])
    );
  end

endmodule
