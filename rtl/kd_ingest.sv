// ADC ingest: deskew, I/Q skew, DC, gain and I/Q imbalance correction, loss of signal.
module kd_ingest
  import kd_pkg::*;
  import kd_ingest_pkg::*;
  import kd_ingest_skew_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_adc_t [S-1:0] adc_ingest_xi,
    input kd_adc_t [S-1:0] adc_ingest_xq,
    input kd_adc_t [S-1:0] adc_ingest_yi,
    input kd_adc_t [S-1:0] adc_ingest_yq,
    input kd_sb_t          adc_ingest_sb,
    // verilator lint_off UNUSEDSIGNAL
    // Only the ingest fields of the configuration and the freeze of the sequencer are used.
    input kd_cfg_t         ctrl_all_cfg,
    input kd_seq_t         ctrl_all_seq,
    // verilator lint_on UNUSEDSIGNAL

    output kd_smp_t [NPOL-1:0][S-1:0] ingest_cdcomp_data,
    output kd_sb_t                    ingest_cdcomp_sb,
    output logic                      ingest_ctrl_los,
    output logic                      ingest_ctrl_low_power,
    output logic    [    15:0]        ingest_ctrl_clips,
    output logic                      ingest_ctrl_sat
);

  localparam int LANE_XI = 0;
  localparam int LANE_XQ = 1;
  localparam int LANE_YI = 2;
  localparam int LANE_YQ = 3;
  localparam int LAST_UPDATE = 17;  // stage of the last estimator update

  // SIDEBAND
  // A word depends on itself and on the word before it (deskew and interpolator history).
  kd_sb_t [INGEST_DEPTH:1] ingest_sb_q;
  kd_sb_t                  ingest_sb_s0;
  logic                    ingest_clean_last;

  always_comb begin
    ingest_sb_s0       = adc_ingest_sb;
    ingest_sb_s0.clean = adc_ingest_sb.clean && ingest_clean_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_sb_q       <= '0;
      ingest_clean_last <= 1'b0;
    end else begin
      ingest_clean_last <= adc_ingest_sb.clean;
      ingest_sb_q[1]    <= ingest_sb_s0;
      for (int stage = 2; stage <= INGEST_DEPTH; stage++) begin
        ingest_sb_q[stage] <= ingest_sb_q[stage-1];
      end
    end
  end

  assign ingest_cdcomp_sb = ingest_sb_q[INGEST_DEPTH];

  // ACTIVE CONFIGURATION
  ingest_cfg_t cfg_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active <= INGEST_CFG_RESET;
    end else if (adc_ingest_sb.commit) begin
      cfg_active.iq_skew       <= ctrl_all_cfg.iq_skew;
      cfg_active.dc_enable     <= ctrl_all_cfg.dc_enable;
      cfg_active.agc_enable    <= ctrl_all_cfg.agc_enable;
      cfg_active.iq_enable     <= ctrl_all_cfg.iq_enable;
      cfg_active.agc_target    <= ctrl_all_cfg.agc_target;
      cfg_active.agc_shift     <= ctrl_all_cfg.agc_shift;
      cfg_active.los_threshold <= ctrl_all_cfg.los_threshold;
      cfg_active.los_count     <= ctrl_all_cfg.los_count;
    end
  end

  // STAGE COPIES
  // Each field changes when the marker word reaches the stage that uses it, so every word is
  // processed under one configuration. The enables are copied a stage early and the AGC target
  // and shift two stages early, because the slices register them again.
  coef_t [NLANE-1:0][2*SKEW_SIDE:0] cfg_coef_s1;
  logic                             cfg_dc_enable_s3;
  logic                             cfg_agc_enable_s4;
  logic                             cfg_iq_enable_s6;
  logic  [     15:0]                cfg_los_threshold_s7;
  logic  [     15:0]                cfg_los_count_s11;
  logic  [     15:0]                cfg_agc_target_s11;
  logic  [      3:0]                cfg_agc_shift_s11;

  function automatic int skew_row(input logic [6:0] field);
    automatic int value = int'(signed'(field));
    if (value > SKEW_RANGE) value = SKEW_RANGE;
    if (value < -SKEW_RANGE) value = -SKEW_RANGE;
    return value + SKEW_RANGE;
  endfunction

  // The interpolator taps are registered in each lane, next to the slices that they fan out to.
  always_comb begin
    for (int lane = 0; lane < NLANE; lane++) begin
      for (int tap = 0; tap < SKEW_TAPS; tap++) begin
        cfg_coef_s1[lane][tap] = SKEW_COEF[skew_row(cfg_active.iq_skew[lane])][tap];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_dc_enable_s3     <= INGEST_CFG_RESET.dc_enable;
      cfg_agc_enable_s4    <= INGEST_CFG_RESET.agc_enable;
      cfg_iq_enable_s6     <= INGEST_CFG_RESET.iq_enable;
      cfg_los_threshold_s7 <= INGEST_CFG_RESET.los_threshold;
      cfg_los_count_s11    <= INGEST_CFG_RESET.los_count;
      cfg_agc_target_s11   <= INGEST_CFG_RESET.agc_target;
      cfg_agc_shift_s11    <= INGEST_CFG_RESET.agc_shift;
    end else begin
      if (ingest_sb_q[2].commit) cfg_dc_enable_s3 <= cfg_active.dc_enable;
      if (ingest_sb_q[3].commit) cfg_agc_enable_s4 <= cfg_active.agc_enable;
      if (ingest_sb_q[5].commit) cfg_iq_enable_s6 <= cfg_active.iq_enable;
      if (ingest_sb_q[6].commit) cfg_los_threshold_s7 <= cfg_active.los_threshold;
      if (ingest_sb_q[10].commit) begin
        cfg_los_count_s11  <= cfg_active.los_count;
        cfg_agc_target_s11 <= cfg_active.agc_target;
        cfg_agc_shift_s11  <= cfg_active.agc_shift;
      end
    end
  end

  // STAGE 1: INPUT
  // Invalid words enter as zeros.
  kd_adc_t [NLANE-1:0][      S-1:0] ingest_word_s1;
  kd_adc_t [NLANE-1:0][HISTORY-1:0] ingest_prev_s1;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NLANE; lane++) begin
      ingest_prev_s1[lane] <= ingest_word_s1[lane][S-1-:HISTORY];
    end
    if (adc_ingest_sb.valid) begin
      ingest_word_s1 <= {adc_ingest_yq, adc_ingest_yi, adc_ingest_xq, adc_ingest_xi};
    end else begin
      ingest_word_s1 <= '0;
    end
  end

  // MONITOR
  logic ingest_low_power_s8;
  logic ingest_low_power_s9;
  logic ingest_low_power_s12;
  logic [15:0] ingest_clips_s12;

  kd_ingest_monitor u_monitor (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingest_word_s1      (ingest_word_s1),
      .ingest_valid_s7     (ingest_sb_q[7].valid),
      .ingest_valid_s11    (ingest_sb_q[11].valid),
      .cfg_los_threshold   (cfg_los_threshold_s7),
      .cfg_los_count       (cfg_los_count_s11),
      .ingest_low_power_s8 (ingest_low_power_s8),
      .ingest_low_power_s9 (ingest_low_power_s9),
      .ingest_low_power_s12(ingest_low_power_s12),
      .ingest_los          (ingest_ctrl_los),
      .ingest_clips_s12    (ingest_clips_s12)
  );

  // ESTIMATOR QUALIFIER
  // Estimators learn only from valid, clean words when neither input word was low in power.
  // The raw flag is used, not the qualified LOS, so no gain winds up while LOS qualifies.
  logic [LAST_UPDATE:8] ingest_learn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_learn_q <= '0;
    end else begin
      ingest_learn_q <= {
        ingest_learn_q[LAST_UPDATE-1:8], ingest_sb_q[7].valid && ingest_sb_q[7].clean
      };
    end
  end

  logic ingest_quiet_s8;
  logic ingest_dc_update_s10;
  logic ingest_agc_update_s13;
  logic ingest_rho_update_s15;
  logic ingest_gain_update_s17;
  logic [LAST_UPDATE:9] ingest_quiet_q;

  assign ingest_quiet_s8 = !ingest_low_power_s8 && !ingest_low_power_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_quiet_q <= '0;
    end else begin
      ingest_quiet_q <= {ingest_quiet_q[LAST_UPDATE-1:9], ingest_quiet_s8};
    end
  end

  assign ingest_dc_update_s10   = ingest_learn_q[10] && ingest_quiet_q[10] && !ctrl_all_seq.freeze;
  assign ingest_agc_update_s13  = ingest_learn_q[13] && ingest_quiet_q[13] && !ctrl_all_seq.freeze;
  assign ingest_rho_update_s15  = ingest_learn_q[15] && ingest_quiet_q[15] && !ctrl_all_seq.freeze;
  assign ingest_gain_update_s17 = ingest_learn_q[17] && ingest_quiet_q[17] && !ctrl_all_seq.freeze;

  // LANES
  agc_t [NLANE-1:0][S-1:0] ingest_level_s7;
  logic [NLANE-1:0]        ingest_lane_sat_s7;

  for (genvar lane = 0; lane < NLANE; lane++) begin : g_lane
    kd_ingest_lane u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .ingest_word_s1       (ingest_word_s1[lane]),
        .ingest_prev_s1       (ingest_prev_s1[lane]),
        .ingest_commit_s0     (adc_ingest_sb.commit),
        .cfg_deskew           (ctrl_all_cfg.deskew[lane]),
        .ingest_commit_s1     (ingest_sb_q[1].commit),
        .cfg_coef             (cfg_coef_s1[lane]),
        .cfg_dc_enable        (cfg_dc_enable_s3),
        .cfg_agc_enable       (cfg_agc_enable_s4),
        .cfg_agc_target       (cfg_agc_target_s11),
        .cfg_agc_shift        (cfg_agc_shift_s11),
        .ingest_dc_update_s10 (ingest_dc_update_s10),
        .ingest_agc_update_s13(ingest_agc_update_s13),
        .ingest_level_s7      (ingest_level_s7[lane]),
        .ingest_sat_s7        (ingest_lane_sat_s7[lane])
    );
  end

  // I/Q CORRECTION
  sample_t [NPOL-1:0][S-1:0] ingest_i_s11;
  sample_t [NPOL-1:0][S-1:0] ingest_q_s11;
  logic    [NPOL-1:0]        ingest_iq_sat_s11;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    kd_ingest_iq u_iq (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .ingest_i_s7           (ingest_level_s7[pol==0?LANE_XI : LANE_YI]),
        .ingest_q_s7           (ingest_level_s7[pol==0?LANE_XQ : LANE_YQ]),
        .cfg_iq_enable         (cfg_iq_enable_s6),
        .ingest_rho_update_s15 (ingest_rho_update_s15),
        .ingest_gain_update_s17(ingest_gain_update_s17),
        .ingest_i_s11          (ingest_i_s11[pol]),
        .ingest_q_s11          (ingest_q_s11[pol]),
        .ingest_sat_s11        (ingest_iq_sat_s11[pol])
    );
  end

  // SATURATION FLAGS
  logic [11:8] ingest_lane_sat_q;
  logic        ingest_sat_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_lane_sat_q <= '0;
      ingest_sat_s12    <= 1'b0;
    end else begin
      ingest_lane_sat_q <= {ingest_lane_sat_q[10:8], |ingest_lane_sat_s7};
      ingest_sat_s12    <= ingest_lane_sat_q[11] || (|ingest_iq_sat_s11);
    end
  end

  // STAGE 12: OUTPUT
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int n = 0; n < S; n++) begin
        ingest_cdcomp_data[pol][n].re <= ingest_i_s11[pol][n];
        ingest_cdcomp_data[pol][n].im <= ingest_q_s11[pol][n];
      end
    end
  end

  assign ingest_ctrl_sat       = ingest_cdcomp_sb.valid && ingest_sat_s12;
  assign ingest_ctrl_low_power = ingest_low_power_s12;
  assign ingest_ctrl_clips     = ingest_cdcomp_sb.valid ? ingest_clips_s12 : '0;

endmodule
