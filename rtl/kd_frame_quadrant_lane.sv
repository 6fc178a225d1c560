// Training correlation term of one lane at the phase-search output.
module kd_frame_quadrant_lane
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input kd_sym_t quadrant_lane_symbol_q1,
    input logic [1:0] quadrant_lane_bits_q1,  // training symbol signs
    input logic quadrant_lane_training_q1,  // the lane holds a training symbol
    input logic quadrant_lane_conj_q1,
    output logic signed [NOISE_TERM_W-1:0] lane_quadrant_re_q1,
    output logic signed [NOISE_TERM_W-1:0] lane_quadrant_im_q1
);

  // c conj(t) for t = (1 - 2 c0) + j (1 - 2 c1), with the Q sign flipped for the conjugate.
  logic signed [NOISE_TERM_W-1:0] re;
  logic signed [NOISE_TERM_W-1:0] im;
  logic                           negative_i;
  logic                           negative_q;

  assign re         = NOISE_TERM_W'(quadrant_lane_symbol_q1.re);
  assign im         = NOISE_TERM_W'(quadrant_lane_symbol_q1.im);
  assign negative_i = quadrant_lane_bits_q1[0];
  assign negative_q = quadrant_lane_bits_q1[1] ^ quadrant_lane_conj_q1;

  always_comb begin
    if (!quadrant_lane_training_q1) begin
      lane_quadrant_re_q1 = '0;
      lane_quadrant_im_q1 = '0;
    end else begin
      lane_quadrant_re_q1 =
          known_term(quadrant_lane_symbol_q1, quadrant_lane_bits_q1, quadrant_lane_conj_q1);
      lane_quadrant_im_q1 = (negative_i ? -im : im) - (negative_q ? -re : re);
    end
  end

endmodule
