module kd_ctrl_checker
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [3:0] pstrb,
    input logic pready,
    input logic [31:0] prdata,
    input logic pslverr,
    input logic irq,

    input kd_cfg_t ctrl_all_cfg,
    input kd_seq_t ctrl_all_seq,
    input logic ctrl_ingest_commit,
    input logic demap_ctrl_commit_done,
    input logic ctrl_adapt_tap_write,

    // Internal state
    input logic                                  commit_pending,
    input logic                                  staging_locked,
    input kd_cfg_t                               regs_staging,
    input logic                                  capture_busy,
    input kd_cmd_t                               regs_cmd,
    input logic                                  apb_regs_write,
    input kd_irq_t                               irq_status,
    input kd_irq_t                               irq_mask,
    input logic    [NUM_COUNTERS-1:0][CNT_W-1:0] counters
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic access;
  logic in_flight_q;
  kd_cfg_t commanded_q;
  logic staging_addr;
  logic capture_addr;
  logic window_read;

  assign access       = psel && penable;
  assign staging_addr = paddr >= ADDR_MODE && paddr <= ADDR_LLR + 16'd3;
  assign capture_addr = paddr >= ADDR_CAPTURE_BASE;
  assign window_read  = !pwrite && (capture_addr || paddr[15:8] == ADDR_TAP_BASE[15:8]);

  // MARKER IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (ctrl_ingest_commit) begin
      in_flight_q <= 1'b1;
    end else if (demap_ctrl_commit_done) begin
      in_flight_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_cmd.commit) begin
      commanded_q <= regs_staging;
    end
  end

  // APB PROTOCOL
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_no_ready_in_reset : assert (!pready);
    end
  end

  apb_ready_only_in_access :
  assert property (pready |-> access);

  apb_error_only_with_ready :
  assert property (pslverr |-> access && pready);

  apb_rdata_only_on_read :
  assert property (prdata != '0 |-> access && pready && !pwrite && !pslverr);

  apb_rdata_known :
  assert property (access && pready && !pwrite |-> !$isunknown(prdata));

  apb_register_zero_wait :
  assert property (access && $past(psel && rst_n) && !window_read |-> pready);

  // A setup phase in reset is not taken, so its access phase waits one clock.
  apb_wait_after_reset :
  assert property (access && !$past(psel && rst_n) |-> !pready);

  apb_window_one_wait :
  assert property (access && !pready |=> pready);

  apb_partial_write_error :
  assert property (access && pwrite && pstrb != 4'hF |-> pslverr);

  apb_staging_locked_error :
  assert property (access && pwrite && staging_addr && staging_locked |-> pslverr);

  apb_capture_busy_error :
  assert property (access && !pwrite && capture_addr && capture_busy |-> pslverr);

  apb_tap_write_no_error :
  assert property (ctrl_adapt_tap_write |-> pready && !pslverr);

  // Writes and commands are registered in the clock before, so they must land on a completed
  // write transfer.
  apb_regs_write_on_completed_write :
  assert property (apb_regs_write |-> access && pready && pwrite);

  apb_command_on_completed_write :
  assert property (regs_cmd != '0 |-> access && pready && pwrite && !pslverr);

  // COMMIT ATOMICITY
  commit_cfg_changes_at_launch :
  assert property (!$stable(ctrl_all_cfg) |-> ctrl_ingest_commit);

  commit_cfg_frozen_in_flight :
  assert property (in_flight_q |-> $stable(ctrl_all_cfg));

  commit_launch_copies_command :
  assert property (ctrl_ingest_commit |-> ctrl_all_cfg == commanded_q);

  commit_staging_frozen_while_locked :
  assert property (staging_locked |=> $stable(regs_staging));

  commit_single_launch :
  assert property (ctrl_ingest_commit |-> !in_flight_q);

  commit_marker_one_clock :
  assert property (ctrl_ingest_commit |=> !ctrl_ingest_commit);

  commit_launch_while_pending :
  assert property (ctrl_ingest_commit |-> commit_pending);

  commit_pending_in_flight :
  assert property (in_flight_q |-> commit_pending);

  commit_lock_while_pending :
  assert property (staging_locked |-> commit_pending);

  commit_done_in_flight :
  assert property (demap_ctrl_commit_done |-> in_flight_q);

  // COUNTERS
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    counter_saturates :
    assert property (counters[index] == '1 && !regs_cmd.counter_clear |=> counters[index] == '1);

    counter_monotonic :
    assert property (!regs_cmd.counter_clear |=> counters[index] >= $past(counters[index]));

    counter_clear_wins :
    assert property (regs_cmd.counter_clear |=> counters[index] == '0);
  end

  // INTERRUPT
  irq_is_masked_status :
  assert property (irq == |(irq_status & irq_mask));

  // SEQUENCER PULSES
  seq_reacquire_one_clock :
  assert property (ctrl_all_seq.reacquire |=> !ctrl_all_seq.reacquire);

  // STAGING COVER
  c_staging_write_refused :
  cover property (access && pwrite && staging_addr && staging_locked && pslverr);
  c_staging_write_in_flight :
  cover property (access && pwrite && staging_addr && commit_pending && !staging_locked && !pslverr);
  c_commit_while_pending :
  cover property (regs_cmd.commit && commit_pending);

endmodule

bind kd_ctrl kd_ctrl_checker u_kd_ctrl_checker (.*);
