// Adder tree of one equalizer output symbol, from the 90 tap products to the rounded sum.
module kd_mimo_tree
  import kd_pkg::*;
#(
    localparam int TAP_SUM_W = TAP_W + 1,
    localparam int PROD_W    = SMP_W + TAP_SUM_W,
    localparam int TERMS     = NPOL * NTAP,
    localparam int ACC_W     = PROD_W + $clog2(TERMS)
) (
    input  logic                                clk,
    input  logic        [TERMS-1:0][PROD_W-1:0] k1_s2,
    input  logic        [TERMS-1:0][PROD_W-1:0] k2_s2,
    input  logic        [TERMS-1:0][PROD_W-1:0] k3_s2,
    output logic signed [ ACC_W-1:0]            acc_re_s5,
    output logic signed [ ACC_W-1:0]            acc_im_s5
);

  localparam int GAIN_SHIFT = MIMO_GAIN_SHIFT;
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (GAIN_SHIFT - 1);

  localparam int PAIRS = TERMS / 2;  // 15
  localparam int QUADS = (PAIRS + 1) / 2;  // 8
  localparam int OCTS = QUADS / 2;  // 4

  // TREE LEVELS 1 AND 2
  logic signed [ACC_W-1:0] pair_re_s3[PAIRS];
  logic signed [ACC_W-1:0] pair_im_s3[PAIRS];

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_re_s3[pair] <= ACC_W'($signed(k1_s2[2*pair]) - $signed(k2_s2[2*pair]))
          + ACC_W'($signed(k1_s2[2*pair+1]) - $signed(k2_s2[2*pair+1]));
      pair_im_s3[pair] <= ACC_W'($signed(k1_s2[2*pair]) + $signed(k3_s2[2*pair]))
          + ACC_W'($signed(k1_s2[2*pair+1]) + $signed(k3_s2[2*pair+1]));
    end
  end

  // TREE LEVELS 3 AND 4
  logic signed [ACC_W-1:0] quad_re  [QUADS];
  logic signed [ACC_W-1:0] quad_im  [QUADS];
  logic signed [ACC_W-1:0] oct_re_s4[ OCTS];
  logic signed [ACC_W-1:0] oct_im_s4[ OCTS];

  // The odd pair takes the rounding half in place of a partner, so s6 needs no rounding add.
  always_comb begin
    for (int quad = 0; quad < QUADS; quad++) begin
      if (2 * quad + 1 < PAIRS) begin
        quad_re[quad] = pair_re_s3[2*quad] + pair_re_s3[2*quad+1];
        quad_im[quad] = pair_im_s3[2*quad] + pair_im_s3[2*quad+1];
      end else begin
        quad_re[quad] = pair_re_s3[2*quad] + ROUND_HALF;
        quad_im[quad] = pair_im_s3[2*quad] + ROUND_HALF;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int oct = 0; oct < OCTS; oct++) begin
      oct_re_s4[oct] <= quad_re[2*oct] + quad_re[2*oct+1];
      oct_im_s4[oct] <= quad_im[2*oct] + quad_im[2*oct+1];
    end
  end

  // TREE LEVELS 5 AND 6
  always_ff @(posedge clk) begin
    acc_re_s5 <= (oct_re_s4[0] + oct_re_s4[1]) + (oct_re_s4[2] + oct_re_s4[3]);
    acc_im_s5 <= (oct_im_s4[0] + oct_im_s4[1]) + (oct_im_s4[2] + oct_im_s4[3]);
  end

endmodule
