// Timing recovery, from compensated words and bins to T/2 samples and the clock-control word.
module kd_timing
  import kd_pkg::*;
  import kd_timing_ted_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_smp_t [NPOL-1:0][S-1:0] cdcomp_timing_data,
    input kd_sb_t                    cdcomp_timing_sb,
    input kd_bin_t [NPOL-1:0][N-1:0] cdcomp_timing_bins,
    input kd_sb_t                    cdcomp_timing_bins_sb,
    input logic                      cdcomp_timing_bins_new,

    /* verilator lint_off UNUSEDSIGNAL */  // only the timing fields are used
    input kd_cfg_t                 ctrl_all_cfg,
    input kd_seq_t                 ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [COG_W-1:0] adapt_timing_cog,

    output kd_smp_t     [    NPOL-1:0][T2-1:0] timing_mimo_data,
    output kd_sb_t                             timing_mimo_sb,
    output logic        [METRIC_W-1:0]         timing_cdcomp_metric,
    output logic                               timing_cdcomp_metric_valid,
    output logic signed [CLKCTL_W-1:0]         timing_synth_clkctl,
    output logic                               timing_ctrl_locked,
    output logic                               timing_ctrl_sat
);

  localparam int DATA_STAGES = 6;  // resampler 4, fine phase 2
  localparam int PAD = TIMING_DEPTH - DATA_STAGES;
  localparam int WEIGHT_W = 12;
  localparam int NEW_SET_DELAY = 20 + TED_WINDOW;  // first bins of a set to the last mixed window

  // ACTIVE CONFIGURATION
  typedef struct packed {
    logic       timing_enable;
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
  } active_cfg_t;

  localparam active_cfg_t ACTIVE_RESET = '{
      timing_enable: 1'b1,
      kp_shift: kd_regs_pkg::TIMING_KP_SHIFT_RESET,
      ki_shift: kd_regs_pkg::TIMING_KI_SHIFT_RESET
  };

  active_cfg_t timing_active_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_active_cfg <= ACTIVE_RESET;
    end else if (cdcomp_timing_sb.commit) begin
      timing_active_cfg.timing_enable <= ctrl_all_cfg.timing_enable;
      timing_active_cfg.kp_shift      <= ctrl_all_cfg.timing_kp_shift;
      timing_active_cfg.ki_shift      <= ctrl_all_cfg.timing_ki_shift;
    end
  end

  // TIMING ERROR DETECTOR
  logic signed [15:0] ted_loop_error;
  logic               ted_loop_valid;

  kd_timing_ted u_ted (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ted_in_bins         (cdcomp_timing_bins),
      .ted_in_sb           (cdcomp_timing_bins_sb),
      .ted_loop_error      (ted_loop_error),
      .ted_loop_valid      (ted_loop_valid),
      .ted_out_metric      (timing_cdcomp_metric),
      .ted_out_metric_valid(timing_cdcomp_metric_valid)
  );

  // RESTART
  // A new CD set restarts an unlocked loop once the last detector window with old bins has
  // passed, so the integrator never keeps what it learnt on bins that were not compensated.
  logic [NEW_SET_DELAY-1:0] timing_new_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_new_set_q <= '0;
    end else begin
      timing_new_set_q <= {timing_new_set_q[NEW_SET_DELAY-2:0], cdcomp_timing_bins_new};
    end
  end

  // LOOP FILTER AND FINE PHASE
  // The register enables the loop and the sequencer schedules it, so the loop stands still
  // through CD_SCAN, where the detector follows the clock tone of the scan's hypotheses.
  logic                     timing_loop_run;
  logic [3:0][WEIGHT_W-1:0] loop_farrow_weight;
  logic                     loop_farrow_back;
  logic                     loop_sat;

  assign timing_loop_run = timing_active_cfg.timing_enable & ctrl_all_seq.timing_track;

  kd_timing_loop #(
      .WEIGHT_W(WEIGHT_W)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .ted_loop_error    (ted_loop_error),
      .ted_loop_valid    (ted_loop_valid),
      .adapt_loop_cog    (adapt_timing_cog),
      .loop_run          (timing_loop_run),
      .loop_kp_shift     (timing_active_cfg.kp_shift),
      .loop_ki_shift     (timing_active_cfg.ki_shift),
      .loop_freeze       (ctrl_all_seq.freeze),
      .loop_reacquire    (ctrl_all_seq.reacquire),
      .loop_new_set      (timing_new_set_q[NEW_SET_DELAY-1]),
      .loop_out_clkctl   (timing_synth_clkctl),
      .loop_out_locked   (timing_ctrl_locked),
      .loop_farrow_weight(loop_farrow_weight),
      .loop_farrow_back  (loop_farrow_back),
      .loop_out_sat      (loop_sat)
  );

  // SIDEBAND
  // An output word also uses the last samples of the previous input word.
  logic   timing_prev_clean;
  kd_sb_t timing_in_sb;
  kd_sb_t timing_pad_sb;
  kd_sb_t timing_resamp_sb_s4;
  kd_sb_t timing_farrow_sb_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_prev_clean <= 1'b0;
    end else begin
      timing_prev_clean <= cdcomp_timing_sb.clean;
    end
  end

  always_comb begin
    timing_in_sb       = cdcomp_timing_sb;
    timing_in_sb.clean = cdcomp_timing_sb.clean & timing_prev_clean;
  end

  kd_sb_pipe #(
      .DEPTH(PAD)
  ) u_pad_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .sb_in (timing_in_sb),
      .sb_out(timing_pad_sb)
  );

  kd_sb_pipe #(
      .DEPTH(4)
  ) u_resamp_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .sb_in (timing_pad_sb),
      .sb_out(timing_resamp_sb_s4)
  );

  kd_sb_pipe #(
      .DEPTH(2)
  ) u_farrow_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .sb_in (timing_resamp_sb_s4),
      .sb_out(timing_farrow_sb_s2)
  );

  assign timing_mimo_sb = timing_farrow_sb_s2;

  // PAD
  // The padding sits ahead of the resampler, where a word has S samples rather than 2P. Its last
  // register is the input register of each resampler.
  kd_smp_t [PAD-2:0][NPOL-1:0][S-1:0] timing_pad_data;

  always_ff @(posedge clk) begin
    timing_pad_data[0] <= cdcomp_timing_data;
    for (int stage = 1; stage < PAD - 1; stage++) begin
      timing_pad_data[stage] <= timing_pad_data[stage-1];
    end
  end

  // RESAMPLER AND FINE PHASE
  kd_smp_t [NPOL-1:0][T2-1:0] timing_resamp_data_s4;
  logic    [NPOL-1:0][T2-1:0] timing_resamp_sat_s4;
  logic    [NPOL-1:0][T2-1:0] timing_farrow_sat_s2;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    kd_timing_resamp u_resamp (
        .clk               (clk),
        .resamp_in_data    (timing_pad_data[PAD-2][pol]),
        .resamp_out_data_s4(timing_resamp_data_s4[pol]),
        .resamp_out_sat_s4 (timing_resamp_sat_s4[pol])
    );

    kd_timing_farrow #(
        .WEIGHT_W(WEIGHT_W)
    ) u_farrow (
        .clk               (clk),
        .rst_n             (rst_n),
        .farrow_in_data    (timing_resamp_data_s4[pol]),
        .farrow_weight     (loop_farrow_weight),
        .farrow_back       (loop_farrow_back),
        .farrow_out_data_s2(timing_mimo_data[pol]),
        .farrow_out_sat_s2 (timing_farrow_sat_s2[pol])
    );
  end

  // SATURATION EVENTS
  // Data flags carry no reset, so they only count on a valid word. Every slice registers its own
  // flag, so the OR across the lanes is the only logic ahead of this register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_ctrl_sat <= 1'b0;
    end else begin
      timing_ctrl_sat <= loop_sat
          | (timing_resamp_sb_s4.valid & (|timing_resamp_sat_s4))
          | (timing_farrow_sb_s2.valid & (|timing_farrow_sat_s2));
    end
  end

endmodule
