// Register port, configuration commit, monitors, capture and sequencing.
module kd_ctrl
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] pprot,    // every access is served alike
    // verilator lint_on UNUSEDSIGNAL
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,
    output logic        irq,

    // Configuration and sequencing
    output kd_cfg_t ctrl_all_cfg,
    output kd_seq_t ctrl_all_seq,
    output logic    ctrl_ingest_commit,
    output logic    ctrl_lock_acquired,  // STATUS.ACQUIRED

    // Unit reports
    input logic ingest_ctrl_los,
    // verilator lint_off UNUSEDSIGNAL
    input logic ingest_ctrl_low_power,  // LOS qualifies it, so the sequencer reads LOS only
    // verilator lint_on UNUSEDSIGNAL
    input logic [15:0] ingest_ctrl_clips,
    input logic ingest_ctrl_sat,
    input logic signed [CD_W-1:0] cdcomp_ctrl_cd_in_use,
    input logic signed [CD_W-1:0] cdcomp_ctrl_scan_result,
    input logic cdcomp_ctrl_scan_busy,
    input logic cdcomp_ctrl_scan_done,
    input logic cdcomp_ctrl_sat,
    input logic signed [CLKCTL_W-1:0] timing_ctrl_clkctl,
    input logic timing_ctrl_locked,
    input logic timing_ctrl_sat,
    input kd_sym_t [NPOL-1:0][P-1:0] mimo_ctrl_data,
    // verilator lint_off UNUSEDSIGNAL
    input kd_sb_t mimo_ctrl_sb,  // tag unused
    // verilator lint_on UNUSEDSIGNAL
    input logic mimo_ctrl_sat,
    input logic signed [NCO_W-1:0] foe_ctrl_inc,
    input logic foe_ctrl_sat,
    input kd_sym_t [NPOL-1:0][P-1:0] cpr_ctrl_data,
    // verilator lint_off UNUSEDSIGNAL
    input kd_sb_t cpr_ctrl_sb,  // capture takes whole clocks
    // verilator lint_on UNUSEDSIGNAL
    input logic [7:0] cpr_ctrl_slips,
    input logic cpr_ctrl_sat,
    input logic frame_ctrl_locked,
    input logic frame_ctrl_detected,
    input logic frame_foe_coarse_valid,
    input logic frame_ctrl_lock_lost,
    input logic lock_ctrl_locked,
    input logic lock_ctrl_gained,
    input logic [NPOL-1:0][SNR_W-1:0] frame_ctrl_snr,
    input logic demap_ctrl_commit_done,

    // Tap store
    output logic          ctrl_adapt_tap_write,
    output logic    [5:0] ctrl_adapt_tap_addr,
    output kd_tap_t       ctrl_adapt_tap_wdata,
    output logic          ctrl_adapt_tap_load,
    input  kd_tap_t       adapt_ctrl_tap_rdata,
    input  logic          adapt_ctrl_reinit,
    input  logic          adapt_ctrl_sat,

    // DGD monitor
    input logic [DGD_W-1:0] dgd_ctrl_value
);

  // APB FRONT END
  // The front end holds no flop of its own, so synthesis times its logic together with the
  // block ports and does not cut the paths from PSEL, PENABLE and PWRITE at its boundary.
  kd_reg_kind_e                         apb_kind;
  kd_reg_kind_e                         apb_kind_q;
  logic                                 apb_decode_valid_q;  // PSEL in the clock before, out of reset
  logic                                 apb_write_due;
  kd_cmd_t                              apb_cmd_due;
  kd_cmd_t                              regs_cmd;
  logic                                 apb_regs_write;
  logic [                         15:0] apb_regs_addr;
  logic [                         31:0] apb_regs_wdata;
  logic                                 apb_regs_read_load;
  logic [                         31:0] regs_apb_rdata;
  logic                                 apb_capture_read;
  logic [$clog2(2*CAPTURE_SYMBOLS)-1:0] apb_capture_index;
  logic [                         31:0] capture_apb_rdata;
  logic                                 capture_apb_rdata_valid;
  logic                                 staging_locked;
  logic                                 commit_pending;
  logic                                 commit_done;
  logic                                 commit_apb_tap_write_blocked;
  logic                                 capture_busy;
  logic                                 capture_done;
  logic                                 capture_armed;
  logic                                 capture_finished;

  kd_ctrl_apb u_apb (
      .psel                        (psel),
      .penable                     (penable),
      .pwrite                      (pwrite),
      .paddr                       (paddr),
      .pwdata                      (pwdata),
      .pstrb                       (pstrb),
      .pready                      (pready),
      .prdata                      (prdata),
      .pslverr                     (pslverr),
      .apb_kind                    (apb_kind),
      .apb_kind_q                  (apb_kind_q),
      .apb_decode_valid_q          (apb_decode_valid_q),
      .apb_write_due               (apb_write_due),
      .apb_cmd_due                 (apb_cmd_due),
      .commit_apb_staging_locked   (staging_locked),
      .capture_apb_busy            (capture_busy),
      .commit_apb_tap_write_blocked(commit_apb_tap_write_blocked),
      .apb_regs_addr               (apb_regs_addr),
      .apb_regs_wdata              (apb_regs_wdata),
      .apb_regs_read_load          (apb_regs_read_load),
      .regs_apb_rdata              (regs_apb_rdata),
      .ctrl_adapt_tap_write        (ctrl_adapt_tap_write),
      .ctrl_adapt_tap_addr         (ctrl_adapt_tap_addr),
      .ctrl_adapt_tap_wdata        (ctrl_adapt_tap_wdata),
      .adapt_ctrl_tap_rdata        (adapt_ctrl_tap_rdata),
      .apb_capture_read            (apb_capture_read),
      .apb_capture_index           (apb_capture_index),
      .capture_apb_rdata           (capture_apb_rdata),
      .capture_apb_rdata_valid     (capture_apb_rdata_valid)
  );

  // APB4 keeps PADDR stable from the setup phase to the end of the access, so the decode is
  // taken in every clock with PSEL and used in the clock after. A setup phase that fell in reset
  // left nothing here, and the front end then spends one wait state decoding the access phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_kind_q         <= KIND_NONE;
      apb_decode_valid_q <= 1'b0;
      apb_regs_write     <= 1'b0;
      regs_cmd           <= '0;
    end else begin
      if (psel) begin
        apb_kind_q <= apb_kind;
      end
      apb_decode_valid_q <= psel;
      apb_regs_write     <= apb_write_due;
      regs_cmd           <= apb_cmd_due;
    end
  end

  // REGISTER FILE
  kd_cfg_t                                      regs_staging;
  kd_irq_t                                      irq_set;
  // Left to the bound checker and to waveforms
  // verilator lint_off UNUSEDSIGNAL
  kd_irq_t                                      irq_status;
  kd_irq_t                                      irq_mask;
  // verilator lint_on UNUSEDSIGNAL
  logic                                         seq_acquired;
  logic    [NUM_ACQ_STATES-1:0][ACQ_TIME_W-1:0] acq_state_times;
  logic    [         CNT_W-1:0]                 acq_total;
  logic    [  NUM_COUNTERS-1:0][     CNT_W-1:0] counters;
  logic                                         seq_reacquire;
  logic                                         los_q;

  kd_ctrl_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_regs_write         (apb_regs_write),
      .apb_regs_addr          (apb_regs_addr),
      .apb_regs_wdata         (apb_regs_wdata),
      .apb_regs_read_load     (apb_regs_read_load),
      .apb_regs_read_addr     (apb_regs_addr),
      .regs_apb_rdata         (regs_apb_rdata),
      .regs_staging           (regs_staging),
      .commit_pending         (commit_pending),
      .staging_locked         (staging_locked),
      .ingest_ctrl_los        (ingest_ctrl_los),
      .lock_ctrl_locked       (lock_ctrl_locked),
      .timing_ctrl_locked     (timing_ctrl_locked),
      .capture_busy           (capture_busy),
      .capture_done           (capture_done),
      .capture_armed          (capture_armed),
      .cdcomp_ctrl_scan_busy  (cdcomp_ctrl_scan_busy),
      .seq_state              (ctrl_all_seq.state),
      .seq_scan_forced        (ctrl_all_seq.scan_forced),
      .seq_acquired           (seq_acquired),
      .cdcomp_ctrl_cd_in_use  (cdcomp_ctrl_cd_in_use),
      .cdcomp_ctrl_scan_result(cdcomp_ctrl_scan_result),
      .foe_ctrl_inc           (foe_ctrl_inc),
      .frame_ctrl_snr         (frame_ctrl_snr),
      .dgd_ctrl_value         (dgd_ctrl_value),
      .timing_ctrl_clkctl     (timing_ctrl_clkctl),
      .sf_pos_valid           (mimo_ctrl_sb.pos_valid),
      .sf_pos                 (mimo_ctrl_sb.pos),
      .counters               (counters),
      .acq_state_times        (acq_state_times),
      .acq_total              (acq_total),
      .irq_set                (irq_set),
      .irq_status             (irq_status),
      .irq_mask               (irq_mask),
      .irq                    (irq)
  );

  // INTERRUPT EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_q <= 1'b0;
    end else begin
      los_q <= ingest_ctrl_los;
    end
  end

  always_comb begin
    irq_set.los = ingest_ctrl_los && !los_q;
    irq_set.lock_lost = frame_ctrl_lock_lost;
    irq_set.lock_gained = lock_ctrl_gained;
    irq_set.reacq = seq_reacquire;
    irq_set.capture_done = capture_finished;
    irq_set.slip = cpr_ctrl_slips != '0;
    irq_set.sat          = ingest_ctrl_sat || cdcomp_ctrl_sat || timing_ctrl_sat
                        || mimo_ctrl_sat || adapt_ctrl_sat || foe_ctrl_sat || cpr_ctrl_sat;
    irq_set.commit_done = commit_done;
  end

  assign ctrl_adapt_tap_load = regs_cmd.tap_load;
  assign ctrl_lock_acquired  = seq_acquired;

  // COMMIT
  kd_ctrl_commit u_commit (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_commit                 (regs_cmd.commit),
      .regs_staging                (regs_staging),
      .mimo_ctrl_pos_valid         (mimo_ctrl_sb.pos_valid),
      .mimo_ctrl_pos               (mimo_ctrl_sb.pos),
      .demap_ctrl_commit_done      (demap_ctrl_commit_done),
      .ctrl_all_cfg                (ctrl_all_cfg),
      .ctrl_ingest_commit          (ctrl_ingest_commit),
      .commit_pending              (commit_pending),
      .staging_locked              (staging_locked),
      .commit_done                 (commit_done),
      .commit_apb_tap_write_blocked(commit_apb_tap_write_blocked)
  );

  // COUNTERS
  kd_ctrl_counters u_counters (
      .clk                 (clk),
      .rst_n               (rst_n),
      .counter_clear       (regs_cmd.counter_clear),
      .cpr_ctrl_slips      (cpr_ctrl_slips),
      .adapt_ctrl_reinit   (adapt_ctrl_reinit),
      .seq_reacquire       (seq_reacquire),
      .ingest_ctrl_clips   (ingest_ctrl_clips),
      .frame_ctrl_lock_lost(frame_ctrl_lock_lost),
      .ingest_ctrl_sat     (ingest_ctrl_sat),
      .cdcomp_ctrl_sat     (cdcomp_ctrl_sat),
      .timing_ctrl_sat     (timing_ctrl_sat),
      .mimo_ctrl_sat       (mimo_ctrl_sat),
      .adapt_ctrl_sat      (adapt_ctrl_sat),
      .foe_ctrl_sat        (foe_ctrl_sat),
      .cpr_ctrl_sat        (cpr_ctrl_sat),
      .counters            (counters)
  );

  // CAPTURE
  kd_ctrl_capture u_capture (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_capture_start     (regs_cmd.capture_start),
      .regs_capture_rearm     (regs_cmd.capture_rearm),
      .frame_ctrl_lock_lost   (frame_ctrl_lock_lost),
      .pending_capture_at_cpr (ctrl_all_cfg.capture_at_cpr),
      .mimo_ctrl_data         (mimo_ctrl_data),
      .mimo_ctrl_commit       (mimo_ctrl_sb.commit),
      .cpr_ctrl_data          (cpr_ctrl_data),
      .apb_capture_read       (apb_capture_read),
      .apb_capture_index      (apb_capture_index),
      .capture_apb_rdata      (capture_apb_rdata),
      .capture_apb_rdata_valid(capture_apb_rdata_valid),
      .capture_busy           (capture_busy),
      .capture_done           (capture_done),
      .capture_armed          (capture_armed),
      .capture_finished       (capture_finished)
  );

  // SEQUENCER
  logic converge_seq_done;

  kd_ctrl_converge u_converge (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_mode_16qam   (ctrl_all_cfg.mode_16qam),
      .seq_state        (ctrl_all_seq.state),
      .mimo_ctrl_data   (mimo_ctrl_data),
      .mimo_ctrl_clean  (mimo_ctrl_sb.valid && mimo_ctrl_sb.clean),
      .adapt_ctrl_reinit(adapt_ctrl_reinit),
      .converge_seq_done(converge_seq_done)
  );

  kd_ctrl_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_seq_enable        (ctrl_all_cfg.seq_enable),
      .cfg_cd_scan_enable    (ctrl_all_cfg.cd_scan_enable),
      .cfg_mode_16qam        (ctrl_all_cfg.mode_16qam),
      .regs_reacquire        (regs_cmd.reacquire),
      .regs_counter_clear    (regs_cmd.counter_clear),
      .ingest_ctrl_los       (ingest_ctrl_los),
      .cdcomp_ctrl_scan_done (cdcomp_ctrl_scan_done),
      .timing_ctrl_locked    (timing_ctrl_locked),
      .frame_ctrl_detected   (frame_ctrl_detected),
      .converge_seq_done     (converge_seq_done),
      .frame_foe_coarse_valid(frame_foe_coarse_valid),
      .frame_ctrl_locked     (frame_ctrl_locked),
      .adapt_ctrl_reinit     (adapt_ctrl_reinit),
      .ctrl_all_seq          (ctrl_all_seq),
      .seq_reacquire         (seq_reacquire),
      .seq_acquired          (seq_acquired),
      .acq_state_times       (acq_state_times),
      .acq_total             (acq_total)
  );

endmodule
