// Scaling, rounding and saturation of the four LLRs of one symbol.
module kd_demap_symbol
  import kd_pkg::*;
#(
    localparam int DIST_W    = SYM_W + 1,  // magnitude of a distance metric, up to 4096
    localparam int PRODUCT_W = DIST_W + SCALE_W
) (
    input logic clk,

    input  logic    [LLR_PER_SYM-1:0]             demap_negative_s2,
    input  logic    [LLR_PER_SYM-1:0][DIST_W-1:0] demap_magnitude_s2,
    input  logic    [    SCALE_W-1:0]             demap_scale_s2,
    output kd_llr_t [LLR_PER_SYM-1:0]             demap_llr_s4
);

  localparam int ROUND_SHIFT = 14;
  localparam int LLR_MAX = 31;

  typedef logic [PRODUCT_W-1:0] product_t;

  // STAGE 3: SCALE
  logic     [LLR_PER_SYM-1:0] demap_negative_s3;
  product_t [LLR_PER_SYM-1:0] demap_product_s3;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < LLR_PER_SYM; slot++) begin
      demap_negative_s3[slot] <= demap_negative_s2[slot];
      demap_product_s3[slot]  <= PRODUCT_W'(demap_magnitude_s2[slot]) * PRODUCT_W'(demap_scale_s2);
    end
  end

  // STAGE 4: ROUND AND SATURATE
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < LLR_PER_SYM; slot++) begin
      automatic
      product_t
      rounded = (demap_product_s3[slot] + PRODUCT_W'(1 << (ROUND_SHIFT - 1))) >> ROUND_SHIFT;
      automatic kd_llr_t size = (rounded > PRODUCT_W'(LLR_MAX)) ? LLR_W'(LLR_MAX) : LLR_W'(rounded);
      demap_llr_s4[slot] <= demap_negative_s3[slot] ? -size : size;
    end
  end

endmodule
