// One ADC lane of the ingest: deskew, skew interpolator, DC removal and gain control.
module kd_ingest_lane
  import kd_pkg::*;
  import kd_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_adc_t [S-1:0] ingest_word_s1,
    input kd_adc_t [S-1:0] ingest_prev_s1,

    input logic  [          4:0] cfg_deskew,      // word in stage 1
    input coef_t [2*SKEW_SIDE:0] cfg_coef,        // word in stage 2
    input logic                  cfg_dc_enable,   // word in stage 4
    input logic                  cfg_agc_enable,  // word in stage 5
    input logic  [         15:0] cfg_agc_target,  // word in stage 13
    input logic  [          3:0] cfg_agc_shift,   // word in stage 13

    input logic ingest_dc_update_s10,
    input logic ingest_agc_update_s13,

    output agc_t [S-1:0] ingest_level_s7,
    output logic         ingest_sat_s7
);

  localparam int TAPS = 2 * SKEW_SIDE + 1;
  localparam int PRODUCT_W = ADC_W + $bits(coef_t);
  localparam int PARTIAL_W = PRODUCT_W + 1;
  localparam int PARTIALS = 3;
  localparam int FIR_SHIFT = 6;  // coefficient 1.0 = 256, output 1/4 LSB
  localparam int AGC_PRODUCT_W = LEVEL_W + GAIN_W + 1;
  localparam int DC_SUM_W = LEVEL_W + $clog2(S);
  localparam int DC_ACC_W = DC_SHIFT + 11;
  localparam int POWER_W = 2 * AGC_W + $clog2(S);
  localparam int GAIN_ACC_W = GAIN_W + GAIN_FRAC + 2;
  localparam int ERROR_W = POWER_W + 2;
  localparam int STEP_W = ERROR_W + AGC_PRESHIFT;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [AGC_PRODUCT_W-1:0] agc_product_t;
  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;
  typedef logic signed [GAIN_ACC_W-1:0] gain_acc_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [STEP_W-1:0] step_t;

  // STAGE 2: DESKEW WINDOW
  // Sample n of the output is stream sample n - BULK_DELAY - deskew, with two extra samples
  // either side for the interpolator.
  logic        [   2*S-1:0][ADC_W-1:0] ingest_stream_s1;
  kd_adc_t     [WINDOW-1:0]            ingest_window_s2;
  logic signed [       4:0]            deskew;

  assign ingest_stream_s1 = {ingest_word_s1, ingest_prev_s1};
  assign deskew = signed'(cfg_deskew);

  always_ff @(posedge clk) begin
    for (int shift = -DESKEW_MAX; shift <= DESKEW_MAX; shift++) begin
      if (deskew == 5'(shift)
          || (shift == -DESKEW_MAX && deskew < -5'sd8)
          || (shift == DESKEW_MAX && deskew > 5'sd8)) begin
        ingest_window_s2 <= ingest_stream_s1[S-BULK_DELAY-SKEW_SIDE-shift+:WINDOW];
      end
    end
  end

  // STAGE 3: INTERPOLATOR PRODUCTS
  partial_t [S-1:0][PARTIALS-1:0] ingest_partial_s3;

  always_ff @(posedge clk) begin
    for (int n = 0; n < S; n++) begin
      automatic partial_t product[TAPS];
      for (int tap = 0; tap < TAPS; tap++) begin
        product[tap] = PARTIAL_W'(ingest_window_s2[n+2*SKEW_SIDE-tap]) * PARTIAL_W'(cfg_coef[tap]);
      end
      ingest_partial_s3[n][0] <= product[0] + product[1];
      ingest_partial_s3[n][1] <= product[2] + product[3];
      ingest_partial_s3[n][2] <= product[4];
    end
  end

  // STAGE 4: INTERPOLATOR SUM
  // The generator bounds the tap magnitudes so that the sum fits FIR_W without saturation.
  fir_t [S-1:0] ingest_fir_s4;

  always_ff @(posedge clk) begin
    for (int n = 0; n < S; n++) begin
      automatic
      partial_t
      total = ingest_partial_s3[n][0] + ingest_partial_s3[n][1]
                                + ingest_partial_s3[n][2] + PARTIAL_W'(1 << (FIR_SHIFT - 1));
      ingest_fir_s4[n] <= FIR_W'(total >>> FIR_SHIFT);
    end
  end

  // STAGE 5: DC REMOVAL
  dc_acc_t             dc_acc;
  logic signed [  8:0] dc_level;
  level_t      [S-1:0] ingest_level_s5;
  logic                ingest_dc_enable_s5;

  assign dc_level = 9'(dc_acc >>> DC_SHIFT);

  always_ff @(posedge clk) begin
    ingest_dc_enable_s5 <= cfg_dc_enable;
    for (int n = 0; n < S; n++) begin
      ingest_level_s5[n] <= LEVEL_W'(ingest_fir_s4[n]) - (cfg_dc_enable ? LEVEL_W'(dc_level) : '0);
    end
  end

  // STAGE 6: GAIN PRODUCT
  gain_acc_t                 gain_acc;
  agc_product_t [     S-1:0] ingest_product_s6;
  logic                      ingest_agc_enable_s6;
  logic         [GAIN_W-1:0] ingest_gain;
  logic         [GAIN_W-1:0] gain_used;

  assign ingest_gain = GAIN_W'(gain_acc >>> GAIN_FRAC);
  assign gain_used   = cfg_agc_enable ? ingest_gain : GAIN_ONE;

  always_ff @(posedge clk) begin
    ingest_agc_enable_s6 <= cfg_agc_enable;
    for (int n = 0; n < S; n++) begin
      ingest_product_s6[n] <= AGC_PRODUCT_W'(ingest_level_s5[n])
                            * AGC_PRODUCT_W'({1'b0, gain_used});
    end
  end

  // STAGE 7: ROUND AND SATURATE
  always_ff @(posedge clk) begin
    automatic logic saturated = 1'b0;
    for (int n = 0; n < S; n++) begin
      automatic
      agc_product_t
      rounded = (ingest_product_s6[n] + AGC_PRODUCT_W'(1 << (GAIN_POINT - 1))) >>> GAIN_POINT;
      if (rounded > AGC_PRODUCT_W'(2 ** (AGC_W - 1) - 1)) begin
        ingest_level_s7[n] <= agc_t'(2 ** (AGC_W - 1) - 1);
        saturated = 1'b1;
      end else if (rounded < -AGC_PRODUCT_W'(2 ** (AGC_W - 1))) begin
        ingest_level_s7[n] <= agc_t'(-(2 ** (AGC_W - 1)));
        saturated = 1'b1;
      end else begin
        ingest_level_s7[n] <= agc_t'(rounded);
      end
    end
    ingest_sat_s7 <= saturated;
  end

  // DC ESTIMATE
  // Leaky mean of the corrected output, so the loop settles where the output mean is zero.
  logic signed [DC_SUM_W-1:0] ingest_dc_sum_s10;
  logic        [        10:6] ingest_dc_enable_q;

  kd_ingest_sum #(
      .COUNT (S),
      .IN_W  (LEVEL_W),
      .OUT_W (DC_SUM_W),
      .STAGES(SUM_STAGES)
  ) u_dc_sum (
      .clk  (clk),
      .terms(ingest_level_s5),
      .total(ingest_dc_sum_s10)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_dc_enable_q <= '0;
    end else begin
      ingest_dc_enable_q <= {ingest_dc_enable_q[9:6], ingest_dc_enable_s5};
    end
  end

  localparam dc_acc_t DC_ACC_MAX = dc_acc_t'(DC_LIMIT) * dc_acc_t'(2 ** DC_SHIFT) - 1;
  localparam dc_acc_t DC_ACC_MIN = -dc_acc_t'(DC_LIMIT) * dc_acc_t'(2 ** DC_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc <= '0;
    end else if (ingest_dc_update_s10 && ingest_dc_enable_q[10]) begin
      automatic dc_acc_t next = dc_acc + DC_ACC_W'(ingest_dc_sum_s10);
      dc_acc <= (next > DC_ACC_MAX) ? DC_ACC_MAX : (next < DC_ACC_MIN) ? DC_ACC_MIN : next;
    end
  end

  // GAIN ESTIMATE
  logic        [      S-1:0][2*AGC_W-1:0] ingest_square_s8;
  logic signed [POWER_W-1:0]              ingest_power_s13;
  logic        [       13:7]              ingest_agc_enable_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < S; n++) begin
      ingest_square_s8[n] <= (2 * AGC_W)'((2 * AGC_W)'(ingest_level_s7[n])
                                           * (2 * AGC_W)'(ingest_level_s7[n]));
    end
  end

  kd_ingest_sum #(
      .COUNT (S),
      .IN_W  (2 * AGC_W),
      .OUT_W (POWER_W),
      .STAGES(SUM_STAGES)
  ) u_power_sum (
      .clk  (clk),
      .terms(ingest_square_s8),
      .total(ingest_power_s13)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_agc_enable_q <= '0;
    end else begin
      ingest_agc_enable_q <= {ingest_agc_enable_q[12:7], ingest_agc_enable_s6};
    end
  end

  // S * TARGET as a shift-add
  error_t target_power;
  error_t power_error;
  step_t  gain_step;

  assign target_power = (error_t'(cfg_agc_target) << $clog2(
      P
  )) + (error_t'(cfg_agc_target) << ($clog2(
      P
  ) - 2));
  assign power_error = target_power - error_t'(ingest_power_s13);
  assign gain_step = (step_t'(power_error) <<< AGC_PRESHIFT) >>> (5'(cfg_agc_shift) + 5'($clog2(
      P
  )));

  localparam step_t GAIN_ACC_MAX = step_t'(2 ** (GAIN_W + GAIN_FRAC) - 1);
  localparam step_t GAIN_ACC_MIN = step_t'(GAIN_MIN * 2 ** GAIN_FRAC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc <= gain_acc_t'(GAIN_RESET) <<< GAIN_FRAC;
    end else if (ingest_agc_update_s13 && ingest_agc_enable_q[13]) begin
      automatic step_t next = step_t'(gain_acc) + gain_step;
      gain_acc <= GAIN_ACC_W'((next > GAIN_ACC_MAX) ? GAIN_ACC_MAX
                              : (next < GAIN_ACC_MIN) ? GAIN_ACC_MIN : next);
    end
  end

endmodule
