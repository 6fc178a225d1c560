module tb_kd_ctrl_seq;
  import kd_pkg::*;

  localparam int CYCLES = 200000;
  localparam int SEED = 1;

  logic    clk;
  logic    rst_n;
  logic    seq_enable;
  logic    scan_enable;
  logic    mode_16qam;
  logic    reacquire;
  logic    los;
  logic    scan_done;
  logic    timing_locked;
  logic    detected;
  logic    converged;
  logic    coarse_valid;
  logic    frame_locked;
  logic    reinit;
  kd_seq_t seq;
  logic    acquired;

  int unsigned completions = 0;
  int unsigned reacquisitions = 0;
  int unsigned forced_retries = 0;
  int unsigned los_waits = 0;
  int unsigned foe_retries = 0;
  int unsigned reconverges = 0;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  kd_ctrl_seq #(
      .CD_SCAN_BOUND(40),
      .TIMING_BOUND (30),
      .CMA_BOUND    (50),
      .FOE_BOUND    (20),
      .FOE_RETRY    (30),
      .FRAME_BOUND  (20),
      .REINIT_BOUND (40),
      .DD_BOUND     (32),
      .PICK_END     (4),
      .LOAD_AT      (8),
      .RUN_FROM     (12)
  ) u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_seq_enable        (seq_enable),
      .cfg_cd_scan_enable    (scan_enable),
      .cfg_mode_16qam        (mode_16qam),
      .regs_reacquire        (reacquire),
      .regs_counter_clear    (1'b0),
      .ingest_ctrl_los       (los),
      .cdcomp_ctrl_scan_done (scan_done),
      .timing_ctrl_locked    (timing_locked),
      .frame_ctrl_detected   (detected),
      .converge_seq_done     (converged),
      .frame_foe_coarse_valid(coarse_valid),
      .frame_ctrl_locked     (frame_locked),
      .adapt_ctrl_reinit     (reinit),
      .ctrl_all_seq          (seq),
      .seq_reacquire         (),
      .seq_acquired          (acquired),
      .acq_state_times       (),
      .acq_total             ()
  );

  // STIMULUS
  // Unit reports are random levels and pulses with slow and fast phases, so that attempts both
  // complete and time out. Commands never come in adjacent clocks, as on the APB port.
  int phase_clocks;
  int lock_odds;

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    {seq_enable, scan_enable, mode_16qam, reacquire, los} = '0;
    {scan_done, timing_locked, detected, converged, coarse_valid, frame_locked, reinit} = '0;
    phase_clocks = 0;
    lock_odds = 2;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (phase_clocks == 0) begin
        phase_clocks = 200 + $urandom_range(800);
        lock_odds = $urandom_range(1, 60);
        seq_enable  <= $urandom_range(19) != 0;
        scan_enable <= 1'($urandom_range(1));
        mode_16qam  <= 1'($urandom_range(1));
      end
      phase_clocks--;
      reacquire <= !reacquire && $urandom_range(3000) == 0;
      los <= los ? $urandom_range(40) != 0 : $urandom_range(4000) == 0;
      scan_done <= $urandom_range(lock_odds) == 0;
      timing_locked <= timing_locked ? $urandom_range(400) != 0 : $urandom_range(lock_odds) == 0;
      detected <= detected ? $urandom_range(400) != 0 : $urandom_range(lock_odds) == 0;
      converged <= seq.state == SEQ_CMA && (converged || $urandom_range(2 * lock_odds) == 0);
      coarse_valid <= $urandom_range(lock_odds) == 0;
      frame_locked <= frame_locked ? $urandom_range(400) != 0 : $urandom_range(lock_odds) == 0;
      reinit <= $urandom_range(300) == 0;
      if (cycle == CYCLES / 2) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    $display("completions %0d, reacquisitions %0d, forced retries %0d, LOS waits %0d, FOE retries %0d, returns to CMA %0d",
             completions, reacquisitions, forced_retries, los_waits, foe_retries, reconverges);
    if (completions == 0 || reacquisitions == 0 || forced_retries == 0 || los_waits == 0
        || foe_retries == 0 || reconverges == 0) begin
      $display("TEST FAILED: the stimulus missed a sequencer path");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // PATH COUNTS
  kd_seq_state_e state_q;
  logic acquired_q;

  always @(posedge clk) begin
    state_q <= seq.state;
    acquired_q <= acquired;
    if (acquired && !acquired_q) completions <= completions + 1;
    if (seq.reacquire) reacquisitions <= reacquisitions + 1;
    if (seq.scan_forced && seq.scan_start && !scan_enable) forced_retries <= forced_retries + 1;
    if (seq.state == SEQ_LOS_WAIT && state_q != SEQ_LOS_WAIT) los_waits <= los_waits + 1;
    if (u_seq.retry) foe_retries <= foe_retries + 1;
    if (u_seq.reconverge) reconverges <= reconverges + 1;
  end

endmodule
