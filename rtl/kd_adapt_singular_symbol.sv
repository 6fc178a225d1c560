// Cross and power products of one coarse X and Y symbol pair, for the singularity measure.
module kd_adapt_singular_symbol
  import kd_pkg::*;
#(
    localparam int COARSE_W  = SYM_W - 4,
    localparam int PRODUCT_W = 2 * COARSE_W + 1
) (
    input  logic                        clk,
    input  kd_sym_t                     symbol_x_s10,
    input  kd_sym_t                     symbol_y_s10,
    output logic signed [PRODUCT_W-1:0] product_s11 [4]  // X conj Y re, im, |X|^2, |Y|^2
);

  logic signed [COARSE_W-1:0] xr;
  logic signed [COARSE_W-1:0] xi;
  logic signed [COARSE_W-1:0] yr;
  logic signed [COARSE_W-1:0] yi;

  assign xr = COARSE_W'(symbol_x_s10.re >>> 4);
  assign xi = COARSE_W'(symbol_x_s10.im >>> 4);
  assign yr = COARSE_W'(symbol_y_s10.re >>> 4);
  assign yi = COARSE_W'(symbol_y_s10.im >>> 4);

  always_ff @(posedge clk) begin
    product_s11[0] <= PRODUCT_W'(xr * yr) + PRODUCT_W'(xi * yi);
    product_s11[1] <= PRODUCT_W'(xi * yr) - PRODUCT_W'(xr * yi);
    product_s11[2] <= PRODUCT_W'(xr * xr) + PRODUCT_W'(xi * xi);
    product_s11[3] <= PRODUCT_W'(yr * yr) + PRODUCT_W'(yi * yi);
  end

endmodule
