// Scaling, rounding and saturation of the four LLRs of one symbol.
module kd_demap_symbol
  import kd_pkg::*;
#(
    localparam int NDIM      = 2,
    localparam int MAG_W     = SYM_W,            // magnitude of one coordinate, up to 4096
    localparam int PRODUCT_W = MAG_W + SCALE_W,
    localparam int SUM_W     = PRODUCT_W + 1     // twice a product, or the sum, in range
) (
    input logic clk,

    input  logic    [       NDIM-1:0][MAG_W-1:0] demap_magnitude_s2,
    input  logic    [       NDIM-1:0]            demap_negative_s2,
    input  logic    [       NDIM-1:0]            demap_outer_s2,
    input  logic    [    SCALE_W-1:0]            demap_scale_s2,
    input  logic                                 demap_mode_16qam_s3,
    input  logic    [      SUM_W-1:0]            demap_outer_offset_s3,  // round - s * edge
    input  logic    [      SUM_W-1:0]            demap_inner_offset_s3,  // round + s * edge + 1
    output kd_llr_t [LLR_PER_SYM-1:0]            demap_llr_s4
);

  localparam int ROUND_SHIFT = 14;
  localparam int LLR_MAX = 31;
  localparam logic [SUM_W-1:0] ROUND = SUM_W'(1 << (ROUND_SHIFT - 1));

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [SUM_W-1:0] sum_t;

  // STAGE 3: SCALE
  product_t [NDIM-1:0] demap_product_s3;
  logic     [NDIM-1:0] demap_negative_s3;
  logic     [NDIM-1:0] demap_outer_s3;

  always_ff @(posedge clk) begin
    for (int dim = 0; dim < NDIM; dim++) begin
      demap_product_s3[dim]  <= PRODUCT_W'(demap_magnitude_s2[dim]) * PRODUCT_W'(demap_scale_s2);
      demap_negative_s3[dim] <= demap_negative_s2[dim];
      demap_outer_s3[dim]    <= demap_outer_s2[dim];
    end
  end

  // STAGE 4: FORM, ROUND AND SATURATE
  // With a the scaled magnitude and b the scaled inner edge, the sign metric is 2a in QPSK, and
  // a inside or 2a - b outside the edge in 16QAM. The level metric is b - a inside and a - b
  // outside. Slots are c0 I sign, c1 Q sign, c2 I level and c3 Q level.
  sum_t [LLR_PER_SYM-1:0] operand;
  sum_t [LLR_PER_SYM-1:0] offset;
  logic [LLR_PER_SYM-1:0] negative;

  always_comb begin
    for (int dim = 0; dim < NDIM; dim++) begin
      automatic sum_t single = SUM_W'(demap_product_s3[dim]);

      operand[dim]  = (demap_mode_16qam_s3 && !demap_outer_s3[dim]) ? single : single << 1;
      offset[dim]   = demap_outer_s3[dim] ? demap_outer_offset_s3 : ROUND;
      negative[dim] = demap_negative_s3[dim];

      if (!demap_mode_16qam_s3) begin
        operand[NDIM+dim] = '0;
        offset[NDIM+dim]  = ROUND;
      end else if (demap_outer_s3[dim]) begin
        operand[NDIM+dim] = single;
        offset[NDIM+dim]  = demap_outer_offset_s3;
      end else begin
        operand[NDIM+dim] = ~single;
        offset[NDIM+dim]  = demap_inner_offset_s3;
      end
      negative[NDIM+dim] = demap_outer_s3[dim];
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < LLR_PER_SYM; slot++) begin
      automatic sum_t rounded = (operand[slot] + offset[slot]) >> ROUND_SHIFT;
      automatic kd_llr_t size = (rounded > SUM_W'(LLR_MAX)) ? LLR_W'(LLR_MAX) : LLR_W'(rounded);
      demap_llr_s4[slot] <= negative[slot] ? -size : size;
    end
  end

endmodule
