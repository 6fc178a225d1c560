// Exact twiddle of a whole number of quarter turns, a swap and a sign change in two registers.
module kd_cdcomp_twiddle_rotate
  import kd_cdcomp_pkg::*;
#(
    parameter int TURNS = 0  // quarter turns of -j
) (
    input  logic            clk,
    input  kd_cdcomp_data_t rotate_data_in,
    output kd_cdcomp_data_t rotate_data_out
);

  kd_cdcomp_data_t rotated;
  kd_cdcomp_data_t rotated_s1;

  always_comb begin
    case (TURNS)
      1: begin
        rotated.re = rotate_data_in.im;
        rotated.im = -rotate_data_in.re;
      end
      2: begin
        rotated.re = -rotate_data_in.re;
        rotated.im = -rotate_data_in.im;
      end
      3: begin
        rotated.re = -rotate_data_in.im;
        rotated.im = rotate_data_in.re;
      end
      default: rotated = rotate_data_in;
    endcase
  end

  // The same two registers as the multiplying twiddles
  always_ff @(posedge clk) begin
    rotated_s1      <= rotated;
    rotate_data_out <= rotated_s1;
  end

endmodule
