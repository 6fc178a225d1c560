// Rotation of one symbol by its block's coefficients, with rounding and saturation.
module kd_cpr_rotate_lane
  import kd_pkg::*;
#(
    localparam int COEF_W = 12
) (
    input  logic                     clk,
    input  kd_sym_t                  lane_symbol_s23,
    input  logic signed [COEF_W-1:0] lane_cosine_s24,      // c
    input  logic signed [COEF_W-1:0] lane_difference_s24,  // d - c
    input  logic signed [COEF_W-1:0] lane_sum_s24,         // c + d
    output kd_sym_t                  lane_symbol_s26,
    output logic                     lane_sat_s26
);

  localparam int SUM_W = SYM_W + 1;
  localparam int MULT_W = COEF_W + SUM_W;
  localparam int ONE = 1024;
  localparam logic signed [MULT_W:0] SYM_MAX = (MULT_W + 1)'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [MULT_W:0] SYM_MIN = (MULT_W + 1)'(-(1 << (SYM_W - 1)));

  // PRE-ADD
  kd_sym_t symbol_s24;
  logic [SUM_W-1:0] pre_sum_s24;

  always_ff @(posedge clk) begin
    symbol_s24  <= lane_symbol_s23;
    pre_sum_s24 <= SUM_W'(lane_symbol_s23.re) + SUM_W'(lane_symbol_s23.im);
  end

  // PRODUCTS
  // Rotation by minus the phase, (a + jb)(c + jd) with d = -sin, in three multiplies.
  logic [MULT_W-1:0] k1_s25;
  logic [MULT_W-1:0] k2_s25;
  logic [MULT_W-1:0] k3_s25;

  always_ff @(posedge clk) begin
    k1_s25 <= $signed(MULT_W'(lane_cosine_s24)) * $signed(MULT_W'($signed(pre_sum_s24)));
    k2_s25 <= $signed(MULT_W'(lane_difference_s24)) * $signed(MULT_W'(symbol_s24.re));
    k3_s25 <= $signed(MULT_W'(lane_sum_s24)) * $signed(MULT_W'(symbol_s24.im));
  end

  // ROUND AND SATURATE
  function automatic logic [SYM_W:0] round_saturate(input logic signed [MULT_W:0] value);
    logic signed [MULT_W:0] shifted;
    logic over;
    shifted = (value + (MULT_W + 1)'(ONE / 2)) >>> 10;
    over = (shifted > SYM_MAX) || (shifted < SYM_MIN);
    if (shifted > SYM_MAX) begin
      shifted = SYM_MAX;
    end else if (shifted < SYM_MIN) begin
      shifted = SYM_MIN;
    end
    return {over, shifted[SYM_W-1:0]};
  endfunction

  logic [SYM_W:0] out_re;
  logic [SYM_W:0] out_im;

  always_comb begin
    out_re = round_saturate((MULT_W + 1)'($signed(k1_s25)) - (MULT_W + 1)'($signed(k3_s25)));
    out_im = round_saturate((MULT_W + 1)'($signed(k1_s25)) + (MULT_W + 1)'($signed(k2_s25)));
  end

  always_ff @(posedge clk) begin
    lane_symbol_s26.re <= out_re[SYM_W-1:0];
    lane_symbol_s26.im <= out_im[SYM_W-1:0];
    lane_sat_s26       <= out_re[SYM_W] | out_im[SYM_W];
  end

endmodule
