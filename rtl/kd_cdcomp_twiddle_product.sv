// Products of one sample with the cosine and sine magnitudes of a first-octant twiddle angle.
module kd_cdcomp_twiddle_product
  import kd_cdcomp_pkg::*;
  import kd_cdcomp_table_pkg::*;
#(
    parameter int ANGLE = 1  // 1/256 turn, from 1 to 32
) (
    input  logic               clk,
    input  kd_cdcomp_data_t    product_data_in,
    output kd_cdcomp_product_t product_data_out
);

  if (ANGLE < 1 || ANGLE > TWIDDLE_OCTANT) begin : g_angle_check
    $error("kd_cdcomp_twiddle_product angle %0d is outside the first octant", ANGLE);
  end

  localparam int COSINE_ENTRY = int'(twiddle_cos(8'(ANGLE)));
  localparam int SINE_ENTRY = int'(twiddle_sin(8'(ANGLE)));
  localparam logic signed [TWIDDLE_PRODUCT_W-1:0] COSINE = TWIDDLE_PRODUCT_W'(COSINE_ENTRY);
  localparam logic signed [TWIDDLE_PRODUCT_W-1:0] SINE = TWIDDLE_PRODUCT_W'(SINE_ENTRY);

  // PRODUCTS
  always_ff @(posedge clk) begin
    product_data_out.re_cosine <= TWIDDLE_PRODUCT_W'(product_data_in.re) * COSINE;
    product_data_out.re_sine   <= TWIDDLE_PRODUCT_W'(product_data_in.re) * SINE;
    product_data_out.im_cosine <= TWIDDLE_PRODUCT_W'(product_data_in.im) * COSINE;
    product_data_out.im_sine   <= TWIDDLE_PRODUCT_W'(product_data_in.im) * SINE;
  end

endmodule
