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

  localparam int WINDOW = CPR_WINDOW;
  localparam int EXTENDED = P + BLOCK + 1;  // lanes -24 .. P-8 around the word
  localparam int NGROUP = 8;  // groups of four in the first 32 window symbols

  // EXTENDED WORD
  kd_sym_t [EXTENDED-1:0] extended;

  always_comb begin
    for (int index = 0; index < EXTENDED; index++) begin
      extended[index] = (index < HISTORY) ? fine_history_s7[index] : fine_symbol_s7[index-HISTORY];
    end
  end

  // COARSE WINNER
  // We repeat the coarse rotations here and select, because holding all eight rotated words
  // through the coarse search costs more flops than the shift-add logic.
  kd_cpr_rot_t [NANGLE-1:0][EXTENDED-1:0] recomputed;
  kd_cpr_rot_t [NBLOCK-1:0][  WINDOW-1:0] selected_s8;

  always_comb begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int index = 0; index < EXTENDED; index++) begin
        recomputed[angle][index] = rotate_coarse(widen(extended[index]), angle);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < NBLOCK; block++) begin
      for (int symbol = 0; symbol < WINDOW; symbol++) begin
        selected_s8[block][symbol] <= recomputed[fine_coarse_angle_s7[block]][BLOCK*block+symbol];
      end
    end
  end

  // FINE ROTATION
  kd_cpr_rot_t [NBLOCK-1:0][NANGLE-1:0][WINDOW-1:0] rotated_s9;

  always_ff @(posedge clk) begin
    for (int block = 0; block < NBLOCK; block++) begin
      for (int angle = 0; angle < NANGLE; angle++) begin
        for (int symbol = 0; symbol < WINDOW; symbol++) begin
          rotated_s9[block][angle][symbol] <= rotate_fine(selected_s8[block][symbol], angle);
        end
      end
    end
  end

  // DISTANCE
  kd_cpr_dist_t [NBLOCK-1:0][NANGLE-1:0][WINDOW-1:0] dist_s10;

  always_ff @(posedge clk) begin
    for (int block = 0; block < NBLOCK; block++) begin
      for (int angle = 0; angle < NANGLE; angle++) begin
        for (int symbol = 0; symbol < WINDOW; symbol++) begin
          dist_s10[block][angle][symbol] <=
              distance(rotated_s9[block][angle][symbol], fine_mode_16qam_s9);
        end
      end
    end
  end

  // WINDOW SUMS
  logic [NBLOCK-1:0][NANGLE-1:0][NGROUP-1:0][QUAD_W-1:0] group_s11;
  kd_cpr_dist_t [NBLOCK-1:0][NANGLE-1:0] extra_s11;
  logic [NBLOCK-1:0][NANGLE-1:0][1:0][PAIR_W-1:0] half_s12;
  kd_cpr_dist_t [NBLOCK-1:0][NANGLE-1:0] extra_s12;
  kd_cpr_metric_t [NBLOCK-1:0][NANGLE-1:0] window_s13;

  always_ff @(posedge clk) begin
    for (int block = 0; block < NBLOCK; block++) begin
      for (int angle = 0; angle < NANGLE; angle++) begin
        for (int group = 0; group < NGROUP; group++) begin
          group_s11[block][angle][group] <=
              (QUAD_W'(dist_s10[block][angle][4*group]) +
               QUAD_W'(dist_s10[block][angle][4*group+1])) +
              (QUAD_W'(dist_s10[block][angle][4*group+2]) +
               QUAD_W'(dist_s10[block][angle][4*group+3]));
        end
        extra_s11[block][angle] <= dist_s10[block][angle][WINDOW-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < NBLOCK; block++) begin
      for (int angle = 0; angle < NANGLE; angle++) begin
        for (int half = 0; half < 2; half++) begin
          half_s12[block][angle][half] <=
              (PAIR_W'(group_s11[block][angle][4*half]) +
               PAIR_W'(group_s11[block][angle][4*half+1])) +
              (PAIR_W'(group_s11[block][angle][4*half+2]) +
               PAIR_W'(group_s11[block][angle][4*half+3]));
        end
      end
    end
    extra_s12 <= extra_s11;
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < NBLOCK; block++) begin
      for (int angle = 0; angle < NANGLE; angle++) begin
        window_s13[block][angle] <= SEARCH_W'(half_s12[block][angle][0]) +
            SEARCH_W'(half_s12[block][angle][1]) + SEARCH_W'(extra_s12[block][angle]);
      end
    end
  end

  // COARSE ANGLE DELAY
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s8;
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s9;
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s10;
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s11;
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s12;
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s13;
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s14;
  logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_s15;

  always_ff @(posedge clk) begin
    coarse_s8  <= fine_coarse_angle_s7;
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
  logic [NBLOCK-1:0][ANGLE_W-1:0] fine_s15;

  for (genvar block = 0; block < NBLOCK; block++) begin : g_argmin
    kd_cpr_argmin u_argmin (
        .clk             (clk),
        .argmin_metric_s0(window_s13[block]),
        .argmin_index_s2 (fine_s15[block])
    );

    assign fine_raw_s15[block] = {coarse_s15[block], fine_s15[block], 2'b10};
  end

endmodule
