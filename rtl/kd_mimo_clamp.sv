// Rounding shift and passing-region clamp of one equalizer output symbol.
module kd_mimo_clamp
  import kd_pkg::*;
#(
    localparam int ACC_W = SMP_W + TAP_W + 1 + $clog2(NPOL * NTAP)  // width of the tree's sums
) (
    input  logic                    clk,
    input  logic signed [ACC_W-1:0] acc_re_s5,
    input  logic signed [ACC_W-1:0] acc_im_s5,
    output kd_sym_t                 symbol_s6,
    output logic                    sat_s6
);

  // The output is the sum shifted right by 7, not 10, which gives the butterfly a fixed gain
  // of 8. Samples arrive at an RMS of 64 and the decision grid sits at 256 to 768, so a unity
  // tap must already land near the grid.
  localparam int GAIN_SHIFT = MIMO_GAIN_SHIFT;
  localparam logic signed [ACC_W-1:0] CLAMP_MAX = ACC_W'(SYM_CLAMP);
  localparam logic signed [ACC_W-1:0] CLAMP_MIN = -CLAMP_MAX;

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

  // REGION TESTS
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

    clamp_re      = outside && high_re ? SYM_W'(CLAMP_MAX)
        : outside && low_re ? SYM_W'(CLAMP_MIN) : low_re_bits;
    clamp_im      = outside && high_im ? SYM_W'(CLAMP_MAX)
        : outside && low_im ? SYM_W'(CLAMP_MIN) : low_im_bits;
  end

  // SYMBOL REGISTER
  always_ff @(posedge clk) begin
    symbol_s6.re <= clamp_re;
    symbol_s6.im <= clamp_im;
    sat_s6       <= outside;
  end

endmodule
