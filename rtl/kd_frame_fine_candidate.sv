// One candidate offset of the fine search against the four references, summed across the lanes.
module kd_frame_fine_candidate
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic [P-1:0][2*DIFF_W-1:0] fine_candidate_data,  // u.re, u.im per aligned lane
    input code_t [NREF-1:0][P-1:0] fine_candidate_code,  // reference step per lane
    output logic [NREF-1:0][FINE_TREE_W-1:0] candidate_fine_re,
    output logic [NREF-1:0][FINE_TREE_W-1:0] candidate_fine_im
);

  localparam int QUAD_W = DIFF_W + 2;  // sum of four terms

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [QUAD_W-1:0] diff_quad_t;

  // Reference step j^m removes as a multiply by j^-m.
  function automatic logic [2*DIFF_W-1:0] rotate_term(input diff_t re, input diff_t im,
                                                      input logic [1:0] step);
    case (step)
      2'd0:    return {re, im};
      2'd1:    return {im, -re};
      2'd2:    return {-re, -im};
      default: return {-im, re};
    endcase
  endfunction

  // TERMS AND LANE SUMS
  // The lanes stay in a loop rather than a module each, because 68 P instances of a term would
  // slow the merge of identical copies in make synth far more than their logic.
  for (genvar reference = 0; reference < NREF; reference++) begin : g_reference
    diff_t term_re[P];
    diff_t term_im[P];

    always_comb begin
      for (int lane = 0; lane < P; lane++) begin
        if (fine_candidate_code[reference][lane][2]) begin
          {term_re[lane], term_im[lane]} = rotate_term(
            fine_candidate_data[lane][2*DIFF_W-1-:DIFF_W],
            fine_candidate_data[lane][DIFF_W-1:0],
            fine_candidate_code[reference][lane][1:0]
          );
        end else begin
          term_re[lane] = '0;
          term_im[lane] = '0;
        end
      end
    end

    // FIRST TWO LEVELS
    // The first two adds of each tree are done here, on the terms, and registered, so the path
    // from the aligned word ends at a register of this module and not at a port of the tree.
    diff_quad_t quad_re[P/4];
    diff_quad_t quad_im[P/4];

    always_ff @(posedge clk) begin
      for (int quad = 0; quad < P / 4; quad++) begin
        quad_re[quad] <= (QUAD_W'(term_re[4*quad]) + QUAD_W'(term_re[4*quad+1]))
            + (QUAD_W'(term_re[4*quad+2]) + QUAD_W'(term_re[4*quad+3]));
        quad_im[quad] <= (QUAD_W'(term_im[4*quad]) + QUAD_W'(term_im[4*quad+1]))
            + (QUAD_W'(term_im[4*quad+2]) + QUAD_W'(term_im[4*quad+3]));
      end
    end

    // REMAINING LEVELS
    kd_frame_tree #(
        .COUNT(P / 4),
        .IN_W (QUAD_W)
    ) u_tree_re (
        .clk     (clk),
        .tree_in (quad_re),
        .tree_out(candidate_fine_re[reference])
    );

    kd_frame_tree #(
        .COUNT(P / 4),
        .IN_W (QUAD_W)
    ) u_tree_im (
        .clk     (clk),
        .tree_in (quad_im),
        .tree_out(candidate_fine_im[reference])
    );
  end

endmodule
