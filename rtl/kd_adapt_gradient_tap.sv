// Step of one tap: sixteen error and sample products summed over the block, then scaled.
module kd_adapt_gradient_tap
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    parameter int TAP = 0
) (
    input  logic                                    clk,
    input  logic    [SUB_WINDOW-1:0][SMP_W-1:0]     row_re_s38,
    input  logic    [SUB_WINDOW-1:0][  SMP_W:0]     row_sum_s38,   // re + im
    input  logic    [SUB_WINDOW-1:0][  SMP_W:0]     row_diff_s38,  // re - im
    input  kd_err_t [     BLOCK-1:0]                error_s38,
    input  logic    [     BLOCK-1:0][  ERR_W:0]     error_sum_s38,
    input  logic    [   SHIFT_W-1:0]                mu_s42,
    output kd_grad_t                                delta_s43
);

  localparam int PRODUCT_W = SMP_W + ERR_W + 1;
  localparam int TERM_W = PRODUCT_W + 1;

  // STAGE 38: THREE MULTIPLIES
  // For u = a + jb and error e: k1 = a (e.re + e.im), k2 = e.im (a - b), k3 = e.re (a + b).
  logic signed [PRODUCT_W-1:0] k1_s39[BLOCK];
  logic signed [PRODUCT_W-1:0] k2_s39[BLOCK];
  logic signed [PRODUCT_W-1:0] k3_s39[BLOCK];

  // Symbol l meets sample 2l + 14 - t of the row.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BLOCK; lane++) begin
      k1_s39[lane] <= PRODUCT_W'($signed(row_re_s38[2*lane+2*CENTRE-TAP])
          * $signed(error_sum_s38[lane]));
      k2_s39[lane] <= PRODUCT_W'(error_s38[lane].im
          * $signed(row_diff_s38[2*lane+2*CENTRE-TAP]));
      k3_s39[lane] <= PRODUCT_W'(error_s38[lane].re
          * $signed(row_sum_s38[2*lane+2*CENTRE-TAP]));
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
  kd_grad_t gradient_s42;

  always_ff @(posedge clk) begin
    gradient_s42.re <= octet_re_s41[0] + octet_re_s41[1];
    gradient_s42.im <= octet_im_s41[0] + octet_im_s41[1];
  end

  // STAGE 42: STEP SHIFT
  always_ff @(posedge clk) begin
    delta_s43.re <= gradient_s42.re >>> mu_s42;
    delta_s43.im <= gradient_s42.im >>> mu_s42;
  end

endmodule
