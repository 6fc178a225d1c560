// Accumulated correlation and ranking magnitude of one fine-search metric.
module kd_frame_fine_metric
  import kd_frame_pkg::*;
(
    input  logic                          clk,
    input  logic signed [FINE_TREE_W-1:0] fine_metric_word_re,
    input  logic signed [FINE_TREE_W-1:0] fine_metric_word_im,
    input  logic                          fine_metric_add,
    input  logic                          fine_metric_restart,
    output logic signed [ FINE_SUM_W-1:0] metric_fine_sum_re,
    output logic signed [ FINE_SUM_W-1:0] metric_fine_sum_im,
    output logic        [ FINE_MAG_W-1:0] metric_fine_magnitude_m2
);

  typedef logic [FINE_SUM_W-1:0] abs_t;

  // ACCUMULATION
  always_ff @(posedge clk) begin
    if (fine_metric_add) begin
      metric_fine_sum_re <= (fine_metric_restart ? '0 : metric_fine_sum_re) +
          FINE_SUM_W'(fine_metric_word_re);
      metric_fine_sum_im <= (fine_metric_restart ? '0 : metric_fine_sum_im) +
          FINE_SUM_W'(fine_metric_word_im);
    end
  end

  // MAGNITUDE
  // max(|re|, |im|) + min(|re|, |im|) / 2 ranks the candidates, within 12 percent.
  abs_t abs_re_m1;
  abs_t abs_im_m1;

  always_ff @(posedge clk) begin
    abs_re_m1 <= metric_fine_sum_re[FINE_SUM_W-1] ? abs_t'(-metric_fine_sum_re)
        : abs_t'(metric_fine_sum_re);
    abs_im_m1 <= metric_fine_sum_im[FINE_SUM_W-1] ? abs_t'(-metric_fine_sum_im)
        : abs_t'(metric_fine_sum_im);
    if (abs_re_m1 >= abs_im_m1) begin
      metric_fine_magnitude_m2 <= FINE_MAG_W'(abs_re_m1) + FINE_MAG_W'(abs_im_m1 >> 1);
    end else begin
      metric_fine_magnitude_m2 <= FINE_MAG_W'(abs_im_m1) + FINE_MAG_W'(abs_re_m1 >> 1);
    end
  end

endmodule
