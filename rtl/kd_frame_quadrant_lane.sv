// Training correlation term of one lane at the phase-search output.
module kd_frame_quadrant_lane
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input kd_sym_t cpr_lane_symbol,
    input logic [1:0] quadrant_lane_bits,  // training symbol signs
    input logic quadrant_lane_training,  // the lane holds a training symbol
    input logic quadrant_lane_conj,
    output logic signed [NOISE_TERM_W-1:0] lane_quadrant_re_q1,
    output logic signed [NOISE_TERM_W-1:0] lane_quadrant_im_q1
);

  // c conj(t) for t = (1 - 2 c0) + j (1 - 2 c1), with the Q sign flipped for the conjugate.
  logic signed [NOISE_TERM_W-1:0] re;
  logic signed [NOISE_TERM_W-1:0] im;
  logic                           negative_i;
  logic                           negative_q;

  assign re         = NOISE_TERM_W'(cpr_lane_symbol.re);
  assign im         = NOISE_TERM_W'(cpr_lane_symbol.im);
  assign negative_i = quadrant_lane_bits[0];
  assign negative_q = quadrant_lane_bits[1] ^ quadrant_lane_conj;

  always_ff @(posedge clk) begin
    if (!quadrant_lane_training) begin
      lane_quadrant_re_q1 <= '0;
      lane_quadrant_im_q1 <= '0;
    end else begin
      lane_quadrant_re_q1 <= known_term(cpr_lane_symbol, quadrant_lane_bits, quadrant_lane_conj);
      lane_quadrant_im_q1 <= (negative_i ? -im : im) - (negative_q ? -re : re);
    end
  end

endmodule
