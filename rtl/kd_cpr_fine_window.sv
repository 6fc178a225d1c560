// Window metrics of the fine search of one block, summed across its 33 symbols.
module kd_cpr_fine_window
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input  logic                                        clk,
    input  kd_cpr_dist_t   [CPR_WINDOW-1:0][NANGLE-1:0] window_dist_s10,
    output kd_cpr_metric_t [    NANGLE-1:0]             window_metric_s13
);

  localparam int NGROUP = 8;  // groups of four in the first 32 window symbols

  // GROUPS OF FOUR
  logic [NANGLE-1:0][NGROUP-1:0][QUAD_W-1:0] group_s11;
  kd_cpr_dist_t [NANGLE-1:0] extra_s11;

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int group = 0; group < NGROUP; group++) begin
        group_s11[angle][group] <=
            (QUAD_W'(window_dist_s10[4*group][angle]) +
             QUAD_W'(window_dist_s10[4*group+1][angle])) +
            (QUAD_W'(window_dist_s10[4*group+2][angle]) +
             QUAD_W'(window_dist_s10[4*group+3][angle]));
      end
      extra_s11[angle] <= window_dist_s10[CPR_WINDOW-1][angle];
    end
  end

  // HALVES
  logic [NANGLE-1:0][1:0][PAIR_W-1:0] half_s12;
  kd_cpr_dist_t [NANGLE-1:0] extra_s12;

  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      for (int half = 0; half < 2; half++) begin
        half_s12[angle][half] <=
            (PAIR_W'(group_s11[angle][4*half]) + PAIR_W'(group_s11[angle][4*half+1])) +
            (PAIR_W'(group_s11[angle][4*half+2]) + PAIR_W'(group_s11[angle][4*half+3]));
      end
    end
    extra_s12 <= extra_s11;
  end

  // WINDOW
  always_ff @(posedge clk) begin
    for (int angle = 0; angle < NANGLE; angle++) begin
      window_metric_s13[angle] <= SEARCH_W'(half_s12[angle][0]) + SEARCH_W'(half_s12[angle][1]) +
          SEARCH_W'(extra_s12[angle]);
    end
  end

endmodule
