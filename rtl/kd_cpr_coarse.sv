// Coarse phase search of one polarization over eight constant angles.
module kd_cpr_coarse
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                              clk,
    input  kd_sym_t [     P-1:0]              coarse_symbol_s0,
    input  logic                              coarse_mode_16qam_s1,
    output logic    [NBLOCK-1:0][ANGLE_W-1:0] coarse_angle_s7
);

  localparam int NQUAD = P / 4;
  localparam int NOCTET = P / 8;

  // ROTATION
  kd_cpr_rot_t [NANGLE-1:0][P-1:0] rotated_s1;

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int lane = 0; lane < P; lane++) begin
        rotated_s1[angle][lane] <= rotate_coarse(widen(coarse_symbol_s0[lane]), angle);
      end
    end
  end

  // DISTANCE
  kd_cpr_dist_t [NANGLE-1:0][P-1:0] dist_s2;

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int lane = 0; lane < P; lane++) begin
        dist_s2[angle][lane] <= distance(rotated_s1[angle][lane], coarse_mode_16qam_s1);
      end
    end
  end

  // QUADS AND SINGLES
  // Every window is two 16-symbol pairs of octets plus the single symbol 8 lanes into the next
  // block, so the octet and pair sums are shared by neighbouring windows.
  logic [NANGLE-1:0][NQUAD-1:0][QUAD_W-1:0] quad_s3;
  kd_cpr_dist_t [NANGLE-1:0][NBLOCK-1:0] single_s3;
  kd_cpr_dist_t [NANGLE-1:0][NBLOCK-1:0] single_s4;

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int quad = 0; quad < NQUAD; quad++) begin
        quad_s3[angle][quad] <= (QUAD_W'(dist_s2[angle][4*quad]) +
                                 QUAD_W'(dist_s2[angle][4*quad+1])) +
                                (QUAD_W'(dist_s2[angle][4*quad+2]) +
                                 QUAD_W'(dist_s2[angle][4*quad+3]));
      end
      for (int block = 0; block < NBLOCK; block++) begin
        single_s3[angle][block] <= dist_s2[angle][BLOCK*block+8];
      end
    end
    single_s4 <= single_s3;
  end

  // OCTETS AND PAIRS
  // Pair m covers octets 2m-1 and 2m, so pair 0 takes the last octet of the previous word.
  logic [NANGLE-1:0][NOCTET-1:0][OCTET_W-1:0] octet;
  logic [NANGLE-1:0][OCTET_W-1:0] octet_last;
  logic [NANGLE-1:0][NBLOCK-1:0][PAIR_W-1:0] pair_s4;
  logic [NANGLE-1:0][PAIR_W-1:0] pair_last;

  always_comb begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int index = 0; index < NOCTET; index++) begin
        octet[angle][index] = OCTET_W'(quad_s3[angle][2*index]) +
            OCTET_W'(quad_s3[angle][2*index+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      octet_last[angle] <= octet[angle][NOCTET-1];
      pair_s4[angle][0] <= PAIR_W'(octet_last[angle]) + PAIR_W'(octet[angle][0]);
      for (int pair = 1; pair < NBLOCK; pair++) begin
        pair_s4[angle][pair] <= PAIR_W'(octet[angle][2*pair-1]) + PAIR_W'(octet[angle][2*pair]);
      end
    end
  end

  // WINDOWS
  kd_cpr_metric_t [NBLOCK-1:0][NANGLE-1:0] window_s5;

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      pair_last[angle] <= pair_s4[angle][NBLOCK-1];
      window_s5[0][angle] <= SEARCH_W'(pair_last[angle]) + SEARCH_W'(pair_s4[angle][0]) +
          SEARCH_W'(single_s4[angle][0]);
      for (int block = 1; block < NBLOCK; block++) begin
        window_s5[block][angle] <= SEARCH_W'(pair_s4[angle][block-1]) +
            SEARCH_W'(pair_s4[angle][block]) + SEARCH_W'(single_s4[angle][block]);
      end
    end
  end

  // ARGMIN
  for (genvar block = 0; block < NBLOCK; block++) begin : g_argmin
    kd_cpr_argmin u_argmin (
        .clk             (clk),
        .argmin_metric_s0(window_s5[block]),
        .argmin_index_s2 (coarse_angle_s7[block])
    );
  end

endmodule
