// One ADC lane of the ingest: deskew, skew interpolator, DC removal and gain control.
module kd_ingest_lane
  import kd_pkg::*;
  import kd_ingest_pkg::*;
  import kd_ingest_skew_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_adc_t [      S-1:0] ingest_word_s1,
    input kd_adc_t [HISTORY-1:0] ingest_prev_s1,  // end of the word before

    input logic                  ingest_commit_s0,
    input logic                  ingest_commit_s1,
    input logic  [          4:0] cfg_deskew,      // pending word, taken with the marker
    input coef_t [2*SKEW_SIDE:0] cfg_coef,        // active word, taken with the marker in stage 1
    input logic                  cfg_dc_enable,   // word in stage 3
    input logic                  cfg_agc_enable,  // word in stage 4
    input logic  [         15:0] cfg_agc_target,  // word in stage 11
    input logic  [          3:0] cfg_agc_shift,   // word in stage 11

    input logic ingest_dc_update_s10,
    input logic ingest_agc_update_s13,

    output agc_t [S-1:0] ingest_level_s7,
    output logic         ingest_sat_s7
);

  localparam int TAPS = 2 * SKEW_SIDE + 1;
  localparam int CHOICES = 2 * DESKEW_MAX + 1;
  localparam int SELECT_W = $clog2(CHOICES);
  localparam int DC_SUM_W = LEVEL_W + $clog2(S);
  localparam int DC_ACC_W = DC_SHIFT + 11;
  localparam int POWER_W = 2 * AGC_W + $clog2(S);
  localparam int GAIN_ACC_W = GAIN_W + GAIN_FRAC + 2;
  localparam int ERROR_W = POWER_W + 2;
  localparam int STEP_W = ERROR_W + AGC_PRESHIFT;

  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;
  typedef logic signed [GAIN_ACC_W-1:0] gain_acc_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [STEP_W-1:0] step_t;

  localparam logic signed [4:0] DESKEW_LOW = -5'(DESKEW_MAX);
  localparam logic signed [4:0] DESKEW_HIGH = 5'(DESKEW_MAX);

  // STAGE 2: DESKEW WINDOW
  // Sample n of the output is input sample n - BULK_DELAY - deskew, with two extra samples
  // either side for the interpolator. The deskew is clamped to +/-DESKEW_MAX.
  logic [S+HISTORY-1:0][ADC_W-1:0] ingest_stream_s1;
  kd_adc_t [WINDOW-1:0] ingest_window_s2;
  logic [SELECT_W-1:0] deskew_select_s1;

  assign ingest_stream_s1 = {ingest_word_s1, ingest_prev_s1};

  function automatic logic [SELECT_W-1:0] deskew_select(input logic [4:0] field);
    automatic logic signed [4:0] deskew = signed'(field);
    if (deskew < DESKEW_LOW) return SELECT_W'(2 * DESKEW_MAX);
    if (deskew > DESKEW_HIGH) return '0;
    return SELECT_W'(DESKEW_HIGH - deskew);
  endfunction

  // The lane keeps the active deskew as a select, loaded with the marker, so the multiplexers
  // start at a register and not at the clamp.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deskew_select_s1 <= deskew_select('0);
    end else if (ingest_commit_s0) begin
      deskew_select_s1 <= deskew_select(cfg_deskew);
    end
  end

  for (genvar index = 0; index < WINDOW; index++) begin : g_window
    kd_ingest_deskew u_deskew (
        .clk                 (clk),
        .deskew_candidates_s1(ingest_stream_s1[index+:CHOICES]),
        .deskew_select_s1    (deskew_select_s1),
        .deskew_sample_s2    (ingest_window_s2[index])
    );
  end

  // INTERPOLATOR TAPS
  // The taps are registered here, so their fan-out to the S slices starts at flops of the lane.
  coef_t [TAPS-1:0] cfg_coef_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        cfg_coef_s2[tap] <= SKEW_COEF[SKEW_RANGE][tap];
      end
    end else if (ingest_commit_s1) begin
      cfg_coef_s2 <= cfg_coef;
    end
  end

  // STAGES 3 TO 8: SAMPLE SLICES
  dc_acc_t                               dc_acc;
  gain_acc_t                             gain_acc;
  level_t                                ingest_dc_s4;
  logic        [GAIN_W-1:0]              gain_used_s5;
  level_t      [     S-1:0]              ingest_level_s5;
  logic        [     S-1:0]              ingest_sample_sat_s6;
  logic        [     S-1:0][2*AGC_W-1:0] ingest_square_s8;

  for (genvar n = 0; n < S; n++) begin : g_sample
    kd_ingest_sample u_sample (
        .clk             (clk),
        .sample_window_s2(ingest_window_s2[n+:TAPS]),
        .sample_coef_s2  (cfg_coef_s2),
        .sample_dc_s4    (ingest_dc_s4),
        .sample_gain_s5  (gain_used_s5),
        .sample_level_s5 (ingest_level_s5[n]),
        .sample_level_s7 (ingest_level_s7[n]),
        .sample_sat_s6   (ingest_sample_sat_s6[n]),
        .sample_square_s8(ingest_square_s8[n])
    );
  end

  // ENABLE DELAYS
  logic ingest_dc_enable_s4;
  logic ingest_dc_enable_s5;
  logic ingest_agc_enable_s5;
  logic ingest_agc_enable_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_dc_enable_s4  <= INGEST_CFG_RESET.dc_enable;
      ingest_dc_enable_s5  <= INGEST_CFG_RESET.dc_enable;
      ingest_agc_enable_s5 <= INGEST_CFG_RESET.agc_enable;
      ingest_agc_enable_s6 <= INGEST_CFG_RESET.agc_enable;
    end else begin
      ingest_dc_enable_s4  <= cfg_dc_enable;
      ingest_dc_enable_s5  <= ingest_dc_enable_s4;
      ingest_agc_enable_s5 <= cfg_agc_enable;
      ingest_agc_enable_s6 <= ingest_agc_enable_s5;
    end
  end

  always_ff @(posedge clk) begin
    ingest_sat_s7 <= |ingest_sample_sat_s6;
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

  dc_acc_t dc_acc_next;
  dc_acc_t dc_sum;

  assign dc_sum = dc_acc + DC_ACC_W'(ingest_dc_sum_s10);

  always_comb begin
    dc_acc_next = dc_acc;
    if (ingest_dc_update_s10 && ingest_dc_enable_q[10]) begin
      dc_acc_next = (dc_sum > DC_ACC_MAX) ? DC_ACC_MAX : (dc_sum < DC_ACC_MIN) ? DC_ACC_MIN : dc_sum;
    end
  end

  // The DC in use is registered from the next accumulator value and the stage 3 enable, so it
  // equals the gated accumulator and the sample slices start at a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc       <= '0;
      ingest_dc_s4 <= '0;
    end else begin
      dc_acc       <= dc_acc_next;
      ingest_dc_s4 <= cfg_dc_enable ? LEVEL_W'(9'(dc_acc_next >>> DC_SHIFT)) : '0;
    end
  end

  // GAIN ESTIMATE
  // The power sum ends a stage early and the error against the target is registered in stage
  // 13, so only the shift and the accumulator add follow a register in the update.
  logic signed [POWER_W-1:0] ingest_power_s12;
  logic        [       13:7] ingest_agc_enable_q;

  kd_ingest_sum #(
      .COUNT (S),
      .IN_W  (2 * AGC_W),
      .OUT_W (POWER_W),
      .STAGES(SUM_STAGES - 1)
  ) u_power_sum (
      .clk  (clk),
      .terms(ingest_square_s8),
      .total(ingest_power_s12)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_agc_enable_q <= '0;
    end else begin
      ingest_agc_enable_q <= {ingest_agc_enable_q[12:7], ingest_agc_enable_s6};
    end
  end

  // TARGET POWER
  // S * TARGET is formed from the stage 11 copy, so the error starts at registers and not at
  // the configuration inputs.
  function automatic error_t target_power(input logic [15:0] target);
    return (error_t'(target) << $clog2(P)) + (error_t'(target) << ($clog2(P) - 2));
  endfunction

  error_t       target_power_s12;
  logic   [3:0] agc_shift_s12;
  logic   [3:0] agc_shift_s13;
  error_t       power_error_s13;
  step_t        gain_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_power_s12 <= target_power(INGEST_CFG_RESET.agc_target);
      agc_shift_s12    <= INGEST_CFG_RESET.agc_shift;
      agc_shift_s13    <= INGEST_CFG_RESET.agc_shift;
    end else begin
      target_power_s12 <= target_power(cfg_agc_target);
      agc_shift_s12    <= cfg_agc_shift;
      agc_shift_s13    <= agc_shift_s12;
    end
  end

  always_ff @(posedge clk) begin
    power_error_s13 <= target_power_s12 - error_t'(ingest_power_s12);
  end

  assign gain_step = (step_t'(power_error_s13) <<< AGC_PRESHIFT) >>> (5'(agc_shift_s13) + 5'(
      $clog2(P)));

  localparam step_t GAIN_ACC_MAX = step_t'(2 ** (GAIN_W + GAIN_FRAC) - 1);
  localparam step_t GAIN_ACC_MIN = step_t'(GAIN_MIN * 2 ** GAIN_FRAC);
  localparam gain_acc_t GAIN_ACC_RESET = gain_acc_t'(GAIN_RESET) <<< GAIN_FRAC;

  gain_acc_t gain_acc_next;
  step_t     gain_sum;

  assign gain_sum = step_t'(gain_acc) + gain_step;

  always_comb begin
    gain_acc_next = gain_acc;
    if (ingest_agc_update_s13 && ingest_agc_enable_q[13]) begin
      gain_acc_next = GAIN_ACC_W'((gain_sum > GAIN_ACC_MAX) ? GAIN_ACC_MAX
                                  : (gain_sum < GAIN_ACC_MIN) ? GAIN_ACC_MIN : gain_sum);
    end
  end

  // The gain in use is registered the same way from the stage 4 enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc     <= GAIN_ACC_RESET;
      gain_used_s5 <= INGEST_CFG_RESET.agc_enable ? GAIN_W'(GAIN_ACC_RESET >>> GAIN_FRAC) : GAIN_ONE;
    end else begin
      gain_acc     <= gain_acc_next;
      gain_used_s5 <= cfg_agc_enable ? GAIN_W'(gain_acc_next >>> GAIN_FRAC) : GAIN_ONE;
    end
  end

endmodule
