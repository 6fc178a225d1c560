// Gram-Schmidt I/Q correction of one polarization.
module kd_ingest_iq
  import kd_pkg::*;
  import kd_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input agc_t [S-1:0] ingest_i_s7,
    input agc_t [S-1:0] ingest_q_s7,
    input logic         cfg_iq_enable, // word in stage 6

    input logic ingest_rho_update_s15,
    input logic ingest_gain_update_s17,

    output sample_t [S-1:0] ingest_i_s11,
    output sample_t [S-1:0] ingest_q_s11,
    output logic            ingest_sat_s11
);

  localparam int CROSS_W = AGC_W + LEVEL_W;
  localparam int CROSS_SUM_W = CROSS_W + $clog2(S);
  localparam int SQUARE_W = 2 * SMP_W;
  localparam int POWER_W = SQUARE_W + $clog2(S);
  localparam int RHO_ACC_W = RHO_W + RHO_FRAC + 1;
  localparam int QGAIN_ACC_W = QGAIN_W + QGAIN_FRAC + 2;

  typedef logic signed [CROSS_SUM_W-1:0] cross_sum_t;
  typedef logic signed [POWER_W+1:0] power_t;

  // CORRECTION IN USE
  logic signed [  RHO_ACC_W-1:0] rho_acc;
  logic        [QGAIN_ACC_W-1:0] qgain_acc;
  logic signed [  RHO_ACC_W-1:0] rho_acc_next;
  rho_t                          rho_used_s7;
  logic        [    QGAIN_W-1:0] ingest_qgain;
  logic        [    QGAIN_W-1:0] qgain_used;
  logic                          ingest_enable_s7;
  logic                          ingest_enable_s8;
  logic                          ingest_enable_s9;

  assign ingest_qgain = QGAIN_W'(qgain_acc >> QGAIN_FRAC);
  assign qgain_used   = ingest_enable_s9 ? ingest_qgain : QGAIN_ONE;

  // STAGES 8 TO 12: SAMPLE SLICES
  logic [S-1:0]               ingest_sample_sat_s10;
  logic [S-1:0][ CROSS_W-1:0] ingest_cross_s10;
  logic [S-1:0][SQUARE_W-1:0] ingest_i_square_s12;
  logic [S-1:0][SQUARE_W-1:0] ingest_q_square_s12;

  for (genvar n = 0; n < S; n++) begin : g_sample
    kd_ingest_iq_sample u_sample (
        .clk            (clk),
        .iq_i_s7        (ingest_i_s7[n]),
        .iq_q_s7        (ingest_q_s7[n]),
        .iq_rho_s7      (rho_used_s7),
        .iq_qgain_s9    (qgain_used),
        .iq_i_s11       (ingest_i_s11[n]),
        .iq_q_s11       (ingest_q_s11[n]),
        .iq_sat_s10     (ingest_sample_sat_s10[n]),
        .iq_cross_s10   (ingest_cross_s10[n]),
        .iq_i_square_s12(ingest_i_square_s12[n]),
        .iq_q_square_s12(ingest_q_square_s12[n])
    );
  end

  always_ff @(posedge clk) begin
    ingest_sat_s11 <= |ingest_sample_sat_s10;
  end

  // ENABLE PIPE
  logic [17:10] ingest_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_enable_s7 <= INGEST_CFG_RESET.iq_enable;
      ingest_enable_s8 <= 1'b0;
      ingest_enable_s9 <= 1'b0;
      ingest_enable_q  <= '0;
    end else begin
      ingest_enable_s7 <= cfg_iq_enable;
      ingest_enable_s8 <= ingest_enable_s7;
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

  cross_sum_t rho_step;
  cross_sum_t rho_sum;

  assign rho_step = ingest_cross_sum_s15 >>> RHO_SHIFT;
  assign rho_sum  = cross_sum_t'(rho_acc) + rho_step;

  always_comb begin
    rho_acc_next = rho_acc;
    if (ingest_rho_update_s15 && ingest_enable_q[15]) begin
      rho_acc_next = (rho_sum > CROSS_SUM_W'(RHO_ACC_MAX)) ? RHO_ACC_MAX
                   : (rho_sum < CROSS_SUM_W'(RHO_ACC_MIN)) ? RHO_ACC_MIN : RHO_ACC_W'(rho_sum);
    end
  end

  // The rho in use is registered beside the accumulator from its next value and the stage 6
  // enable, so it equals the gated accumulator and the samples start at a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rho_acc     <= '0;
      rho_used_s7 <= '0;
    end else begin
      rho_acc     <= rho_acc_next;
      rho_used_s7 <= cfg_iq_enable ? rho_t'(rho_acc_next >>> RHO_FRAC) : '0;
    end
  end

  // Q GAIN ESTIMATE
  // Drives the power of the corrected Q to the power of I.
  logic signed [POWER_W-1:0] ingest_i_power_s17;
  logic signed [POWER_W-1:0] ingest_q_power_s17;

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
