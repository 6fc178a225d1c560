// Assertions on the kd_cdcomp sideband, clean rule and coefficient banks.
module kd_cdcomp_checker
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Data ports are listed to keep the unit's port set, the data itself is checked by the testbench.
    input kd_smp_t     [    NPOL-1:0][S-1:0] ingest_cdcomp_data,
    input kd_sb_t                            ingest_cdcomp_sb,
    input kd_cfg_t                           ctrl_all_cfg,
    input kd_seq_t                           ctrl_all_seq,
    input logic        [METRIC_W-1:0]        timing_cdcomp_metric,
    input logic                              timing_cdcomp_metric_valid,
    input kd_smp_t     [    NPOL-1:0][S-1:0] cdcomp_timing_data,
    input kd_sb_t                            cdcomp_timing_sb,
    input kd_bin_t     [    NPOL-1:0][N-1:0] cdcomp_timing_bins,
    // verilator lint_on UNUSEDSIGNAL
    input kd_sb_t                            cdcomp_timing_bins_sb,
    input logic signed [    CD_W-1:0]        cdcomp_ctrl_cd_in_use,
    input logic signed [    CD_W-1:0]        cdcomp_ctrl_scan_result,
    input logic                              cdcomp_ctrl_scan_busy,
    input logic                              cdcomp_ctrl_scan_done,
    input logic                              cdcomp_ctrl_sat,
    // Internal bank controls, connected by name through the bind
    input logic                              cdcomp_coef_start,
    input logic                              cdcomp_coef_flip,
    input logic                              cdcomp_coef_read_bank,
    input logic                              cdcomp_coef_write,
    input logic                              cdcomp_coef_write_bank
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HISTORY
  // Input sideband with the clean rule applied, and the clocks since reset, so the depth checks
  // only start once every stage has been loaded after reset.
  kd_sb_t entry_sb;
  logic   clean_last;
  int     settled;

  always_comb begin
    entry_sb       = ingest_cdcomp_sb;
    entry_sb.clean = ingest_cdcomp_sb.clean & clean_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_last <= 1'b0;
      settled    <= 0;
    end else begin
      clean_last <= ingest_cdcomp_sb.clean;
      if (settled <= CDCOMP_DEPTH) begin
        settled <= settled + 1;
      end
    end
  end

  // SIDEBAND DEPTH AND CLEAN RULE
  // verilator lint_off TICKCOUNT
  // The long $past matches the unit depth, which is the point of the check.
  a_data_sideband :
  assert property (settled >= CDCOMP_DEPTH |-> cdcomp_timing_sb == $past(entry_sb, CDCOMP_DEPTH))
  else
    $error("kd_cdcomp: output sideband is not the input sideband %0d clocks earlier", CDCOMP_DEPTH);

  a_bins_sideband :
  assert property (settled >= BINS_DEPTH |-> cdcomp_timing_bins_sb == $past(entry_sb, BINS_DEPTH))
  else $error("kd_cdcomp: bins sideband is not the input sideband %0d clocks earlier", BINS_DEPTH);

  // verilator lint_on TICKCOUNT

  a_idle_after_reset :
  assert property (settled < CDCOMP_DEPTH |-> !cdcomp_timing_sb.valid && !cdcomp_timing_sb.clean)
  else $error("kd_cdcomp: output word valid before the pipeline refilled after reset");

  // KNOWN CONTROL OUTPUTS
  a_known :
  assert property (!$isunknown(
      {
        cdcomp_timing_sb,
        cdcomp_timing_bins_sb,
        cdcomp_ctrl_cd_in_use,
        cdcomp_ctrl_scan_result,
        cdcomp_ctrl_scan_busy,
        cdcomp_ctrl_scan_done,
        cdcomp_ctrl_sat
      }
  ))
  else $error("kd_cdcomp: unknown sideband or control output");

  // COEFFICIENT BANKS
  // A fill starts one clock after its decision and flips eleven clocks after that, unless a
  // later decision cancelled it. The generator never writes the bank that the multiply reads.
  logic [COEF_READ_STAGE-1:1] start_hist;
  logic [COEF_READ_STAGE-1:1] scan_start_hist;
  logic                       flip_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_hist      <= '0;
      scan_start_hist <= '0;
    end else begin
      start_hist      <= {start_hist[COEF_READ_STAGE-2:1], cdcomp_coef_start};
      scan_start_hist <= {scan_start_hist[COEF_READ_STAGE-2:1], ctrl_all_seq.scan_start};
    end
  end

  assign flip_expected = start_hist[COEF_READ_STAGE-1] && !(|start_hist[COEF_READ_STAGE-2:1])
      && !cdcomp_coef_start;

  a_flip_after_decision :
  assert property (cdcomp_coef_flip == flip_expected)
  else $error("kd_cdcomp: bank flip is not 12 clocks after the last decision");

  // verilator lint_off TICKCOUNT
  a_flip_on_marker :
  assert property ($past(
      ingest_cdcomp_sb.commit && !cdcomp_ctrl_scan_busy && !ctrl_all_seq.scan_start,
      COEF_READ_STAGE
  ) && !(|scan_start_hist) && settled >= COEF_READ_STAGE |-> cdcomp_coef_flip)
  else $error("kd_cdcomp: bank flip is not on the marker block");
  // verilator lint_on TICKCOUNT

  a_flip_between_blocks :
  assert property ($past(
      rst_n
  ) |-> (cdcomp_coef_read_bank != $past(
      cdcomp_coef_read_bank
  )) == cdcomp_coef_flip)
  else $error("kd_cdcomp: read bank did not change exactly on a flip");

  a_write_inactive :
  assert property (cdcomp_coef_write |-> cdcomp_coef_write_bank != cdcomp_coef_read_bank)
  else $error("kd_cdcomp: generator writes the bank in use");

  a_cd_on_decision :
  assert property ($past(
      rst_n
  ) && cdcomp_ctrl_cd_in_use != $past(
      cdcomp_ctrl_cd_in_use
  ) |-> cdcomp_coef_start)
  else $error("kd_cdcomp: CD in use changed without a decision");

  // SCAN HANDSHAKE
  a_done_pulse :
  assert property (cdcomp_ctrl_scan_done |-> cdcomp_ctrl_scan_busy ##1 !cdcomp_ctrl_scan_busy
                   && !cdcomp_ctrl_scan_done)
  else $error("kd_cdcomp: scan done is not a pulse in the last busy cycle");

  a_busy_ends_with_done :
  assert property (cdcomp_ctrl_scan_busy ##1 !cdcomp_ctrl_scan_busy |-> $past(
      cdcomp_ctrl_scan_done
  ))
  else $error("kd_cdcomp: scan busy fell without done");

  a_result_while_busy :
  assert property ($past(
      rst_n
  ) && cdcomp_ctrl_scan_result != $past(
      cdcomp_ctrl_scan_result
  ) |-> $past(
      cdcomp_ctrl_scan_busy
  ))
  else $error("kd_cdcomp: scan result changed outside a scan");

  // INPUT RULE
  // A new set takes COEF_READ_STAGE clocks to reach the multiply, and the commit protocol keeps
  // markers further apart than that.
  a_marker_spacing :
  assert property (ingest_cdcomp_sb.commit |=> !ingest_cdcomp_sb.commit [* CDCOMP_DEPTH - 1])
  else $error("kd_cdcomp: two commit markers closer than %0d clocks", CDCOMP_DEPTH);

endmodule

bind kd_cdcomp kd_cdcomp_checker u_kd_cdcomp_checker (.*);
