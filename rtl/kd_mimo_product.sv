// One complex tap product of a symbol slice, as three real multiplies.
module kd_mimo_product
  import kd_pkg::*;
#(
    localparam int SUM_W     = SMP_W + 1,
    localparam int TAP_SUM_W = TAP_W + 1,
    localparam int PROD_W    = SMP_W + TAP_SUM_W
) (
    input  logic                        clk,
    input  logic signed [    SMP_W-1:0] sample_re_s1,
    input  logic signed [    SUM_W-1:0] sample_sum_s1,   // re + im
    input  logic signed [    SUM_W-1:0] sample_diff_s1,  // im - re
    input  logic signed [    TAP_W-1:0] tap_re,
    input  logic signed [    TAP_W-1:0] tap_im,
    input  logic signed [TAP_SUM_W-1:0] tap_sum,         // re + im
    output logic signed [   PROD_W-1:0] k1_s2,
    output logic signed [   PROD_W-1:0] k2_s2,
    output logic signed [   PROD_W-1:0] k3_s2
);

  // With x = a + jb and w = c + jd, k1 = a(c + d), k2 = d(a + b) and k3 = c(b - a), so the
  // product is k1 - k2 + j(k1 + k3).
  always_ff @(posedge clk) begin
    k1_s2 <= sample_re_s1 * tap_sum;
    k2_s2 <= tap_im * sample_sum_s1;
    k3_s2 <= tap_re * sample_diff_s1;
  end

endmodule
