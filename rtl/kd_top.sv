// Receive equalizer and carrier recovery, from ADC lanes to soft bits.
module kd_top
  import kd_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,

  // ADC sample interface
  input  logic                           adc_valid,
  input  logic                           adc_tag,
  input  kd_adc_t [S-1:0]                adc_xi,
  input  kd_adc_t [S-1:0]                adc_xq,
  input  kd_adc_t [S-1:0]                adc_yi,
  input  kd_adc_t [S-1:0]                adc_yq,

  // Sampling-clock synthesizer
  output logic signed [CLKCTL_W-1:0]     clkctl_word,

  // Soft bits to the FEC, no TREADY
  output logic                           m_axis_tvalid,
  output logic [NPOL*P*LLR_PER_SYM*LLR_W-1:0] m_axis_tdata,
  output logic [2*P+1:0]                 m_axis_tuser,

  // APB4 register port
  input  logic                           psel,
  input  logic                           penable,
  input  logic                           pwrite,
  input  logic [15:0]                    paddr,
  input  logic [31:0]                    pwdata,
  input  logic [3:0]                     pstrb,
  input  logic [2:0]                     pprot,
  output logic                           pready,
  output logic [31:0]                    prdata,
  output logic                           pslverr,

  output logic                           irq
);

  // RESET
  logic rst_sync_n;

  kd_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_in_n   (rst_n),
    .rst_out_n  (rst_sync_n)
  );

  // CONFIGURATION AND SEQUENCER
  kd_cfg_t ctrl_all_cfg;
  kd_seq_t ctrl_all_seq;
  logic    ctrl_ingest_commit;

  // INPUT SIDEBAND
  kd_sb_t adc_ingest_sb;

  always_comb begin
    adc_ingest_sb        = SB_IDLE;
    adc_ingest_sb.valid  = adc_valid;
    adc_ingest_sb.clean  = adc_valid;
    adc_ingest_sb.tag    = adc_tag;
    adc_ingest_sb.commit = ctrl_ingest_commit;
  end

  // INGEST
  kd_smp_t [NPOL-1:0][S-1:0] ingest_cdcomp_data;
  kd_sb_t                    ingest_cdcomp_sb;
  logic                      ingest_ctrl_los;
  logic                      ingest_ctrl_low_power;
  logic [15:0]               ingest_ctrl_clips;
  logic                      ingest_ctrl_sat;

  kd_ingest u_ingest (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .adc_ingest_xi         (adc_xi),
    .adc_ingest_xq         (adc_xq),
    .adc_ingest_yi         (adc_yi),
    .adc_ingest_yq         (adc_yq),
    .adc_ingest_sb         (adc_ingest_sb),
    .ctrl_all_cfg          (ctrl_all_cfg),
    .ctrl_all_seq          (ctrl_all_seq),
    .ingest_cdcomp_data    (ingest_cdcomp_data),
    .ingest_cdcomp_sb      (ingest_cdcomp_sb),
    .ingest_ctrl_los       (ingest_ctrl_los),
    .ingest_ctrl_low_power (ingest_ctrl_low_power),
    .ingest_ctrl_clips     (ingest_ctrl_clips),
    .ingest_ctrl_sat       (ingest_ctrl_sat)
  );

  // CD COMPENSATION
  kd_smp_t [NPOL-1:0][S-1:0] cdcomp_timing_data;
  kd_sb_t                    cdcomp_timing_sb;
  kd_bin_t [NPOL-1:0][N-1:0] cdcomp_timing_bins;
  kd_sb_t                    cdcomp_timing_bins_sb;
  logic                      cdcomp_timing_bins_new;
  logic [METRIC_W-1:0]       timing_cdcomp_metric;
  logic                      timing_cdcomp_metric_valid;
  logic signed [CD_W-1:0]    cdcomp_ctrl_cd_in_use;
  logic signed [CD_W-1:0]    cdcomp_ctrl_scan_result;
  logic                      cdcomp_ctrl_scan_busy;
  logic                      cdcomp_ctrl_scan_done;
  logic                      cdcomp_ctrl_sat;

  kd_cdcomp u_cdcomp (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .ingest_cdcomp_data         (ingest_cdcomp_data),
    .ingest_cdcomp_sb           (ingest_cdcomp_sb),
    .ctrl_all_cfg               (ctrl_all_cfg),
    .ctrl_all_seq               (ctrl_all_seq),
    .timing_cdcomp_metric       (timing_cdcomp_metric),
    .timing_cdcomp_metric_valid (timing_cdcomp_metric_valid),
    .cdcomp_timing_data         (cdcomp_timing_data),
    .cdcomp_timing_sb           (cdcomp_timing_sb),
    .cdcomp_timing_bins         (cdcomp_timing_bins),
    .cdcomp_timing_bins_sb      (cdcomp_timing_bins_sb),
    .cdcomp_timing_bins_new     (cdcomp_timing_bins_new),
    .cdcomp_ctrl_cd_in_use      (cdcomp_ctrl_cd_in_use),
    .cdcomp_ctrl_scan_result    (cdcomp_ctrl_scan_result),
    .cdcomp_ctrl_scan_busy      (cdcomp_ctrl_scan_busy),
    .cdcomp_ctrl_scan_done      (cdcomp_ctrl_scan_done),
    .cdcomp_ctrl_sat            (cdcomp_ctrl_sat)
  );

  // TIMING RECOVERY
  kd_smp_t [NPOL-1:0][T2-1:0] timing_mimo_data;
  kd_sb_t                     timing_mimo_sb;
  logic signed [COG_W-1:0]    adapt_timing_cog;
  logic                       timing_ctrl_locked;
  logic                       timing_ctrl_sat;

  kd_timing u_timing (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .cdcomp_timing_data         (cdcomp_timing_data),
    .cdcomp_timing_sb           (cdcomp_timing_sb),
    .cdcomp_timing_bins         (cdcomp_timing_bins),
    .cdcomp_timing_bins_sb      (cdcomp_timing_bins_sb),
    .cdcomp_timing_bins_new     (cdcomp_timing_bins_new),
    .ctrl_all_cfg               (ctrl_all_cfg),
    .ctrl_all_seq               (ctrl_all_seq),
    .adapt_timing_cog           (adapt_timing_cog),
    .timing_mimo_data           (timing_mimo_data),
    .timing_mimo_sb             (timing_mimo_sb),
    .timing_cdcomp_metric       (timing_cdcomp_metric),
    .timing_cdcomp_metric_valid (timing_cdcomp_metric_valid),
    .timing_synth_clkctl        (clkctl_word),
    .timing_ctrl_locked         (timing_ctrl_locked),
    .timing_ctrl_sat            (timing_ctrl_sat)
  );

  // EQUALIZER
  kd_tap_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_mimo_taps;
  logic                                   adapt_mimo_taps_load;
  logic [SF_POS_W-1:0]                    frame_mimo_pos;
  logic                                   frame_mimo_pos_valid;
  logic [NPOL-1:0][2:0]                   frame_mimo_align;
  kd_sym_t [NPOL-1:0][P-1:0]              mimo_foe_data;
  kd_sb_t                                 mimo_foe_sb;
  logic                                   mimo_ctrl_sat;

  kd_mimo u_mimo (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .timing_mimo_data     (timing_mimo_data),
    .timing_mimo_sb       (timing_mimo_sb),
    .ctrl_all_cfg         (ctrl_all_cfg),
    .adapt_mimo_taps      (adapt_mimo_taps),
    .adapt_mimo_taps_load (adapt_mimo_taps_load),
    .frame_mimo_pos       (frame_mimo_pos),
    .frame_mimo_pos_valid (frame_mimo_pos_valid),
    .frame_mimo_align     (frame_mimo_align),
    .mimo_foe_data        (mimo_foe_data),
    .mimo_foe_sb          (mimo_foe_sb),
    .mimo_ctrl_sat        (mimo_ctrl_sat)
  );

  // FREQUENCY OFFSET
  logic signed [NCO_W-1:0] frame_foe_coarse_inc;
  logic                    frame_foe_coarse_valid;
  kd_sym_t [NPOL-1:0][P-1:0] foe_cpr_data;
  kd_sb_t                  foe_cpr_sb;
  logic [NCO_W-1:0]        foe_adapt_phase;
  logic signed [NCO_W-1:0] foe_adapt_inc;
  logic signed [NCO_W-1:0] foe_ctrl_inc;
  logic                    foe_ctrl_sat;

  kd_foe u_foe (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .mimo_foe_data          (mimo_foe_data),
    .mimo_foe_sb            (mimo_foe_sb),
    .ctrl_all_cfg           (ctrl_all_cfg),
    .ctrl_all_seq           (ctrl_all_seq),
    .frame_foe_coarse_inc   (frame_foe_coarse_inc),
    .frame_foe_coarse_valid (frame_foe_coarse_valid),
    .foe_cpr_data           (foe_cpr_data),
    .foe_cpr_sb             (foe_cpr_sb),
    .foe_adapt_phase        (foe_adapt_phase),
    .foe_adapt_inc          (foe_adapt_inc),
    .foe_ctrl_inc           (foe_ctrl_inc),
    .foe_ctrl_sat           (foe_ctrl_sat)
  );

  // CARRIER PHASE
  logic [1:0]                     frame_cpr_ref_map;
  logic [NPOL-1:0][1:0]           frame_cpr_quadrant;
  logic                           frame_cpr_quadrant_valid;
  kd_sym_t [NPOL-1:0][P-1:0]      cpr_demap_data;
  kd_sb_t                         cpr_demap_sb;
  kd_phase_t [NPOL-1:0][NBLOCK-1:0] cpr_adapt_phase;
  logic [NBLOCK-1:0]              cpr_adapt_phase_valid;
  logic [NPOL-1:0][kd_cpr_pkg::NENTRY-1:0] cpr_lock_checked;
  logic [NPOL-1:0][kd_cpr_pkg::NENTRY-1:0] cpr_lock_wrong;
  logic [NPOL-1:0]                cpr_lock_corrected;
  logic [7:0]                     cpr_ctrl_slips;
  logic                           cpr_ctrl_sat;

  kd_cpr u_cpr (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .foe_cpr_data             (foe_cpr_data),
    .foe_cpr_sb               (foe_cpr_sb),
    .ctrl_all_cfg             (ctrl_all_cfg),
    .ctrl_all_seq             (ctrl_all_seq),
    .frame_cpr_ref_map        (frame_cpr_ref_map),
    .frame_cpr_quadrant       (frame_cpr_quadrant),
    .frame_cpr_quadrant_valid (frame_cpr_quadrant_valid),
    .cpr_demap_data           (cpr_demap_data),
    .cpr_demap_sb             (cpr_demap_sb),
    .cpr_adapt_phase          (cpr_adapt_phase),
    .cpr_adapt_phase_valid    (cpr_adapt_phase_valid),
    .cpr_lock_checked         (cpr_lock_checked),
    .cpr_lock_wrong           (cpr_lock_wrong),
    .cpr_lock_corrected       (cpr_lock_corrected),
    .cpr_ctrl_slips           (cpr_ctrl_slips),
    .cpr_ctrl_sat             (cpr_ctrl_sat)
  );

  // FRAMING
  logic                           frame_demap_swap;
  logic                           frame_demap_conj;
  logic [NPOL-1:0][SCALE_W-1:0]   frame_demap_scale;
  logic                           frame_lock_locked;
  logic                           frame_ctrl_detected;
  logic                           frame_adapt_same_pol;
  logic                           frame_ctrl_lock_lost;
  logic                           adapt_ctrl_reinit;
  // The interrupt follows the lock at the output, so the gain pulse of kd_frame is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           frame_ctrl_lock_gained;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NPOL-1:0][SNR_W-1:0]     frame_ctrl_snr;

  kd_frame u_frame (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .mimo_frame_data          (mimo_foe_data),
    .mimo_frame_sb            (mimo_foe_sb),
    .cpr_frame_data           (cpr_demap_data),
    .cpr_frame_sb             (cpr_demap_sb),
    .ctrl_all_cfg             (ctrl_all_cfg),
    .ctrl_all_seq             (ctrl_all_seq),
    .adapt_frame_reinit       (adapt_ctrl_reinit),
    .frame_mimo_pos           (frame_mimo_pos),
    .frame_mimo_pos_valid     (frame_mimo_pos_valid),
    .frame_mimo_align         (frame_mimo_align),
    .frame_foe_coarse_inc     (frame_foe_coarse_inc),
    .frame_foe_coarse_valid   (frame_foe_coarse_valid),
    .frame_cpr_ref_map        (frame_cpr_ref_map),
    .frame_cpr_quadrant       (frame_cpr_quadrant),
    .frame_cpr_quadrant_valid (frame_cpr_quadrant_valid),
    .frame_demap_swap         (frame_demap_swap),
    .frame_demap_conj         (frame_demap_conj),
    .frame_demap_scale        (frame_demap_scale),
    .frame_demap_locked       (frame_lock_locked),
    .frame_adapt_same_pol     (frame_adapt_same_pol),
    .frame_ctrl_lock_lost     (frame_ctrl_lock_lost),
    .frame_ctrl_lock_gained   (frame_ctrl_lock_gained),
    .frame_ctrl_detected      (frame_ctrl_detected),
    .frame_ctrl_snr           (frame_ctrl_snr)
  );

  // OUTPUT LOCK
  logic lock_demap_locked;
  logic ctrl_lock_acquired;
  logic lock_ctrl_locked;
  logic lock_ctrl_gained;

  // DEMAPPER
  logic                                       demap_out_tvalid;
  logic [NPOL*P*LLR_PER_SYM*LLR_W-1:0]        demap_out_tdata;
  logic [2*P+1:0]                             demap_out_tuser;
  logic                                       demap_ctrl_commit_done;

  kd_demap u_demap (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .cpr_demap_data         (cpr_demap_data),
    .cpr_demap_sb           (cpr_demap_sb),
    .ctrl_all_cfg           (ctrl_all_cfg),
    .frame_demap_swap       (frame_demap_swap),
    .frame_demap_conj       (frame_demap_conj),
    .frame_demap_scale      (frame_demap_scale),
    .frame_demap_locked     (lock_demap_locked),
    .demap_out_tvalid       (demap_out_tvalid),
    .demap_out_tdata        (demap_out_tdata),
    .demap_out_tuser        (demap_out_tuser),
    .demap_ctrl_commit_done (demap_ctrl_commit_done)
  );

  kd_lock u_lock (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .ctrl_all_seq              (ctrl_all_seq),
    .ctrl_lock_acquired        (ctrl_lock_acquired),
    .frame_lock_locked         (frame_lock_locked),
    .frame_lock_quadrant_valid (frame_cpr_quadrant_valid),
    .cpr_lock_checked          (cpr_lock_checked),
    .cpr_lock_wrong            (cpr_lock_wrong),
    .cpr_lock_corrected        (cpr_lock_corrected),
    .lock_demap_locked         (lock_demap_locked),
    .demap_lock_locked         (demap_out_tuser[2*P]),
    .lock_ctrl_locked          (lock_ctrl_locked),
    .lock_ctrl_gained          (lock_ctrl_gained)
  );

  // ADAPTATION AND TAP STORE
  logic                ctrl_adapt_tap_write;
  logic [5:0]          ctrl_adapt_tap_addr;
  kd_tap_t             ctrl_adapt_tap_wdata;
  logic                ctrl_adapt_tap_load;
  kd_tap_t             adapt_ctrl_tap_rdata;
  logic                adapt_ctrl_sat;

  kd_adapt u_adapt (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .timing_adapt_data     (timing_mimo_data),
    .timing_adapt_sb       (timing_mimo_sb),
    .mimo_adapt_data       (mimo_foe_data),
    .mimo_adapt_sb         (mimo_foe_sb),
    .foe_adapt_phase       (foe_adapt_phase),
    .foe_adapt_inc         (foe_adapt_inc),
    .cpr_adapt_phase       (cpr_adapt_phase),
    .cpr_adapt_phase_valid (cpr_adapt_phase_valid),
    .frame_adapt_same_pol  (frame_adapt_same_pol),
    .frame_adapt_align     (frame_mimo_align),
    .frame_adapt_ref_map   (frame_cpr_ref_map),
    .ctrl_all_cfg          (ctrl_all_cfg),
    .ctrl_all_seq          (ctrl_all_seq),
    .ctrl_adapt_tap_write  (ctrl_adapt_tap_write),
    .ctrl_adapt_tap_addr   (ctrl_adapt_tap_addr),
    .ctrl_adapt_tap_wdata  (ctrl_adapt_tap_wdata),
    .ctrl_adapt_tap_load   (ctrl_adapt_tap_load),
    .adapt_ctrl_tap_rdata  (adapt_ctrl_tap_rdata),
    .adapt_mimo_taps       (adapt_mimo_taps),
    .adapt_mimo_taps_load  (adapt_mimo_taps_load),
    .adapt_timing_cog      (adapt_timing_cog),
    .adapt_ctrl_reinit     (adapt_ctrl_reinit),
    .adapt_ctrl_sat        (adapt_ctrl_sat)
  );

  // DGD MONITOR
  logic [DGD_W-1:0] dgd_ctrl_value;

  kd_dgd u_dgd (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .adapt_dgd_taps      (adapt_mimo_taps),
    .adapt_dgd_taps_load (adapt_mimo_taps_load),
    .frame_dgd_align     (frame_mimo_align),
    .dgd_ctrl_value      (dgd_ctrl_value)
  );

  // CONTROL, REGISTERS, MONITORS AND CAPTURE
  kd_ctrl u_ctrl (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .psel                       (psel),
    .penable                    (penable),
    .pwrite                     (pwrite),
    .paddr                      (paddr),
    .pwdata                     (pwdata),
    .pstrb                      (pstrb),
    .pprot                      (pprot),
    .pready                     (pready),
    .prdata                     (prdata),
    .pslverr                    (pslverr),
    .irq                        (irq),
    .ctrl_all_cfg               (ctrl_all_cfg),
    .ctrl_all_seq               (ctrl_all_seq),
    .ctrl_ingest_commit         (ctrl_ingest_commit),
    .ctrl_lock_acquired         (ctrl_lock_acquired),
    .ingest_ctrl_los            (ingest_ctrl_los),
    .ingest_ctrl_low_power      (ingest_ctrl_low_power),
    .ingest_ctrl_clips          (ingest_ctrl_clips),
    .ingest_ctrl_sat            (ingest_ctrl_sat),
    .cdcomp_ctrl_cd_in_use      (cdcomp_ctrl_cd_in_use),
    .cdcomp_ctrl_scan_result    (cdcomp_ctrl_scan_result),
    .cdcomp_ctrl_scan_busy      (cdcomp_ctrl_scan_busy),
    .cdcomp_ctrl_scan_done      (cdcomp_ctrl_scan_done),
    .cdcomp_ctrl_sat            (cdcomp_ctrl_sat),
    .timing_ctrl_clkctl         (clkctl_word),
    .timing_ctrl_locked         (timing_ctrl_locked),
    .timing_ctrl_sat            (timing_ctrl_sat),
    .mimo_ctrl_data             (mimo_foe_data),
    .mimo_ctrl_sb               (mimo_foe_sb),
    .mimo_ctrl_sat              (mimo_ctrl_sat),
    .foe_ctrl_inc               (foe_ctrl_inc),
    .foe_ctrl_sat               (foe_ctrl_sat),
    .cpr_ctrl_data              (cpr_demap_data),
    .cpr_ctrl_sb                (cpr_demap_sb),
    .cpr_ctrl_slips             (cpr_ctrl_slips),
    .cpr_ctrl_sat               (cpr_ctrl_sat),
    .frame_ctrl_locked          (frame_lock_locked),
    .frame_ctrl_detected        (frame_ctrl_detected),
    .frame_foe_coarse_valid     (frame_foe_coarse_valid),
    .frame_ctrl_lock_lost       (frame_ctrl_lock_lost),
    .lock_ctrl_locked           (lock_ctrl_locked),
    .lock_ctrl_gained           (lock_ctrl_gained),
    .frame_ctrl_snr             (frame_ctrl_snr),
    .demap_ctrl_commit_done     (demap_ctrl_commit_done),
    .ctrl_adapt_tap_write       (ctrl_adapt_tap_write),
    .ctrl_adapt_tap_addr        (ctrl_adapt_tap_addr),
    .ctrl_adapt_tap_wdata       (ctrl_adapt_tap_wdata),
    .ctrl_adapt_tap_load        (ctrl_adapt_tap_load),
    .adapt_ctrl_tap_rdata       (adapt_ctrl_tap_rdata),
    .adapt_ctrl_reinit          (adapt_ctrl_reinit),
    .adapt_ctrl_sat             (adapt_ctrl_sat),
    .dgd_ctrl_value             (dgd_ctrl_value)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tuser  <= '0;
    end else begin
      m_axis_tvalid <= demap_out_tvalid;
      m_axis_tuser  <= demap_out_tuser;
    end
  end

  always_ff @(posedge clk) begin
    m_axis_tdata <= demap_out_tdata;
  end

endmodule
