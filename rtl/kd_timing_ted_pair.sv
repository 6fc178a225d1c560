// One bin pair of the timing detector, its four cross products between the polarizations.
module kd_timing_ted_pair
  import kd_pkg::*;
  import kd_timing_ted_pkg::*;
(
    input  logic                        clk,
    input  kd_bin_t     [     NPOL-1:0] pair_in_bin,      // bin k
    input  kd_bin_t     [     NPOL-1:0] pair_in_lag_bin,  // bin k - LAG
    output kd_ted_mul_t [TED_NPROD-1:0] pair_out_mul_b2
);

  // B1 PRE-ADD
  kd_ted_first_t  [NPOL-1:0] pair_first_b1;
  kd_ted_second_t [NPOL-1:0] pair_second_b1;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      pair_first_b1[pol].a <= pair_in_bin[pol].re;
      pair_first_b1[pol].b <= pair_in_bin[pol].im;
      pair_first_b1[pol].a_plus_b <= TED_PRE_W'(pair_in_bin[pol].re)
          + TED_PRE_W'(pair_in_bin[pol].im);
      pair_second_b1[pol].c <= pair_in_lag_bin[pol].re;
      pair_second_b1[pol].minus_d_minus_c <= -TED_PRE_W'(pair_in_lag_bin[pol].im)
          - TED_PRE_W'(pair_in_lag_bin[pol].re);
      pair_second_b1[pol].c_minus_d <= TED_PRE_W'(pair_in_lag_bin[pol].re)
          - TED_PRE_W'(pair_in_lag_bin[pol].im);
    end
  end

  // B2 MULTIPLY
  // Product index 2*f + g is the first polarization f times the conjugate of g.
  always_ff @(posedge clk) begin
    for (int prod = 0; prod < TED_NPROD; prod++) begin
      pair_out_mul_b2[prod].k1 <= TED_MUL_W'(pair_second_b1[prod%2].c)
          * TED_MUL_W'(pair_first_b1[prod/2].a_plus_b);
      pair_out_mul_b2[prod].k2 <= TED_MUL_W'(pair_first_b1[prod/2].a)
          * TED_MUL_W'(pair_second_b1[prod%2].minus_d_minus_c);
      pair_out_mul_b2[prod].k3 <= TED_MUL_W'(pair_first_b1[prod/2].b)
          * TED_MUL_W'(pair_second_b1[prod%2].c_minus_d);
    end
  end

endmodule
