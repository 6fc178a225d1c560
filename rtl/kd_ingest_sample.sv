// Skew interpolator, DC subtraction and gain of one lane sample.
module kd_ingest_sample
  import kd_pkg::*;
  import kd_ingest_pkg::*;
#(
    localparam int TAPS = 2 * SKEW_SIDE + 1
) (
    input logic clk,

    input  kd_adc_t [   TAPS-1:0] sample_window_s2,  // oldest first
    input  coef_t   [   TAPS-1:0] sample_coef_s2,
    input  level_t                sample_dc_s4,      // zero when DC removal is off
    input  logic    [ GAIN_W-1:0] sample_gain_s5,
    output level_t                sample_level_s5,
    output agc_t                  sample_level_s7,
    output logic                  sample_sat_s6,
    output logic    [2*AGC_W-1:0] sample_square_s8
);

  localparam int PRODUCT_W = ADC_W + $bits(coef_t);
  localparam int PARTIAL_W = PRODUCT_W + 1;
  localparam int PARTIALS = 3;
  localparam int FIR_SHIFT = 6;  // coefficient 1.0 = 256, output 1/4 LSB
  localparam int AGC_PRODUCT_W = LEVEL_W + GAIN_W + 1;
  localparam int SQUARE_W = 2 * AGC_W;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [AGC_PRODUCT_W-1:0] agc_product_t;

  // STAGE 3: INTERPOLATOR PRODUCTS
  // Tap 0 weights the newest sample of the window.
  partial_t [PARTIALS-1:0] sample_partial_s3;

  always_ff @(posedge clk) begin
    automatic partial_t product[TAPS];
    for (int tap = 0; tap < TAPS; tap++) begin
      product[tap] = PARTIAL_W'(sample_window_s2[TAPS-1-tap]) * PARTIAL_W'(sample_coef_s2[tap]);
    end
    sample_partial_s3[0] <= product[0] + product[1];
    sample_partial_s3[1] <= product[2] + product[3];
    sample_partial_s3[2] <= product[4];
  end

  // STAGE 4: INTERPOLATOR SUM
  // The generator bounds the tap magnitudes so that the sum fits FIR_W without saturation.
  fir_t sample_fir_s4;

  always_ff @(posedge clk) begin
    automatic
    partial_t
    total = sample_partial_s3[0] + sample_partial_s3[1] + sample_partial_s3[2]
          + PARTIAL_W'(1 << (FIR_SHIFT - 1));
    sample_fir_s4 <= FIR_W'(total >>> FIR_SHIFT);
  end

  // STAGE 5: DC REMOVAL
  always_ff @(posedge clk) begin
    sample_level_s5 <= LEVEL_W'(sample_fir_s4) - sample_dc_s4;
  end

  // STAGE 6: GAIN PRODUCT
  agc_product_t sample_product_s6;

  always_ff @(posedge clk) begin
    sample_product_s6 <= AGC_PRODUCT_W'(sample_level_s5) * AGC_PRODUCT_W'({1'b0, sample_gain_s5});
  end

  // STAGE 7: ROUND AND SATURATE
  agc_product_t rounded_s6;

  assign rounded_s6 = (sample_product_s6 + AGC_PRODUCT_W'(1 << (GAIN_POINT - 1))) >>> GAIN_POINT;
  assign sample_sat_s6 = (rounded_s6 > AGC_PRODUCT_W'(2 ** (AGC_W - 1) - 1))
                      || (rounded_s6 < -AGC_PRODUCT_W'(2 ** (AGC_W - 1)));

  always_ff @(posedge clk) begin
    if (rounded_s6 > AGC_PRODUCT_W'(2 ** (AGC_W - 1) - 1)) begin
      sample_level_s7 <= agc_t'(2 ** (AGC_W - 1) - 1);
    end else if (rounded_s6 < -AGC_PRODUCT_W'(2 ** (AGC_W - 1))) begin
      sample_level_s7 <= agc_t'(-(2 ** (AGC_W - 1)));
    end else begin
      sample_level_s7 <= agc_t'(rounded_s6);
    end
  end

  // STAGE 8: SQUARE FOR THE GAIN ESTIMATE
  always_ff @(posedge clk) begin
    sample_square_s8 <= SQUARE_W'(SQUARE_W'(sample_level_s7) * SQUARE_W'(sample_level_s7));
  end

endmodule
