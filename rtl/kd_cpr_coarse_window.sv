// Window metrics of the coarse search, summed across the lanes of one polarization.
module kd_cpr_coarse_window
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                                    clk,
    input  kd_cpr_dist_t   [     P-1:0][NANGLE-1:0] window_dist_s3,
    output kd_cpr_metric_t [NBLOCK-1:0][NANGLE-1:0] window_metric_s6
);

  localparam int NQUAD = P / 4;
  localparam int NOCTET = P / 8;

  // QUADS AND SINGLES
  // Every window is two 16-symbol pairs of octets plus the single symbol 8 lanes into the next
  // block, so the octet and pair sums are shared by neighbouring windows.
  logic [NANGLE-1:0][NQUAD-1:0][QUAD_W-1:0] quad_s4;
  kd_cpr_dist_t [NANGLE-1:0][NBLOCK-1:0] single_s4;
  kd_cpr_dist_t [NANGLE-1:0][NBLOCK-1:0] single_s5;

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int quad = 0; quad < NQUAD; quad++) begin
        quad_s4[angle][quad] <= (QUAD_W'(window_dist_s3[4*quad][angle]) +
                                 QUAD_W'(window_dist_s3[4*quad+1][angle])) +
                                (QUAD_W'(window_dist_s3[4*quad+2][angle]) +
                                 QUAD_W'(window_dist_s3[4*quad+3][angle]));
      end
      for (int block = 0; block < NBLOCK; block++) begin
        single_s4[angle][block] <= window_dist_s3[BLOCK*block+8][angle];
      end
    end
    single_s5 <= single_s4;
  end

  // OCTETS AND PAIRS
  // Pair m covers octets 2m-1 and 2m, so pair 0 takes the last octet of the previous word.
  logic [NANGLE-1:0][NOCTET-1:0][OCTET_W-1:0] octet;
  logic [NANGLE-1:0][OCTET_W-1:0] octet_last;
  logic [NANGLE-1:0][NBLOCK-1:0][PAIR_W-1:0] pair_s5;
  logic [NANGLE-1:0][PAIR_W-1:0] pair_last;

  always_comb begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int index = 0; index < NOCTET; index++) begin
        octet[angle][index] = OCTET_W'(quad_s4[angle][2*index]) +
            OCTET_W'(quad_s4[angle][2*index+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      octet_last[angle] <= octet[angle][NOCTET-1];
      pair_s5[angle][0] <= PAIR_W'(octet_last[angle]) + PAIR_W'(octet[angle][0]);
      for (int pair = 1; pair < NBLOCK; pair++) begin
        pair_s5[angle][pair] <= PAIR_W'(octet[angle][2*pair-1]) + PAIR_W'(octet[angle][2*pair]);
      end
    end
  end

  // WINDOWS
  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      pair_last[angle] <= pair_s5[angle][NBLOCK-1];
      window_metric_s6[0][angle] <= SEARCH_W'(pair_last[angle]) + SEARCH_W'(pair_s5[angle][0]) +
          SEARCH_W'(single_s5[angle][0]);
      for (int block = 1; block < NBLOCK; block++) begin
        window_metric_s6[block][angle] <= SEARCH_W'(pair_s5[angle][block-1]) +
            SEARCH_W'(pair_s5[angle][block]) + SEARCH_W'(single_s5[angle][block]);
      end
    end
  end

endmodule
