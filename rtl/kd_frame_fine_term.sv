// Reference term of one aligned lane for one fine-search metric.
module kd_frame_fine_term
  import kd_frame_pkg::*;
(
    input  logic        [2*DIFF_W-1:0] fine_term_data,  // u.re, u.im
    input  code_t                      fine_term_code,
    output logic signed [  DIFF_W-1:0] term_fine_re,
    output logic signed [  DIFF_W-1:0] term_fine_im
);

  typedef logic signed [DIFF_W-1:0] diff_t;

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

  diff_t data_re;
  diff_t data_im;

  assign data_re = fine_term_data[2*DIFF_W-1-:DIFF_W];
  assign data_im = fine_term_data[DIFF_W-1:0];

  always_comb begin
    if (fine_term_code[2]) begin
      {term_fine_re, term_fine_im} = rotate_term(data_re, data_im, fine_term_code[1:0]);
    end else begin
      term_fine_re = '0;
      term_fine_im = '0;
    end
  end

endmodule
