// Registered radix-4 butterfly with a rounded halving of every output.
module kd_cdcomp_bfly4
  import kd_cdcomp_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input  logic                  clk,
    input  kd_cdcomp_data_t [3:0] bfly_data_in,
    output kd_cdcomp_data_t [3:0] bfly_data_out
);

  localparam int SUM_W = DATA_W + 2;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } wide_t;

  wide_t even_sum;  // x0 + x2, plus the rounding bit
  wide_t even_diff;  // x0 - x2, plus the rounding bit
  wide_t odd_sum;
  wide_t odd_diff;
  wide_t [3:0] result;

  // FIRST LEVEL
  // The rounding bit goes into both even terms because every output holds exactly one of them.
  always_comb begin
    even_sum.re  = SUM_W'(bfly_data_in[0].re) + SUM_W'(bfly_data_in[2].re) + SUM_W'(1);
    even_sum.im  = SUM_W'(bfly_data_in[0].im) + SUM_W'(bfly_data_in[2].im) + SUM_W'(1);
    even_diff.re = SUM_W'(bfly_data_in[0].re) - SUM_W'(bfly_data_in[2].re) + SUM_W'(1);
    even_diff.im = SUM_W'(bfly_data_in[0].im) - SUM_W'(bfly_data_in[2].im) + SUM_W'(1);
    odd_sum.re   = SUM_W'(bfly_data_in[1].re) + SUM_W'(bfly_data_in[3].re);
    odd_sum.im   = SUM_W'(bfly_data_in[1].im) + SUM_W'(bfly_data_in[3].im);
    odd_diff.re  = SUM_W'(bfly_data_in[1].re) - SUM_W'(bfly_data_in[3].re);
    odd_diff.im  = SUM_W'(bfly_data_in[1].im) - SUM_W'(bfly_data_in[3].im);
  end

  // SECOND LEVEL
  // Forward output 1 takes -j times the odd difference, the inverse takes +j.
  always_comb begin
    result[0].re = even_sum.re + odd_sum.re;
    result[0].im = even_sum.im + odd_sum.im;
    result[2].re = even_sum.re - odd_sum.re;
    result[2].im = even_sum.im - odd_sum.im;
    if (!INVERSE) begin
      result[1].re = even_diff.re + odd_diff.im;
      result[1].im = even_diff.im - odd_diff.re;
      result[3].re = even_diff.re - odd_diff.im;
      result[3].im = even_diff.im + odd_diff.re;
    end else begin
      result[1].re = even_diff.re - odd_diff.im;
      result[1].im = even_diff.im + odd_diff.re;
      result[3].re = even_diff.re + odd_diff.im;
      result[3].im = even_diff.im - odd_diff.re;
    end
  end

  // HALVE AND REGISTER
  // The top guard bit is dropped, the range bound of the unit note keeps it a sign copy.
  always_ff @(posedge clk) begin
    for (int output_index = 0; output_index < 4; output_index++) begin
      bfly_data_out[output_index].re <= result[output_index].re[DATA_W:1];
      bfly_data_out[output_index].im <= result[output_index].im[DATA_W:1];
    end
  end

endmodule
