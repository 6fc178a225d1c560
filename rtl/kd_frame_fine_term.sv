// Reference terms of one aligned lane for every candidate offset and reference.
module kd_frame_fine_term
  import kd_frame_pkg::*;
(
    input  logic        [     FINE_LANE_W-1:0]             fine_term_data,
    input  code_t       [                 1:0][ NCAND-1:0] fine_term_codes,      // X, Y columns
    input  logic                                           fine_term_energy_on,
    output logic        [         NMETRIC-1:0][DIFF_W-1:0] term_fine_re,
    output logic        [         NMETRIC-1:0][DIFF_W-1:0] term_fine_im,
    output logic signed [FINE_ENERGY_IN_W-1:0]             term_fine_energy
);

  typedef logic signed [DIFF_W-1:0] diff_t;

  // Reference step j^m removes as a multiply by j^-m. The conjugate reference has step -m.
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

  assign data_re = fine_term_data[FINE_LANE_W-1-:DIFF_W];
  assign data_im = fine_term_data[POWER_W+:DIFF_W];

  // Candidate d reads code 2 SPAN - d of this lane's window of columns.
  always_comb begin
    for (int candidate = 0; candidate < NCAND; candidate++) begin
      for (int reference = 0; reference < NREF; reference++) begin
        code_t                      code;
        logic  [               1:0] step;
        logic  [METRIC_INDEX_W-1:0] metric;
        metric = METRIC_INDEX_W'(candidate * NREF + reference);
        code   = fine_term_codes[reference%2][2*SPAN-candidate];
        step   = (reference >= 2) ? 2'(-code[1:0]) : code[1:0];
        if (code[2]) begin
          {term_fine_re[metric], term_fine_im[metric]} = rotate_term(data_re, data_im, step);
        end else begin
          term_fine_re[metric] = '0;
          term_fine_im[metric] = '0;
        end
      end
    end
    term_fine_energy = fine_term_energy_on ? FINE_ENERGY_IN_W'(fine_term_data[POWER_W-1:0]) : '0;
  end

endmodule
