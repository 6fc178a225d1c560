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

  // PRODUCTS
  // The samples come in window order, oldest first, so tap t meets sample NTAP - 1 - t.
  logic [TERMS-1:0][PROD_W-1:0] k1_s2;
  logic [TERMS-1:0][PROD_W-1:0] k2_s2;
  logic [TERMS-1:0][PROD_W-1:0] k3_s2;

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

  // ADDER TREE
  logic signed [ACC_W-1:0] acc_re_s5;
  logic signed [ACC_W-1:0] acc_im_s5;

  kd_mimo_tree u_tree (
      .clk      (clk),
      .k1_s2    (k1_s2),
      .k2_s2    (k2_s2),
      .k3_s2    (k3_s2),
      .acc_re_s5(acc_re_s5),
      .acc_im_s5(acc_im_s5)
  );

  // CLAMP
  kd_mimo_clamp u_clamp (
      .clk      (clk),
      .acc_re_s5(acc_re_s5),
      .acc_im_s5(acc_im_s5),
      .symbol_s6(symbol_s6),
      .sat_s6   (sat_s6)
  );

endmodule
