// Registered radix-2 butterfly, halving only in the inverse transform.
module kd_cdcomp_bfly2
  import kd_cdcomp_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input  logic                  clk,
    input  kd_cdcomp_data_t [1:0] bfly_data_in,
    output kd_cdcomp_data_t [1:0] bfly_data_out
);

  localparam int SUM_W = DATA_W + 2;
  localparam int ROUND = INVERSE ? 1 : 0;

  typedef logic signed [SUM_W-1:0] sum_word_t;

  sum_word_t [1:0] result_re;
  sum_word_t [1:0] result_im;

  always_comb begin
    result_re[0] = SUM_W'(bfly_data_in[0].re) + SUM_W'(bfly_data_in[1].re) + SUM_W'(ROUND);
    result_im[0] = SUM_W'(bfly_data_in[0].im) + SUM_W'(bfly_data_in[1].im) + SUM_W'(ROUND);
    result_re[1] = SUM_W'(bfly_data_in[0].re) - SUM_W'(bfly_data_in[1].re) + SUM_W'(ROUND);
    result_im[1] = SUM_W'(bfly_data_in[0].im) - SUM_W'(bfly_data_in[1].im) + SUM_W'(ROUND);
  end

  // REGISTER
  // The forward stage keeps its growth, the unit note shows it stays inside DATA_W.
  always_ff @(posedge clk) begin
    for (int output_index = 0; output_index < 2; output_index++) begin
      if (INVERSE) begin
        bfly_data_out[output_index].re <= result_re[output_index][DATA_W:1];
        bfly_data_out[output_index].im <= result_im[output_index][DATA_W:1];
      end else begin
        bfly_data_out[output_index].re <= result_re[output_index][DATA_W-1:0];
        bfly_data_out[output_index].im <= result_im[output_index][DATA_W-1:0];
      end
    end
  end

endmodule
