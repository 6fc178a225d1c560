// Differential product and energy of one lane of the fine search.
module kd_frame_fine_lane
  import kd_frame_pkg::*;
(
    input  logic                           clk,
    input  kd_frame_zq_t                   fine_lane_zq_s1,      // z(n)
    input  kd_frame_zq_t                   fine_lane_before_s1,  // z(n-1)
    output logic         [FINE_LANE_W-1:0] lane_fine_data_s3,
    output logic         [FINE_LANE_W-1:0] lane_fine_prev_s3     // the same lane one word earlier
);

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // PRODUCTS
  // u(n) = z(n) conj(z(n-1)) with three multiplies, as in the detector.
  kd_frame_zq_t                    a;
  kd_frame_zq_t                    b;
  product_t                        k1_s2;
  product_t                        k2_s2;
  product_t                        k3_s2;
  logic         [1:0][POWER_W-1:0] power_s2;

  assign a = fine_lane_zq_s1;
  assign b = fine_lane_before_s1;

  always_ff @(posedge clk) begin
    k1_s2 <= PRODUCT_W'(b.re * (PRODUCT_W'(a.re) + PRODUCT_W'(a.im)));
    k2_s2 <= PRODUCT_W'(a.re * (-PRODUCT_W'(b.im) - PRODUCT_W'(b.re)));
    k3_s2 <= PRODUCT_W'(a.im * (PRODUCT_W'(b.re) - PRODUCT_W'(b.im)));
    power_s2[0] <= POWER_W'(a.re * a.re);
    power_s2[1] <= POWER_W'(a.im * a.im);
  end

  // SUMS
  always_ff @(posedge clk) begin
    product_t re;
    product_t im;
    re = k1_s2 - k3_s2;
    im = k1_s2 + k2_s2;
    lane_fine_data_s3 <= {
      diff_t'(re >>> DIFF_SHIFT), diff_t'(im >>> DIFF_SHIFT), power_s2[0] + power_s2[1]
    };
    lane_fine_prev_s3 <= lane_fine_data_s3;
  end

endmodule
