// Derotation of one symbol by a table phasor and a quarter turn.
module kd_foe_rotate
  import kd_pkg::*;
#(
    localparam int TABLE_W    = 12,
    localparam int QUADRANT_W = 2
) (
    input logic clk,

    input  kd_sym_t                      rotate_symbol_s0,
    input  logic        [   TABLE_W-1:0] rotate_cos_s4,
    input  logic        [   TABLE_W-1:0] rotate_cos_sin_s4,
    input  logic signed [     TABLE_W:0] rotate_cos_less_sin_s4,
    input  logic        [QUADRANT_W-1:0] rotate_quadrant_s4,
    output kd_sym_t                      rotate_symbol_s6,
    output logic                         rotate_sat_s5
);

  localparam int PAIR_W = SYM_W + 1;  // re + im
  localparam int PRODUCT_W = 27;
  localparam int FRACTION = 11;  // table 1.0 = 2**11

  typedef logic signed [SYM_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  typedef struct packed {
    sample_t re;
    sample_t im;
    pair_t   both;  // re + im
  } operand_t;

  typedef struct packed {
    product_t cos_sum;  // cos * (re + im)
    product_t re_sum;   // re * (cos + sin)
    product_t im_diff;  // im * (cos - sin)
  } partial_t;

  // STAGES 1 TO 3: SYMBOL DELAY
  kd_sym_t [3:1] rotate_symbol_q;

  always_ff @(posedge clk) begin
    rotate_symbol_q <= {rotate_symbol_q[2:1], rotate_symbol_s0};
  end

  // STAGE 4: PRE-ADD
  operand_t rotate_operand_s4;

  always_ff @(posedge clk) begin
    rotate_operand_s4.re   <= rotate_symbol_q[3].re;
    rotate_operand_s4.im   <= rotate_symbol_q[3].im;
    rotate_operand_s4.both <= PAIR_W'(rotate_symbol_q[3].re) + PAIR_W'(rotate_symbol_q[3].im);
  end

  // STAGE 5: THREE MULTIPLIES
  // The quadrant is registered here, so the saturation flag leaves from flops of this slice.
  partial_t                  rotate_partial_s5;
  logic     [QUADRANT_W-1:0] rotate_quadrant_s5;

  always_ff @(posedge clk) begin
    rotate_quadrant_s5 <= rotate_quadrant_s4;
    rotate_partial_s5.cos_sum <= product_t'(rotate_operand_s4.both)
                               * product_t'({1'b0, rotate_cos_s4});
    rotate_partial_s5.re_sum <= product_t'(rotate_operand_s4.re)
                              * product_t'({1'b0, rotate_cos_sin_s4});
    rotate_partial_s5.im_diff <= product_t'(rotate_operand_s4.im)
                               * product_t'(rotate_cos_less_sin_s4);
  end

  // STAGE 6: QUADRANT, ROUND, SATURATE
  // The quarter turn is taken on the exact sums, so rounding is the same in every quadrant.
  function automatic sample_t round_saturate(input product_t plus, input product_t minus,
                                             output logic saturated);
    product_t total;
    total = (plus - minus + product_t'(1 << (FRACTION - 1))) >>> FRACTION;
    saturated = (total > product_t'(2 ** (SYM_W - 1) - 1)) || (total < -product_t'(2 ** (SYM_W - 1)));
    if (total > product_t'(2 ** (SYM_W - 1) - 1)) begin
      return sample_t'(2 ** (SYM_W - 1) - 1);
    end else if (total < -product_t'(2 ** (SYM_W - 1))) begin
      return sample_t'(-(2 ** (SYM_W - 1)));
    end
    return sample_t'(total);
  endfunction

  kd_sym_t rotate_turned_s5;

  always_comb begin
    product_t re_plus;
    product_t re_minus;
    product_t im_plus;
    product_t im_minus;
    logic     re_saturated;
    logic     im_saturated;

    // re = re*cos + im*sin = cos_sum - im_diff, im = im*cos - re*sin = cos_sum - re_sum
    case (rotate_quadrant_s5)
      2'd0: begin
        re_plus  = rotate_partial_s5.cos_sum;
        re_minus = rotate_partial_s5.im_diff;
        im_plus  = rotate_partial_s5.cos_sum;
        im_minus = rotate_partial_s5.re_sum;
      end
      2'd1: begin
        re_plus  = rotate_partial_s5.cos_sum;
        re_minus = rotate_partial_s5.re_sum;
        im_plus  = rotate_partial_s5.im_diff;
        im_minus = rotate_partial_s5.cos_sum;
      end
      2'd2: begin
        re_plus  = rotate_partial_s5.im_diff;
        re_minus = rotate_partial_s5.cos_sum;
        im_plus  = rotate_partial_s5.re_sum;
        im_minus = rotate_partial_s5.cos_sum;
      end
      default: begin
        re_plus  = rotate_partial_s5.re_sum;
        re_minus = rotate_partial_s5.cos_sum;
        im_plus  = rotate_partial_s5.cos_sum;
        im_minus = rotate_partial_s5.im_diff;
      end
    endcase
    rotate_turned_s5.re = round_saturate(re_plus, re_minus, re_saturated);
    rotate_turned_s5.im = round_saturate(im_plus, im_minus, im_saturated);
    rotate_sat_s5 = re_saturated || im_saturated;
  end

  always_ff @(posedge clk) begin
    rotate_symbol_s6 <= rotate_turned_s5;
  end

endmodule
