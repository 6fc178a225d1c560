// Gram-Schmidt correction of one I/Q sample pair.
module kd_ingest_iq_sample
  import kd_pkg::*;
  import kd_ingest_pkg::*;
#(
    localparam int CROSS_W  = AGC_W + LEVEL_W,
    localparam int SQUARE_W = 2 * SMP_W
) (
    input logic clk,

    input  agc_t                   iq_i_s7,
    input  agc_t                   iq_q_s7,
    input  rho_t                   iq_rho_s7,        // zero when the correction is off
    input  logic    [ QGAIN_W-1:0] iq_qgain_s9,      // 1.0 when the correction is off
    output sample_t                iq_i_s11,
    output sample_t                iq_q_s11,
    output logic                   iq_sat_s10,
    output logic    [ CROSS_W-1:0] iq_cross_s10,     // I * Q1
    output logic    [SQUARE_W-1:0] iq_i_square_s12,
    output logic    [SQUARE_W-1:0] iq_q_square_s12
);

  localparam int RHO_PRODUCT_W = AGC_W + RHO_W;
  localparam int Q1_W = LEVEL_W;
  localparam int QGAIN_PRODUCT_W = Q1_W + QGAIN_W + 1;
  localparam int ROUND = 11;  // rho and Q gain 1.0 = 2048

  typedef logic signed [RHO_PRODUCT_W-1:0] rho_product_t;
  typedef logic signed [Q1_W-1:0] q1_t;
  typedef logic signed [QGAIN_PRODUCT_W-1:0] qgain_product_t;

  // STAGE 8: RHO PRODUCT
  rho_product_t iq_rho_i_s8;
  agc_t         iq_i_s8;
  agc_t         iq_q_s8;

  always_ff @(posedge clk) begin
    iq_i_s8     <= iq_i_s7;
    iq_q_s8     <= iq_q_s7;
    iq_rho_i_s8 <= RHO_PRODUCT_W'(iq_i_s7) * RHO_PRODUCT_W'(iq_rho_s7);
  end

  // STAGE 9: REMOVE THE I COMPONENT
  // rho is clamped to +/-0.5, so Q1 cannot overflow.
  q1_t  iq_q1_s9;
  agc_t iq_i_s9;

  always_ff @(posedge clk) begin
    iq_i_s9  <= iq_i_s8;
    iq_q1_s9 <= Q1_W'(iq_q_s8) - Q1_W'((iq_rho_i_s8 + RHO_PRODUCT_W'(1 << (ROUND - 1))) >>> ROUND);
  end

  // STAGE 10: Q GAIN AND CROSS PRODUCTS
  qgain_product_t iq_qgain_product_s10;
  agc_t           iq_i_s10;

  always_ff @(posedge clk) begin
    iq_i_s10             <= iq_i_s9;
    iq_qgain_product_s10 <= QGAIN_PRODUCT_W'(iq_q1_s9) * QGAIN_PRODUCT_W'({1'b0, iq_qgain_s9});
    iq_cross_s10         <= CROSS_W'(CROSS_W'(iq_i_s9) * CROSS_W'(iq_q1_s9));
  end

  // STAGE 11: ROUND AND SATURATE
  function automatic sample_t saturate(input qgain_product_t value, output logic saturated);
    saturated = 1'b1;
    if (value > qgain_product_t'(2 ** (SMP_W - 1) - 1)) return sample_t'(2 ** (SMP_W - 1) - 1);
    if (value < -qgain_product_t'(2 ** (SMP_W - 1))) return sample_t'(-(2 ** (SMP_W - 1)));
    saturated = 1'b0;
    return sample_t'(value);
  endfunction

  qgain_product_t rounded_s10;
  sample_t        iq_i_next_s10;
  sample_t        iq_q_next_s10;
  logic           i_saturated;
  logic           q_saturated;

  always_comb begin
    rounded_s10   = (iq_qgain_product_s10 + QGAIN_PRODUCT_W'(1 << (ROUND - 1))) >>> ROUND;
    iq_q_next_s10 = saturate(rounded_s10, q_saturated);
    iq_i_next_s10 = saturate(QGAIN_PRODUCT_W'(iq_i_s10), i_saturated);
  end

  assign iq_sat_s10 = i_saturated || q_saturated;

  always_ff @(posedge clk) begin
    iq_i_s11 <= iq_i_next_s10;
    iq_q_s11 <= iq_q_next_s10;
  end

  // STAGE 12: SQUARES FOR THE Q GAIN ESTIMATE
  always_ff @(posedge clk) begin
    iq_i_square_s12 <= SQUARE_W'(SQUARE_W'(iq_i_s11) * SQUARE_W'(iq_i_s11));
    iq_q_square_s12 <= SQUARE_W'(SQUARE_W'(iq_q_s11) * SQUARE_W'(iq_q_s11));
  end

endmodule
