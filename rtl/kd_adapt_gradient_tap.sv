// Gradient of one tap: sixteen error and sample products summed over the block.
module kd_adapt_gradient_tap
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                clk,
    input  logic     [BLOCK-1:0][SMP_W-1:0]     sample_re_s38,    // the sample symbol l meets
    input  logic     [BLOCK-1:0][  SMP_W:0]     sample_sum_s38,   // re + im
    input  logic     [BLOCK-1:0][  SMP_W:0]     sample_diff_s38,  // re - im
    input  kd_err_t  [BLOCK-1:0]                error_s38,
    input  logic     [BLOCK-1:0][  ERR_W:0]     error_sum_s38,
    output kd_grad_t                            gradient_s42
);

  localparam int PRODUCT_W = SMP_W + ERR_W + 1;
  localparam int TERM_W = PRODUCT_W + 1;

  // STAGE 38: THREE MULTIPLIES
  // For u = a + jb and error e: k1 = a (e.re + e.im), k2 = e.im (a - b), k3 = e.re (a + b).
  logic signed [PRODUCT_W-1:0] k1_s39[BLOCK];
  logic signed [PRODUCT_W-1:0] k2_s39[BLOCK];
  logic signed [PRODUCT_W-1:0] k3_s39[BLOCK];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BLOCK; lane++) begin
      k1_s39[lane] <= PRODUCT_W'($signed(sample_re_s38[lane]) * $signed(error_sum_s38[lane]));
      k2_s39[lane] <= PRODUCT_W'(error_s38[lane].im * $signed(sample_diff_s38[lane]));
      k3_s39[lane] <= PRODUCT_W'(error_s38[lane].re * $signed(sample_sum_s38[lane]));
    end
  end

  // STAGE 39: PRODUCTS AND PAIRS
  logic signed [TERM_W:0] pair_re_s40[BLOCK/2];
  logic signed [TERM_W:0] pair_im_s40[BLOCK/2];

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < BLOCK / 2; pair++) begin
      pair_re_s40[pair] <= (TERM_W + 1)'(k1_s39[2*pair]) - (TERM_W + 1)'(k2_s39[2*pair])
          + (TERM_W + 1)'(k1_s39[2*pair+1]) - (TERM_W + 1)'(k2_s39[2*pair+1]);
      pair_im_s40[pair] <= (TERM_W + 1)'(k1_s39[2*pair]) - (TERM_W + 1)'(k3_s39[2*pair])
          + (TERM_W + 1)'(k1_s39[2*pair+1]) - (TERM_W + 1)'(k3_s39[2*pair+1]);
    end
  end

  // STAGE 40: QUADS AND OCTETS
  logic signed [GRAD_W-1:0] octet_re_s41[2];
  logic signed [GRAD_W-1:0] octet_im_s41[2];

  always_ff @(posedge clk) begin
    for (int octet = 0; octet < 2; octet++) begin
      octet_re_s41[octet] <= GRAD_W'(pair_re_s40[4*octet]) + GRAD_W'(pair_re_s40[4*octet+1])
          + GRAD_W'(pair_re_s40[4*octet+2]) + GRAD_W'(pair_re_s40[4*octet+3]);
      octet_im_s41[octet] <= GRAD_W'(pair_im_s40[4*octet]) + GRAD_W'(pair_im_s40[4*octet+1])
          + GRAD_W'(pair_im_s40[4*octet+2]) + GRAD_W'(pair_im_s40[4*octet+3]);
    end
  end

  // STAGE 41: BLOCK SUM
  always_ff @(posedge clk) begin
    gradient_s42.re <= octet_re_s41[0] + octet_re_s41[1];
    gradient_s42.im <= octet_im_s41[0] + octet_im_s41[1];
  end

endmodule
