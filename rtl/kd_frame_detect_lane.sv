// Autocorrelation and energy window updates of one lane of the training detector.
module kd_frame_detect_lane
  import kd_frame_pkg::*;
(
    input  logic                        clk,
    input  kd_frame_zq_t                detect_lane_zq_s2,          // z(n)
    input  kd_frame_zq_t                detect_lane_half_s2,        // z(n-128)
    input  kd_frame_zq_t                detect_lane_full_s2,        // z(n-256)
    input  logic                        detect_lane_mask_half_s2,
    input  logic                        detect_lane_mask_full_s2,
    output logic signed  [WINDOW_W-1:0] lane_detect_step_re_s4,
    output logic signed  [WINDOW_W-1:0] lane_detect_step_im_s4,
    output logic signed  [WINDOW_W-1:0] lane_detect_step_energy_s4
);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [WINDOW_W-1:0] window_t;

  typedef struct packed {
    product_t k1;
    product_t k2;
    product_t k3;
  } gauss_t;

  // a * conj(b) with three multiplies: k1 = br(ar + ai), k2 = ar(-bi - br), k3 = ai(br - bi).
  function automatic gauss_t conj_product(input kd_frame_zq_t a, input kd_frame_zq_t b);
    gauss_t result;
    result.k1 = PRODUCT_W'(b.re * (PRODUCT_W'(a.re) + PRODUCT_W'(a.im)));
    result.k2 = PRODUCT_W'(a.re * (-PRODUCT_W'(b.im) - PRODUCT_W'(b.re)));
    result.k3 = PRODUCT_W'(a.im * (PRODUCT_W'(b.re) - PRODUCT_W'(b.im)));
    return result;
  endfunction

  // PRODUCTS
  // Words from before the first write read as zero on both sides of the running sums, which keeps
  // the sums consistent and keeps unwritten RAM out of them.
  kd_frame_zq_t half;
  kd_frame_zq_t full;

  assign half = detect_lane_mask_half_s2 ? '0 : detect_lane_half_s2;
  assign full = detect_lane_mask_full_s2 ? '0 : detect_lane_full_s2;

  gauss_t                    lag_new_s3;  // z(n) conj(z(n-128))
  gauss_t                    lag_old_s3;  // z(n-128) conj(z(n-256))
  logic   [1:0][POWER_W-1:0] power_new_s3;
  logic   [1:0][POWER_W-1:0] power_old_s3;

  always_ff @(posedge clk) begin
    lag_new_s3      <= conj_product(detect_lane_zq_s2, half);
    lag_old_s3      <= conj_product(half, full);
    power_new_s3[0] <= POWER_W'(detect_lane_zq_s2.re * detect_lane_zq_s2.re);
    power_new_s3[1] <= POWER_W'(detect_lane_zq_s2.im * detect_lane_zq_s2.im);
    power_old_s3[0] <= POWER_W'(full.re * full.re);
    power_old_s3[1] <= POWER_W'(full.im * full.im);
  end

  // WINDOW UPDATES
  // The correlation window gains d(n) and loses d(n-128), and the energy window (256 symbols)
  // gains |z(n)|^2 and loses |z(n-256)|^2. Each update is two levels of two-input adds.
  always_ff @(posedge clk) begin
    lane_detect_step_re_s4 <= WINDOW_W'(lag_new_s3.k1 - lag_new_s3.k3)
        - WINDOW_W'(lag_old_s3.k1 - lag_old_s3.k3);
    lane_detect_step_im_s4 <= WINDOW_W'(lag_new_s3.k1 + lag_new_s3.k2)
        - WINDOW_W'(lag_old_s3.k1 + lag_old_s3.k2);
    lane_detect_step_energy_s4 <= (window_t'(power_new_s3[0]) + window_t'(power_new_s3[1]))
        - (window_t'(power_old_s3[0]) + window_t'(power_old_s3[1]));
  end

endmodule
