// One T/2 input sample with the two pre-sums that every symbol slice reading it shares.
module kd_mimo_sample
  import kd_pkg::*;
#(
    localparam int SUM_W = SMP_W + 1
) (
    input  logic                    clk,
    input  kd_smp_t                 sample,
    output logic signed [SMP_W-1:0] sample_re_s1,
    output logic signed [SUM_W-1:0] sample_sum_s1,  // re + im
    output logic signed [SUM_W-1:0] sample_diff_s1  // im - re
);

  always_ff @(posedge clk) begin
    sample_re_s1   <= sample.re;
    sample_sum_s1  <= SUM_W'(sample.re) + SUM_W'(sample.im);
    sample_diff_s1 <= SUM_W'(sample.im) - SUM_W'(sample.re);
  end

endmodule
