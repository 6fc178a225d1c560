// One fine-search metric of an aligned word, summed across the lanes.
module kd_frame_fine_word
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic [P-1:0][2*DIFF_W-1:0] fine_word_data,  // u.re, u.im per aligned lane
    input code_t [P-1:0] fine_word_code,  // reference step per lane
    output logic signed [FINE_TREE_W-1:0] word_fine_re,
    output logic signed [FINE_TREE_W-1:0] word_fine_im
);

  // TERMS
  logic signed [DIFF_W-1:0] term_re[P];
  logic signed [DIFF_W-1:0] term_im[P];

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    kd_frame_fine_term u_term (
        .fine_term_data(fine_word_data[lane]),
        .fine_term_code(fine_word_code[lane]),
        .term_fine_re  (term_re[lane]),
        .term_fine_im  (term_im[lane])
    );
  end

  // LANE SUMS
  kd_frame_tree #(
      .COUNT(P),
      .IN_W (DIFF_W)
  ) u_tree_re (
      .clk     (clk),
      .tree_in (term_re),
      .tree_out(word_fine_re)
  );

  kd_frame_tree #(
      .COUNT(P),
      .IN_W (DIFF_W)
  ) u_tree_im (
      .clk     (clk),
      .tree_in (term_im),
      .tree_out(word_fine_im)
  );

endmodule
