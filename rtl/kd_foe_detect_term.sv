// Fourth power of the differential product of one symbol pair.
module kd_foe_detect_term
  import kd_pkg::*;
#(
    localparam int TERM_W = 17
) (
    input logic clk,

    input  kd_sym_t                  term_current_e0,
    input  kd_sym_t                  term_earlier_e0,
    output logic signed [TERM_W-1:0] term_re_e5,       // rounded, valid in stage 5
    output logic signed [TERM_W-1:0] term_im_e5
);

  localparam int PRODUCT_W = 2 * SYM_W;
  localparam int DIFF_W = 2 * SYM_W + 1;  // exact z(k) conj(z(k-1))
  localparam int CLIP_W = 12;  // x and y clip, independent of the symbol word
  localparam int PAIR_W = CLIP_W + 1;
  localparam int SQUARE_W = 2 * PAIR_W;
  localparam int WIDE_W = (DIFF_W > SQUARE_W) ? DIFF_W : SQUARE_W;  // input of a clip

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [CLIP_W-1:0] clip_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [SQUARE_W-1:0] square_t;

  typedef struct packed {
    product_t re_re;  // a * c
    product_t im_im;  // b * d
    product_t im_re;  // b * c
    product_t re_im;  // a * d
  } cross_t;

  typedef struct packed {
    clip_t re;
    clip_t im;
    pair_t sum;  // re + im
    pair_t difference;  // re - im
  } operand_t;

  typedef struct packed {
    square_t re;  // re^2 - im^2
    square_t im;  // re * im, half the imaginary part
  } power_t;

  // Floor division by a power of two, then clip to 12 bits.
  function automatic clip_t scale_clip(input logic signed [WIDE_W-1:0] value, input int shift);
    logic signed [WIDE_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > WIDE_W'(2 ** (CLIP_W - 1) - 1)) begin
      return clip_t'(2 ** (CLIP_W - 1) - 1);
    end else if (shifted < -WIDE_W'(2 ** (CLIP_W - 1))) begin
      return clip_t'(-(2 ** (CLIP_W - 1)));
    end
    return clip_t'(shifted);
  endfunction

  function automatic operand_t pre_add(input clip_t re, input clip_t im);
    operand_t result;
    result.re = re;
    result.im = im;
    result.sum = PAIR_W'(re) + PAIR_W'(im);
    result.difference = PAIR_W'(re) - PAIR_W'(im);
    return result;
  endfunction

  function automatic power_t square(input operand_t x);
    power_t result;
    result.re = square_t'(x.sum) * square_t'(x.difference);
    result.im = square_t'(x.re) * square_t'(x.im);
    return result;
  endfunction

  // STAGE 1: CROSS PRODUCTS
  cross_t term_cross_e1;

  always_ff @(posedge clk) begin
    term_cross_e1.re_re <= product_t'(term_current_e0.re) * product_t'(term_earlier_e0.re);
    term_cross_e1.im_im <= product_t'(term_current_e0.im) * product_t'(term_earlier_e0.im);
    term_cross_e1.im_re <= product_t'(term_current_e0.im) * product_t'(term_earlier_e0.re);
    term_cross_e1.re_im <= product_t'(term_current_e0.re) * product_t'(term_earlier_e0.im);
  end

  // STAGE 2: DIFFERENTIAL PRODUCT, SCALE AND PRE-ADD
  diff_t    diff_re_e1;
  diff_t    diff_im_e1;
  operand_t term_first_e2;

  assign diff_re_e1 = DIFF_W'(term_cross_e1.re_re) + DIFF_W'(term_cross_e1.im_im);
  assign diff_im_e1 = DIFF_W'(term_cross_e1.im_re) - DIFF_W'(term_cross_e1.re_im);

  always_ff @(posedge clk) begin
    term_first_e2 <=
        pre_add(scale_clip(WIDE_W'(diff_re_e1), 10), scale_clip(WIDE_W'(diff_im_e1), 10));
  end

  // STAGE 3: SQUARE
  power_t term_square_e3;

  always_ff @(posedge clk) begin
    term_square_e3 <= square(term_first_e2);
  end

  // STAGE 4: SCALE AND PRE-ADD
  // The imaginary part is twice the product, so it is scaled by one bit less.
  operand_t term_second_e4;

  always_ff @(posedge clk) begin
    term_second_e4 <= pre_add(scale_clip(WIDE_W'(term_square_e3.re), 11),
                              scale_clip(WIDE_W'(term_square_e3.im), 10));
  end

  // STAGE 5: SQUARE AGAIN
  power_t term_fourth_e5;

  always_ff @(posedge clk) begin
    term_fourth_e5 <= square(term_second_e4);
  end

  // TERM ROUNDING
  // Rounded, because a floor here leaves a bias of about -2e-3 rad per symbol on the estimate.
  assign term_re_e5 = TERM_W'(term_fourth_e5.re >>> 8) + TERM_W'(term_fourth_e5.re[7]);
  assign term_im_e5 = TERM_W'(term_fourth_e5.im >>> 7) + TERM_W'(term_fourth_e5.im[6]);

endmodule
