// One equalizer output symbol, the complex dot product of 30 taps with 30 T/2 samples.
module kd_mimo_symbol
  import kd_pkg::*;
#(
    localparam int SUM_W     = SMP_W + 1,
    localparam int TAP_SUM_W = TAP_W + 1,
    localparam int PROD_W    = SMP_W + TAP_SUM_W,
    localparam int TERMS     = NPOL * NTAP,
    localparam int ACC_W     = PROD_W + $clog2(TERMS)
) (
    input  logic                        clk,
    input  logic        [NPOL-1:0][NTAP-1:0][    SMP_W-1:0] sample_re_s1,  // oldest first
    input  logic        [NPOL-1:0][NTAP-1:0][    SUM_W-1:0] sample_sum_s1,  // re + im
    input  logic        [NPOL-1:0][NTAP-1:0][    SUM_W-1:0] sample_diff_s1,  // im - re
    input  logic        [NPOL-1:0][NTAP-1:0][    TAP_W-1:0] tap_re,
    input  logic        [NPOL-1:0][NTAP-1:0][    TAP_W-1:0] tap_im,
    input  logic        [NPOL-1:0][NTAP-1:0][TAP_SUM_W-1:0] tap_sum,  // re + im
    output kd_sym_t                     symbol_s6,
    output logic                        sat_s6
);

  // The output is the sum shifted right by 7, not 10, which gives the butterfly a fixed gain
  // of 8. Samples arrive at an RMS of 64 and the decision grid sits at 256 to 768, so a unity
  // tap must already land near the grid.
  localparam int GAIN_SHIFT = 7;
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (GAIN_SHIFT - 1);
  localparam logic signed [ACC_W-1:0] CLAMP_MAX = ACC_W'(SYM_CLAMP);
  localparam logic signed [ACC_W-1:0] CLAMP_MIN = -CLAMP_MAX;

  localparam int PAIRS = TERMS / 2;  // 15
  localparam int QUADS = (PAIRS + 1) / 2;  // 8
  localparam int OCTS = QUADS / 2;  // 4

  // PRODUCTS
  // The samples come in window order, oldest first, so tap t meets sample NTAP - 1 - t.
  logic signed [PROD_W-1:0] k1_s2[TERMS];
  logic signed [PROD_W-1:0] k2_s2[TERMS];
  logic signed [PROD_W-1:0] k3_s2[TERMS];

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar tap = 0; tap < NTAP; tap++) begin : g_tap
      kd_mimo_product u_product (
          .clk           (clk),
          .sample_re_s1  (sample_re_s1[pol][NTAP-1-tap]),
          .sample_sum_s1 (sample_sum_s1[pol][NTAP-1-tap]),
          .sample_diff_s1(sample_diff_s1[pol][NTAP-1-tap]),
          .tap_re        (tap_re[pol][tap]),
          .tap_im        (tap_im[pol][tap]),
          .tap_sum       (tap_sum[pol][tap]),
          .k1_s2         (k1_s2[pol*NTAP+tap]),
          .k2_s2         (k2_s2[pol*NTAP+tap]),
          .k3_s2         (k3_s2[pol*NTAP+tap])
      );
    end
  end

  // TREE LEVELS 1 AND 2
  logic signed [ACC_W-1:0] pair_re_s3[PAIRS];
  logic signed [ACC_W-1:0] pair_im_s3[PAIRS];

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_re_s3[pair] <= ACC_W'(k1_s2[2*pair] - k2_s2[2*pair])
          + ACC_W'(k1_s2[2*pair+1] - k2_s2[2*pair+1]);
      pair_im_s3[pair] <= ACC_W'(k1_s2[2*pair] + k3_s2[2*pair])
          + ACC_W'(k1_s2[2*pair+1] + k3_s2[2*pair+1]);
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
  logic signed [ACC_W-1:0] acc_re_s5;
  logic signed [ACC_W-1:0] acc_im_s5;

  always_ff @(posedge clk) begin
    acc_re_s5 <= (oct_re_s4[0] + oct_re_s4[1]) + (oct_re_s4[2] + oct_re_s4[3]);
    acc_im_s5 <= (oct_im_s4[0] + oct_im_s4[1]) + (oct_im_s4[2] + oct_im_s4[3]);
  end

  // CLAMP
  // The sums already hold the rounding half, so each symbol component is the sum shifted right
  // by 7. The square and axis tests compare the sums with thresholds. The corner sum needs only
  // the low SYM_W bits, because it decides nothing once a component passes the axis limit.
  localparam int CORNER_W = SYM_W + 2;
  localparam logic signed [ACC_W-1:0] SQUARE_HIGH = (CLAMP_MAX + 1) <<< GAIN_SHIFT;
  localparam logic signed [ACC_W-1:0] SQUARE_LOW = CLAMP_MIN <<< GAIN_SHIFT;
  localparam logic signed [ACC_W-1:0] AXIS_HIGH = ACC_W'(SYM_AXIS_LIMIT + 1) <<< GAIN_SHIFT;
  localparam logic signed [ACC_W-1:0] AXIS_LOW = ACC_W'(-SYM_AXIS_LIMIT) <<< GAIN_SHIFT;
  localparam logic signed [CORNER_W-1:0] CORNER_OVER = CORNER_W'(-(SYM_DIAGONAL_LIMIT + 1));

  logic signed [  SYM_W-1:0] low_re_bits;
  logic signed [  SYM_W-1:0] low_im_bits;
  logic        [  SYM_W-1:0] folded_re;  // |re| - 1 for a negative value
  logic        [  SYM_W-1:0] folded_im;
  logic signed [CORNER_W-1:0] corner_margin;  // |re| + |im| - SYM_DIAGONAL_LIMIT - 1
  logic                      high_re;
  logic                      high_im;
  logic                      low_re;
  logic                      low_im;
  logic                      axis_re;
  logic                      axis_im;
  logic                      corner;
  logic                      outside;
  logic signed [  SYM_W-1:0] clamp_re;
  logic signed [  SYM_W-1:0] clamp_im;

  always_comb begin
    low_re_bits   = SYM_W'(acc_re_s5 >>> GAIN_SHIFT);
    low_im_bits   = SYM_W'(acc_im_s5 >>> GAIN_SHIFT);

    high_re       = acc_re_s5 >= SQUARE_HIGH;
    high_im       = acc_im_s5 >= SQUARE_HIGH;
    low_re        = acc_re_s5 < SQUARE_LOW;
    low_im        = acc_im_s5 < SQUARE_LOW;
    axis_re       = acc_re_s5 >= AXIS_HIGH || acc_re_s5 < AXIS_LOW;
    axis_im       = acc_im_s5 >= AXIS_HIGH || acc_im_s5 < AXIS_LOW;

    folded_re     = low_re_bits ^ {SYM_W{low_re_bits[SYM_W-1]}};
    folded_im     = low_im_bits ^ {SYM_W{low_im_bits[SYM_W-1]}};
    corner_margin = CORNER_W'(folded_re) + CORNER_W'(folded_im)
        + CORNER_W'(low_re_bits[SYM_W-1]) + CORNER_W'(low_im_bits[SYM_W-1]) + CORNER_OVER;
    corner        = !corner_margin[CORNER_W-1];

    outside       = (high_re || low_re || high_im || low_im) && (axis_re || axis_im || corner);

    if (outside && high_re) begin
      clamp_re = SYM_W'(CLAMP_MAX);
    end else if (outside && low_re) begin
      clamp_re = SYM_W'(CLAMP_MIN);
    end else begin
      clamp_re = low_re_bits;
    end

    if (outside && high_im) begin
      clamp_im = SYM_W'(CLAMP_MAX);
    end else if (outside && low_im) begin
      clamp_im = SYM_W'(CLAMP_MIN);
    end else begin
      clamp_im = low_im_bits;
    end
  end

  always_ff @(posedge clk) begin
    symbol_s6.re <= clamp_re;
    symbol_s6.im <= clamp_im;
    sat_s6       <= outside;
  end

endmodule
