// One bin pair of the timing detector, its four cross products between the polarizations.
module kd_timing_ted_pair
  import kd_pkg::*;
  import kd_timing_ted_pkg::*;
(
    input  logic                                     clk,
    input  kd_bin_t     [        NPOL-1:0]           pair_in_bin,       // bin k
    input  kd_bin_t     [TED_PAIR_TAPER:0][NPOL-1:0] pair_in_lag_bins,  // k - LAG, k - LAG + 1
    output kd_ted_mul_t [   TED_NPROD-1:0]           pair_out_mul_b2
);

  // B1 PARTNER
  // A tapered pair takes bin k - LAG less bin k - LAG + 1 as its partner, which shares the
  // B1 stage with the pre-add below as a second narrow adder level.
  kd_ted_partner_t [NPOL-1:0] pair_partner;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_partner
    if (TED_PAIR_TAPER != 0) begin : g_taper
      assign pair_partner[pol].re = TED_PARTNER_W'(pair_in_lag_bins[0][pol].re)
          - TED_PARTNER_W'(pair_in_lag_bins[TED_PAIR_TAPER][pol].re);
      assign pair_partner[pol].im = TED_PARTNER_W'(pair_in_lag_bins[0][pol].im)
          - TED_PARTNER_W'(pair_in_lag_bins[TED_PAIR_TAPER][pol].im);
    end else begin : g_plain
      assign pair_partner[pol].re = TED_PARTNER_W'(pair_in_lag_bins[0][pol].re);
      assign pair_partner[pol].im = TED_PARTNER_W'(pair_in_lag_bins[0][pol].im);
    end
  end

  // B1 PRE-ADD
  kd_ted_first_t  [NPOL-1:0] pair_first_b1;
  kd_ted_second_t [NPOL-1:0] pair_second_b1;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      pair_first_b1[pol].a <= pair_in_bin[pol].re;
      pair_first_b1[pol].b <= pair_in_bin[pol].im;
      pair_first_b1[pol].a_plus_b <= TED_PRE_W'(pair_in_bin[pol].re)
          + TED_PRE_W'(pair_in_bin[pol].im);
      pair_second_b1[pol].c <= pair_partner[pol].re;
      pair_second_b1[pol].minus_d_minus_c <= -TED_PARTNER_PRE_W'(pair_partner[pol].im)
          - TED_PARTNER_PRE_W'(pair_partner[pol].re);
      pair_second_b1[pol].c_minus_d <= TED_PARTNER_PRE_W'(pair_partner[pol].re)
          - TED_PARTNER_PRE_W'(pair_partner[pol].im);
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
