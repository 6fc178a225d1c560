// Rounded twiddle product, built from the first-octant products with the signs of its angle.
module kd_cdcomp_twiddle_sum
  import kd_cdcomp_pkg::*;
#(
    parameter bit SWAP            = 1'b0,  // the cosine magnitude is the smaller one
    parameter bit COSINE_NEGATIVE = 1'b0,
    parameter bit SINE_NEGATIVE   = 1'b0   // sign of the imaginary part of the twiddle
) (
    input  logic               clk,
    input  kd_cdcomp_product_t sum_data_in,
    output kd_cdcomp_data_t    sum_data_out
);

  localparam logic signed [TWIDDLE_PRODUCT_W-1:0] HALF = 1 <<< (TWIDDLE_FRAC - 1);

  logic signed [TWIDDLE_PRODUCT_W-1:0] re_cosine;
  logic signed [TWIDDLE_PRODUCT_W-1:0] re_sine;
  logic signed [TWIDDLE_PRODUCT_W-1:0] im_cosine;
  logic signed [TWIDDLE_PRODUCT_W-1:0] im_sine;
  // verilator lint_off UNUSEDSIGNAL
  // The rounded-off fraction is dropped.
  logic signed [TWIDDLE_PRODUCT_W-1:0] sum_re;
  logic signed [TWIDDLE_PRODUCT_W-1:0] sum_im;
  // verilator lint_on UNUSEDSIGNAL

  // MAGNITUDES OF THIS ANGLE
  always_comb begin
    re_cosine = SWAP ? sum_data_in.re_sine : sum_data_in.re_cosine;
    re_sine   = SWAP ? sum_data_in.re_cosine : sum_data_in.re_sine;
    im_cosine = SWAP ? sum_data_in.im_sine : sum_data_in.im_cosine;
    im_sine   = SWAP ? sum_data_in.im_cosine : sum_data_in.im_sine;
  end

  // ROUNDED SUM
  // Only the bits up to the top of the result are formed. They equal those of the full sum, so
  // the result is the exact product rounded.
  always_comb begin
    sum_re = HALF;
    sum_im = HALF;
    if (COSINE_NEGATIVE) begin
      sum_re -= re_cosine;
      sum_im -= im_cosine;
    end else begin
      sum_re += re_cosine;
      sum_im += im_cosine;
    end
    if (SINE_NEGATIVE) begin
      sum_re += im_sine;
      sum_im -= re_sine;
    end else begin
      sum_re -= im_sine;
      sum_im += re_sine;
    end
  end

  always_ff @(posedge clk) begin
    sum_data_out.re <= sum_re[TWIDDLE_FRAC+:DATA_W];
    sum_data_out.im <= sum_im[TWIDDLE_FRAC+:DATA_W];
  end

endmodule
