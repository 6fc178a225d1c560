// Gram-Schmidt I/Q correction of one polarization.
module kd_ingest_iq
  import kd_pkg::*;
  import kd_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input agc_t [S-1:0] ingest_i_s7,
    input agc_t [S-1:0] ingest_q_s7,
    input logic         cfg_iq_enable, // word in stage 7

    input logic ingest_rho_update_s15,
    input logic ingest_gain_update_s17,

    output sample_t [S-1:0] ingest_i_s11,
    output sample_t [S-1:0] ingest_q_s11,
    output logic            ingest_sat_s11
);

  localparam int RHO_PRODUCT_W = AGC_W + RHO_W;
  localparam int Q1_W = LEVEL_W;
  localparam int QGAIN_PRODUCT_W = Q1_W + QGAIN_W + 1;
  localparam int CROSS_W = AGC_W + Q1_W;
  localparam int CROSS_SUM_W = CROSS_W + $clog2(S);
  localparam int SQUARE_W = 2 * SMP_W;
  localparam int POWER_W = SQUARE_W + $clog2(S);
  localparam int RHO_ACC_W = RHO_W + RHO_FRAC + 1;
  localparam int QGAIN_ACC_W = QGAIN_W + QGAIN_FRAC + 2;
  localparam int ROUND = 11;  // rho and Q gain 1.0 = 2048

  typedef logic signed [RHO_PRODUCT_W-1:0] rho_product_t;
  typedef logic signed [Q1_W-1:0] q1_t;
  typedef logic signed [QGAIN_PRODUCT_W-1:0] qgain_product_t;
  typedef logic signed [CROSS_SUM_W-1:0] cross_sum_t;
  typedef logic signed [POWER_W+1:0] power_t;

  // STAGE 8: RHO PRODUCT
  logic signed  [RHO_ACC_W-1:0] rho_acc;
  rho_t                         ingest_rho;
  rho_t                         rho_used;
  rho_product_t [        S-1:0] ingest_rho_i_s8;
  agc_t         [        S-1:0] ingest_i_s8;
  agc_t         [        S-1:0] ingest_q_s8;

  assign ingest_rho = rho_t'(rho_acc >>> RHO_FRAC);
  assign rho_used   = cfg_iq_enable ? ingest_rho : '0;

  always_ff @(posedge clk) begin
    ingest_i_s8 <= ingest_i_s7;
    ingest_q_s8 <= ingest_q_s7;
    for (int n = 0; n < S; n++) begin
      ingest_rho_i_s8[n] <= RHO_PRODUCT_W'(ingest_i_s7[n]) * RHO_PRODUCT_W'(rho_used);
    end
  end

  // STAGE 9: REMOVE THE I COMPONENT
  // rho is clamped to +/-0.5, so Q1 cannot overflow.
  q1_t  [S-1:0] ingest_q1_s9;
  agc_t [S-1:0] ingest_i_s9;

  always_ff @(posedge clk) begin
    ingest_i_s9 <= ingest_i_s8;
    for (int n = 0; n < S; n++) begin
      ingest_q1_s9[n] <= Q1_W'(ingest_q_s8[n])
                       - Q1_W'((ingest_rho_i_s8[n] + RHO_PRODUCT_W'(1 << (ROUND - 1))) >>> ROUND);
    end
  end

  // STAGE 10: Q GAIN PRODUCT
  logic           [QGAIN_ACC_W-1:0]              qgain_acc;
  logic           [    QGAIN_W-1:0]              ingest_qgain;
  logic           [    QGAIN_W-1:0]              qgain_used;
  logic                                          ingest_enable_s8;
  logic                                          ingest_enable_s9;
  qgain_product_t [          S-1:0]              ingest_qgain_product_s10;
  agc_t           [          S-1:0]              ingest_i_s10;
  logic           [          S-1:0][CROSS_W-1:0] ingest_cross_s10;

  assign ingest_qgain = QGAIN_W'(qgain_acc >> QGAIN_FRAC);
  assign qgain_used   = ingest_enable_s9 ? ingest_qgain : QGAIN_ONE;

  always_ff @(posedge clk) begin
    ingest_i_s10 <= ingest_i_s9;
    for (int n = 0; n < S; n++) begin
      ingest_qgain_product_s10[n] <= QGAIN_PRODUCT_W'(ingest_q1_s9[n])
                                   * QGAIN_PRODUCT_W'({1'b0, qgain_used});
      ingest_cross_s10[n] <= CROSS_W'(CROSS_W'(ingest_i_s9[n]) * CROSS_W'(ingest_q1_s9[n]));
    end
  end

  // STAGE 11: ROUND AND SATURATE
  function automatic sample_t saturate(input qgain_product_t value, output logic saturated);
    saturated = 1'b1;
    if (value > qgain_product_t'(2 ** (SMP_W - 1) - 1)) return sample_t'(2 ** (SMP_W - 1) - 1);
    if (value < -qgain_product_t'(2 ** (SMP_W - 1))) return sample_t'(-(2 ** (SMP_W - 1)));
    saturated = 1'b0;
    return sample_t'(value);
  endfunction

  always_ff @(posedge clk) begin
    automatic logic any = 1'b0;
    for (int n = 0; n < S; n++) begin
      automatic logic i_saturated;
      automatic logic q_saturated;
      automatic
      qgain_product_t
      rounded = (ingest_qgain_product_s10[n] + QGAIN_PRODUCT_W'(1 << (ROUND - 1))) >>> ROUND;
      ingest_q_s11[n] <= saturate(rounded, q_saturated);
      ingest_i_s11[n] <= saturate(QGAIN_PRODUCT_W'(ingest_i_s10[n]), i_saturated);
      any = any | i_saturated | q_saturated;
    end
    ingest_sat_s11 <= any;
  end

  // ENABLE PIPE
  logic [17:10] ingest_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_enable_s8 <= 1'b0;
      ingest_enable_s9 <= 1'b0;
      ingest_enable_q  <= '0;
    end else begin
      ingest_enable_s8 <= cfg_iq_enable;
      ingest_enable_s9 <= ingest_enable_s8;
      ingest_enable_q  <= {ingest_enable_q[16:10], ingest_enable_s9};
    end
  end

  // CORRELATION ESTIMATE
  // Drives the correlation of I with the corrected Q to zero.
  cross_sum_t ingest_cross_sum_s15;

  kd_ingest_sum #(
      .COUNT (S),
      .IN_W  (CROSS_W),
      .OUT_W (CROSS_SUM_W),
      .STAGES(SUM_STAGES)
  ) u_cross_sum (
      .clk  (clk),
      .terms(ingest_cross_s10),
      .total(ingest_cross_sum_s15)
  );

  localparam logic signed [RHO_ACC_W-1:0] RHO_ACC_MAX = (RHO_ACC_W'(RHO_LIMIT) <<< RHO_FRAC) - 1;
  localparam logic signed [RHO_ACC_W-1:0] RHO_ACC_MIN = -(RHO_ACC_W'(RHO_LIMIT) <<< RHO_FRAC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rho_acc <= '0;
    end else if (ingest_rho_update_s15 && ingest_enable_q[15]) begin
      automatic cross_sum_t step = ingest_cross_sum_s15 >>> RHO_SHIFT;
      automatic cross_sum_t next = cross_sum_t'(rho_acc) + step;
      rho_acc <= (next > CROSS_SUM_W'(RHO_ACC_MAX)) ? RHO_ACC_MAX
               : (next < CROSS_SUM_W'(RHO_ACC_MIN)) ? RHO_ACC_MIN : RHO_ACC_W'(next);
    end
  end

  // Q GAIN ESTIMATE
  // Drives the power of the corrected Q to the power of I.
  logic [S-1:0][SQUARE_W-1:0] ingest_i_square_s12;
  logic [S-1:0][SQUARE_W-1:0] ingest_q_square_s12;
  logic signed [POWER_W-1:0] ingest_i_power_s17;
  logic signed [POWER_W-1:0] ingest_q_power_s17;

  always_ff @(posedge clk) begin
    for (int n = 0; n < S; n++) begin
      ingest_i_square_s12[n] <= SQUARE_W'(SQUARE_W'(ingest_i_s11[n]) * SQUARE_W'(ingest_i_s11[n]));
      ingest_q_square_s12[n] <= SQUARE_W'(SQUARE_W'(ingest_q_s11[n]) * SQUARE_W'(ingest_q_s11[n]));
    end
  end

  kd_ingest_sum #(
      .COUNT (S),
      .IN_W  (SQUARE_W),
      .OUT_W (POWER_W),
      .STAGES(SUM_STAGES)
  ) u_i_power_sum (
      .clk  (clk),
      .terms(ingest_i_square_s12),
      .total(ingest_i_power_s17)
  );

  kd_ingest_sum #(
      .COUNT (S),
      .IN_W  (SQUARE_W),
      .OUT_W (POWER_W),
      .STAGES(SUM_STAGES)
  ) u_q_power_sum (
      .clk  (clk),
      .terms(ingest_q_square_s12),
      .total(ingest_q_power_s17)
  );

  localparam power_t QGAIN_ACC_MAX = power_t'(2 ** (QGAIN_W + QGAIN_FRAC) - 1);
  localparam power_t QGAIN_ACC_MIN = power_t'(QGAIN_MIN * 2 ** QGAIN_FRAC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qgain_acc <= QGAIN_ACC_W'(QGAIN_ONE) << QGAIN_FRAC;
    end else if (ingest_gain_update_s17 && ingest_enable_q[17]) begin
      automatic
      power_t
      step = (power_t'(ingest_i_power_s17) - power_t'(ingest_q_power_s17)) >>> QGAIN_SHIFT;
      automatic power_t next = power_t'({1'b0, qgain_acc}) + step;
      qgain_acc <= QGAIN_ACC_W'((next > QGAIN_ACC_MAX) ? QGAIN_ACC_MAX
                                : (next < QGAIN_ACC_MIN) ? QGAIN_ACC_MIN : next);
    end
  end

endmodule
