// LOCK TESTS
// Acquisitions from reset on links where the words right after the rise of locked have been seen
// wrong without a reinitialization. Each run is one noise draw (+draw, the seed of the channel
// and of its SOP), and the lock burst check gives the verdict on the words after the rise.

localparam real LOCK_TRACKING_ESN0 = 14.098;  // static 1.0e-2 point of the same-algorithm receiver
localparam real LOCK_DGD_ESN0 = 20.0;
localparam int LOCK_SETTLE_CLOCKS = 2 * SF_WORDS;  // slips counted after the acquisition
localparam int LOCK_POLL_CLOCKS = (P >= 128 ? 2 : 4) * ACQ_TARGET_CLOCKS + 8 * SF_WORDS;

// Counters after the acquisition, and DD with lock within the poll's bound
task automatic lock_report(input string name, input bit done, input longint slips_acquired);
  longint reacqs;
  longint reinits;
  longint slips;
  read_counter(ADDR_REACQS, reacqs);
  read_counter(ADDR_REINITS, reinits);
  read_counter(ADDR_SLIPS, slips);
  $display("RESULT %s draw=%0d esn0=%0.3f acq_clocks=%0d reacqs=%0d reinits=%0d slips_acquired=%0d slips_after=%0d",
           name, seed, esn0_db, done ? acq_done - acq_start : -1, reacqs, reinits, slips_acquired,
           slips - slips_acquired);
  if (!done) tb_error("no DD with lock from the sequencer");
endtask

// Acquisition from reset at the static accuracy point under 500 krad/s SOP rotation about the
// (1,1,1) axis of the channel after a random SOP, and 500 kHz combined linewidth. The LLR scale
// is MODE.LLR_SCALE_AUTO, or with +llr_written the register scale for 4 steps per nat of the
// channel noise. +esn0= moves the Es/N0.
task automatic test_lock_tracking();
  bit done;
  bit written;
  longint slips;
  logic [31:0] mode;
  mode_16qam = 1'b1;
  void'($value$plusargs("draw=%d", seed));
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = LOCK_TRACKING_ESN0;
  written = $test$plusargs("llr_written");
  kd_model_set("linewidth_hz", 500.0e3);
  kd_model_set("sop_rate_rad_s", 5.0e5);
  kd_model_set("sop_axis", 0.0);
  acq_random_sop(seed + 200);
  llr_scale_word = llr_scale_16qam(esn0_db);
  $display("lock under tracking, draw %0d: 16QAM, %0.3f dB, 500 kHz, 500 krad/s, LLR %s",
           seed, esn0_db, written ? $sformatf("scale 0x%04h", llr_scale_word) : "scale auto");
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'h0);
  reg_write(ADDR_LLR, llr_scale_word);
  mode = acq_mode(1'b1, 1'b0, 1'b1, 1'b1);
  if (!written) mode |= MODE_LLR_AUTO;
  seq_launch(mode, acq_adapt(1'b0, ADAPT_CMA));
  seq_poll(LOCK_POLL_CLOCKS, done);
  show_seq_log();
  read_counter(ADDR_SLIPS, slips);
  if (done) repeat (LOCK_SETTLE_CLOCKS) @(posedge clk);
  lock_report("lock_tracking", done, slips);
  test_checked = 1'b1;
endtask

// Acquisition from reset in 16QAM at 20 dB with 30 ps DGD and a random SOP, no CD and no
// offset, the scan off
task automatic test_lock_dgd();
  bit done;
  longint slips;
  mode_16qam = 1'b1;
  void'($value$plusargs("draw=%d", seed));
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = LOCK_DGD_ESN0;
  kd_model_set("dgd_ps", 30.0);
  acq_random_sop(seed + 500);
  $display("lock with DGD, draw %0d: 16QAM, %0.3f dB, 30 ps", seed, esn0_db);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'h0);
  reg_write(ADDR_LLR, llr_scale_word);
  seq_launch(acq_mode(1'b1, 1'b0, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
  seq_poll(LOCK_POLL_CLOCKS, done);
  show_seq_log();
  read_counter(ADDR_SLIPS, slips);
  if (done) repeat (LOCK_SETTLE_CLOCKS) @(posedge clk);
  lock_report("lock_dgd", done, slips);
  test_checked = 1'b1;
endtask

task automatic run_lock_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lock_tracking": test_lock_tracking();
    "lock_dgd": test_lock_dgd();
    default: found = 1'b0;
  endcase
endtask
