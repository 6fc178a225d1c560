// One sample of a gradient row, moved by the aligner offset of its output, with its pre-adds.
module kd_adapt_gradient_sample
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    localparam int CHOICES = 2 * ALIGN_MAX + 1  // window samples for offsets +2 down to -2
) (
    input  logic                      clk,
    input  kd_smp_t     [CHOICES-1:0] window_s37,
    input  logic signed [ALIGN_W-1:0] align_s37,
    output logic signed [  SMP_W-1:0] sample_re_s38,
    output logic signed [    SMP_W:0] sample_sum_s38,  // re + im
    output logic signed [    SMP_W:0] sample_diff_s38  // re - im
);

  kd_smp_t sample;

  always_comb begin
    case (align_s37)
      ALIGN_W'(-2): sample = window_s37[4];
      ALIGN_W'(-1): sample = window_s37[3];
      ALIGN_W'(1):  sample = window_s37[1];
      ALIGN_W'(2):  sample = window_s37[0];
      default:      sample = window_s37[2];
    endcase
  end

  always_ff @(posedge clk) begin
    sample_re_s38   <= sample.re;
    sample_sum_s38  <= (SMP_W + 1)'(sample.re) + (SMP_W + 1)'(sample.im);
    sample_diff_s38 <= (SMP_W + 1)'(sample.re) - (SMP_W + 1)'(sample.im);
  end

endmodule
