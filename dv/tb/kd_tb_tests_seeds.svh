// SEED AND CORNER TESTS
// Worst superframe phase of acquisition, timing at low SNR and the DGD monitor on adapted taps.

// CASE SEEDS
// Suite seed 1 keeps the seeds of the case table, and any other suite seed moves all of them.
// +draw=N gives the case the seed N, which is the seed of suite seed s for case c when N is
// c + 1 + 100 (s - 1).
function automatic acq_case_t acq_case(input int index);
  acq_case_t setting;
  int suite_seed;
  int draw;
  setting = acq_cases[index];
  if ($value$plusargs("draw=%d", draw)) setting.seed = draw;
  else if ($value$plusargs("seed=%d", suite_seed)) setting.seed += 100 * (suite_seed - 1);
  return setting;
endfunction

// WORST SUPERFRAME PHASE
// The longest acquisition has its training pass just before detection opens in CMA, so that
// the next training comes a whole superframe later. A probe acquires from reset at one phase
// and stops when the sequencer leaves CMA. The exit clock, counted from the launch, is the sum
// of the CD_SCAN, TIMING and CMA state times.
task automatic acq_phase_probe(input acq_case_t setting, output longint cma_exit,
                               output bit clean);
  int state;
  longint start;
  longint scan;
  longint timing;
  longint cma;
  longint reacqs;

  acq_setup(setting);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'h0);
  reg_write(ADDR_LLR, llr_scale_word);
  seq_launch(acq_mode(1'b1, 1'b1, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
  start = cycle;
  do read_seq_state(state);
  while ((state == int'(SEQ_CD_SCAN) || state == int'(SEQ_TIMING) || state == int'(SEQ_CMA)) &&
         cycle - start < ACQ_TARGET_CLOCKS);

  read_counter(ADDR_ACQ_CD_SCAN, scan);
  read_counter(ADDR_ACQ_TIMING, timing);
  read_counter(ADDR_ACQ_CMA, cma);
  read_counter(ADDR_REACQS, reacqs);
  cma_exit = scan + timing + cma;
  clean = reacqs == 0 && state == int'(SEQ_FOE);
  $display("RESULT worst_phase_probe sf_phase=%0d cd_scan=%0d timing=%0d cma=%0d cma_exit=%0d state=%s reacqs=%0d",
           setting.sf_phase, scan, timing, cma, cma_exit, acq_state_names[state], reacqs);
endtask

// Bisection over the phase offset from the case's own phase, in whole words. A larger offset
// brings the training earlier by as many clocks as it has words, so the CMA exit moves earlier by
// as much while the same training is detected, and jumps a superframe later once it is missed.
// Offset 0 is the first kind and a whole superframe is the second, and the search ends on the
// first missed offset. Phases within one word end their training in the same clock or the next,
// so the search steps by P symbols and finds the worst phase to within one clock.
task automatic acq_find_worst_phase(inout acq_case_t setting);
  int first_phase;
  int low;
  int high;
  longint reference;
  longint low_exit;
  longint high_exit;
  bit clean;

  first_phase = setting.sf_phase;
  acq_phase_probe(setting, reference, clean);
  if (!clean) begin
    tb_error("the first phase probe did not leave CMA for FOE without a reacquisition");
    return;
  end
  low = 0;
  high = SF_WORDS;
  low_exit = reference;
  high_exit = reference;

  while (high - low > 1) begin
    int middle;
    longint cma_exit;
    real same_training;
    middle = (low + high) / 2;
    setting.sf_phase = (first_phase + middle * P) % SF_SYMBOLS;
    acq_phase_probe(setting, cma_exit, clean);
    same_training = real'(reference) - real'(middle);
    if (!clean || real'(cma_exit) > same_training + real'(SF_WORDS) / 2.0) begin
      high = middle;
      high_exit = cma_exit;
    end else begin
      low = middle;
      low_exit = cma_exit;
    end
  end

  setting.sf_phase = (first_phase + high * P) % SF_SYMBOLS;
  $display("RESULT worst_phase sf_phase=%0d cma_exit=%0d, one word later %0d (sf_phase %0d), first phase %0d exit %0d",
           setting.sf_phase, high_exit, low_exit, (first_phase + low * P) % SF_SYMBOLS, first_phase,
           reference);
  if (high == SF_WORDS) tb_error("no phase found at which the training is missed");
  else if (high_exit - low_exit < SF_WORDS / 2)
    tb_error($sformatf("CMA exit %0d at the worst phase against %0d one symbol later", high_exit,
                       low_exit));
endtask

// TIMING AT LOW SNR
// QPSK at the Es/N0 of a 1.0e-2 BER, or 16QAM at the accuracy Es/N0 with +qam, on static taps
// over 2^20 symbols per polarization. STATUS.TIMING_LOCKED and the sampling phase are polled
// every TIMING_POLL_CLOCKS, and the phase is held to the half symbol of expect_clean_link.
localparam int TIMING_POLL_CLOCKS = 64;

bit timing_watch;
longint timing_polls;
longint timing_unlocked;
longint timing_first_unlock;
real timing_drift_low;
real timing_drift_high;

task automatic watch_timing();
  logic [31:0] status;
  real time_start;
  longint clock_start;
  timing_polls = 0;
  timing_unlocked = 0;
  timing_first_unlock = -1;
  timing_drift_low = 0.0;
  timing_drift_high = 0.0;
  while (!aligned && timing_watch) @(posedge clk);
  time_start  = kd_model_get("t");
  clock_start = cycle;

  while (timing_watch) begin
    real drift;
    repeat (TIMING_POLL_CLOCKS) @(posedge clk);
    if (!timing_watch) break;
    reg_read(ADDR_STATUS, status);
    drift = kd_model_get("t") - time_start - real'((cycle - clock_start) * P);
    timing_polls++;
    if (drift < timing_drift_low) timing_drift_low = drift;
    if (drift > timing_drift_high) timing_drift_high = drift;
    if (!status[STATUS_TIMING_LOCKED]) begin
      timing_unlocked++;
      if (timing_first_unlock < 0) timing_first_unlock = cycle;
    end
    if (trace || !status[STATUS_TIMING_LOCKED])
      $display("[%0t] clock %0d: TIMING_LOCKED %0b, sampling drift %0.3f symbols, locked %0b",
               $time, cycle, status[STATUS_TIMING_LOCKED], drift, out_locked);
  end
endtask

task automatic test_timing_low_snr();
  bit locked;
  longint symbols;
  real theory;
  real limit;
  real ber;

  mode_16qam = $test$plusargs("qam");
  if (mode_16qam) begin
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = accuracy_esn0();
    tap_design = 1;
    llr_scale_word = llr_scale_16qam(esn0_db);
  end else if (!$value$plusargs("esn0=%f", esn0_db)) begin
    esn0_db = kd_model_esn0_for_ber(0, 1.0e-2);
  end
  if (!$value$plusargs("symbols=%d", symbols)) symbols = 64'd1 << 20;
  theory = kd_model_theory_ber(int'(mode_16qam), esn0_db);
  limit = mode_16qam ? 1.1e-2 : 2.0 * theory;
  check_erasures = 1'b0;
  $display("%s at %0.3f dB, theory BER %0.3e, %0d symbols per polarization",
           mode_16qam ? "16QAM" : "QPSK", esn0_db, theory, symbols);

  carrier_bring_up(MODE_FOE_TRACK, locked);
  if (!locked) return;
  settle_after_lock();

  timing_watch = 1'b1;
  fork
    watch_timing();
    begin
      measure(symbols / P);
      timing_watch = 1'b0;
    end
  join

  ber = observed_ber();
  $display(
      "RESULT timing_low_snr %s esn0=%0.3f ber=%0.4e limit=%0.2e timing_unlocked_polls=%0d of %0d first_unlock=%0d lock_losses=%0d drift=%0.3f to %0.3f symbols",
      mode_16qam ? "16QAM" : "QPSK", esn0_db, ber, limit, timing_unlocked, timing_polls,
      timing_first_unlock, lock_losses, timing_drift_low, timing_drift_high);
  if (timing_polls == 0) tb_error("STATUS never polled");
  if (timing_unlocked != 0)
    tb_error($sformatf("TIMING_LOCKED low in %0d of %0d polls, first at clock %0d",
                       timing_unlocked, timing_polls, timing_first_unlock));
  if (lock_losses != 0) tb_error($sformatf("%0d losses of superframe lock", lock_losses));
  if (timing_drift_low <= -0.5 || timing_drift_high >= 0.5)
    tb_error($sformatf("sampling phase wandered from %0.3f to %0.3f symbols", timing_drift_low,
                       timing_drift_high));
  if (data_bits < symbols * 2 * (mode_16qam ? 4 : 2) * 9 / 10)
    tb_error($sformatf("only %0d data bits checked", data_bits));
  if (ber > limit) tb_error($sformatf("BER %0.4e above %0.2e", ber, limit));
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  test_checked = data_bits > 0;
endtask

// DGD MONITOR ON ADAPTED TAPS
// Blind CMA from the centre spike with a known DGD and a random SOP, then DD forced. Once the
// tap set has settled, each reading of DGD is one estimate on the taps in use, and every one
// must lie within the kd_dgd note's 0.025 T of the channel. The DGD is the 30 ps of the
// acquisition target at the full rate, the same 1.475 T at every P, so the outputs can
// converge whole symbols apart and leave the aligner to undo it.
localparam int DGD_RUN_CLOCKS = 818;
localparam real ADAPT_DGD_T = 30.0e-12 * 128.0 * 384.0e6;
localparam int DGD_READS = 4;
localparam int TAP_SETTLE_CLOCKS = 1024;
localparam int TAP_SETTLE_TRIES = 16;
localparam real TAP_SETTLED = 0.02;  // relative change of the set over TAP_SETTLE_CLOCKS

task automatic wait_taps_settled(input string when);
  acq_taps_t old_taps;
  acq_taps_t new_taps;
  real change;
  read_tap_set(old_taps);
  for (int index = 0; index < TAP_SETTLE_TRIES; index++) begin
    repeat (TAP_SETTLE_CLOCKS) @(posedge clk);
    read_tap_set(new_taps);
    change = tap_change(old_taps, new_taps);
    $display("[%0t] taps %s: change %0.4f over %0d clocks", $time, when, change,
             TAP_SETTLE_CLOCKS);
    if (change < TAP_SETTLED) begin
      show_taps(when, new_taps);
      return;
    end
    old_taps = new_taps;
  end
  tb_error($sformatf("taps %s still changing by %0.4f after %0d clocks", when, change,
                     TAP_SETTLE_TRIES * TAP_SETTLE_CLOCKS));
endtask

// The taps as read over APB and the aligner settings, in the format of the kd_dgd unit test
// cases (lines after the DGDCASE prefix). The 60 reads take about 180 clocks, so under
// adaptation the set is close to, not exactly, one that the engine copies.
task automatic dump_dgd_case(input int index, input real channel);
  acq_taps_t taps;
  read_tap_set(taps);
  $display("DGDCASE set %0d %0.5f %0d %0d", index, channel / dgd_one_symbol_ps(),
           int'(signed'(dut.frame_mimo_align[0])), int'(signed'(dut.frame_mimo_align[1])));
  for (int out_pol = 0; out_pol < NPOL; out_pol++)
    for (int in_pol = 0; in_pol < NPOL; in_pol++)
      for (int tap = 0; tap < NTAP; tap++) begin
        logic [31:0] word;
        word = taps[tap_index(out_pol, in_pol, tap)];
        $display("DGDCASE %0d %0d %0d %0d %0d", out_pol, in_pol, tap, int'(signed'(word[11:0])),
                 int'(signed'(word[27:16])));
      end
endtask

task automatic dgd_readings(input string when, input real channel);
  logic [31:0] data;
  real worst;
  worst = 0.0;
  $display("[%0t] aligner X %0d Y %0d %s", $time, int'(signed'(dut.frame_mimo_align[0])),
           int'(signed'(dut.frame_mimo_align[1])), when);
  for (int index = 0; index < DGD_READS; index++) begin
    real value;
    real error;
    repeat (DGD_RUN_CLOCKS) @(posedge clk);
    reg_read(ADDR_DGD, data);
    value = real'(data[15:0]) / 10.0;
    error = (value - channel) / dgd_one_symbol_ps();
    $display("[%0t] DGD %s: %0.1f ps against %0.2f ps, error %0.4f T", $time, when, value,
             channel, error);
    if (abs_real(error) > abs_real(worst)) worst = error;
  end
  $display("RESULT adapt_dgd %s dgd_error=%0.4f T tolerance=%0.3f T", when, worst,
           DGD_TOLERANCE_T);
  if (abs_real(worst) > DGD_TOLERANCE_T)
    tb_error($sformatf("DGD %0.4f T off the channel %s, allowed %0.3f T", worst, when,
                       DGD_TOLERANCE_T));
endtask

task automatic test_adapt_dgd();
  bit locked;
  real dgd;
  acq_taps_t taps;

  mode_16qam = 1'b1;
  if (!$value$plusargs("dgd_ps=%f", dgd)) dgd = ADAPT_DGD_T * dgd_one_symbol_ps();
  kd_model_set("dgd_ps", dgd);
  acq_random_sop(seed + 400);
  $display("DGD %0.2f ps (%0.3f T) in the channel", dgd, dgd / dgd_one_symbol_ps());
  configure_model();
  reset_dut(16);
  reg_write(ADDR_LLR, llr_scale_word);
  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b0, ADAPT_CMA));

  wait_lock(lock_wait, locked);
  if (!locked) begin
    tb_error($sformatf("no superframe lock %0d clocks into CMA", lock_wait));
    return;
  end
  read_tap_set(taps);
  if (is_reset_spike(taps)) tb_error("taps still at the reset spike under CMA");
  wait_taps_settled("under CMA");
  dump_dgd_case(0, dgd);
  dgd_readings("under CMA", dgd);

  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b1, ADAPT_DD));
  wait_taps_settled("under DD");
  dump_dgd_case(1, dgd);
  dgd_readings("under DD", dgd);

  measure(measure_beats);
  expect_clean_link(measure_beats * P);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// TIMING LOCK AFTER A STEP IN NOISE
// QPSK with the sequencer from the release of reset: a random SOP, MODE 0x00000EFA committed at
// clock 30, and 12 dB until ACQUIRED and the locked bit of the output are both set. The noise
// then steps to the Es/N0 of a 1.0e-2 BER for 2^18 symbols per polarization. STATUS is polled
// back to back, and neither TIMING_LOCKED nor the locked bit may fall after the step. The BER
// is printed and not judged. +draw=N takes another noise draw and SOP.
localparam int STEP_LAUNCH_CLOCK = 30;
localparam real STEP_ACQUIRE_ESN0_DB = 12.0;
localparam logic [31:0] STEP_MODE = 32'h0000_0EFA;

longint step_polls;
longint step_timing_unlocked;
longint step_first_unlock;
longint step_out_unlocked;
longint step_first_out_unlock;
longint step_peak_level;  // highest lock level of the timing loop while locked
int step_first_state;
bit step_watch;

task automatic watch_step_status(input longint step_clock);
  int state;
  step_polls = 0;
  step_timing_unlocked = 0;
  step_first_unlock = -1;
  step_first_state = -1;
  while (step_watch) begin
    read_seq_state(state);
    step_polls++;
    if (!seq_status[STATUS_TIMING_LOCKED]) begin
      if (step_timing_unlocked == 0 || trace)
        $display("[%0t] clock %0d after the step: TIMING_LOCKED 0, sequencer %s, STATUS 0x%08h",
                 $time, cycle - 1 - step_clock, acq_state_names[state], seq_status);
      if (step_first_unlock < 0) begin
        step_first_unlock = cycle - 1 - step_clock;
        step_first_state = state;
      end
      step_timing_unlocked++;
    end
  end
endtask

task automatic watch_step_port(input longint step_clock);
  step_out_unlocked = 0;
  step_first_out_unlock = -1;
  step_peak_level = 0;
  while (step_watch) begin
    @(posedge clk);
    if (dut.u_timing.u_loop.loop_locked
        && longint'(dut.u_timing.u_loop.loop_lock_level) > step_peak_level)
      step_peak_level = longint'(dut.u_timing.u_loop.loop_lock_level);
    if (!out_locked) begin
      if (step_first_out_unlock < 0) step_first_out_unlock = cycle - step_clock;
      step_out_unlocked++;
    end
  end
endtask

task automatic test_timing_step_low_snr();
  bit done;
  longint symbols;
  longint step_clock;
  longint release_clock;
  real step_esn0;
  real theory;
  real ber;

  if (!$value$plusargs("draw=%d", seed)) seed = 1;
  if (!$value$plusargs("symbols=%d", symbols)) symbols = 64'd1 << 18;
  mode_16qam = 1'b0;
  esn0_db = STEP_ACQUIRE_ESN0_DB;
  step_esn0 = kd_model_esn0_for_ber(0, 1.0e-2);
  theory = kd_model_theory_ber(0, step_esn0);
  check_erasures = 1'b0;
  acq_random_sop(seed + 500);
  configure_model();

  @(posedge clk);
  rst_n <= 1'b0;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  release_clock = cycle;
  while (cycle - release_clock < STEP_LAUNCH_CLOCK) @(posedge clk);
  seq_launch(STEP_MODE, ADAPT_RESET);
  seq_poll(3 * ACQ_TARGET_CLOCKS + 8 * SF_WORDS, done);
  show_seq_log();
  if (!done) begin
    tb_error($sformatf("no ACQUIRED with the locked bit at %0.1f dB", esn0_db));
    return;
  end
  $display("[%0t] acquired %0d clocks after the release", $time, acq_done - release_clock);

  @(posedge clk);
  kd_model_set("esn0_db", step_esn0);
  step_clock = cycle;
  $display("[%0t] Es/N0 stepped to %0.3f dB, theory BER %0.3e, %0d symbols per polarization",
           $time, step_esn0, theory, symbols);
  step_watch = 1'b1;
  fork
    watch_step_status(step_clock);
    watch_step_port(step_clock);
    begin
      measure(symbols / P);
      step_watch = 1'b0;
    end
  join

  ber = observed_ber();
  $display(
      "RESULT timing_step_low_snr draw=%0d esn0=%0.3f ber=%0.4e theory=%0.3e timing_unlocked_polls=%0d of %0d first_unlock=%0d (%s) port_unlocked_clocks=%0d first_port_unlock=%0d peak_lock_level=%0.3f T/2",
      seed, step_esn0, ber, theory, step_timing_unlocked, step_polls, step_first_unlock,
      step_first_state < 0 ? "-" : acq_state_names[step_first_state], step_out_unlocked,
      step_first_out_unlock, real'(step_peak_level) / 65536.0);
  if (step_polls == 0) tb_error("STATUS never polled after the step");
  if (step_timing_unlocked != 0)
    tb_error($sformatf("TIMING_LOCKED low in %0d of %0d polls, first %0d clocks after the step",
                       step_timing_unlocked, step_polls, step_first_unlock));
  if (step_out_unlocked != 0)
    tb_error($sformatf("locked bit low in %0d clocks, first %0d clocks after the step",
                       step_out_unlocked, step_first_out_unlock));
  if (data_bits < symbols * 2 * 2 * 9 / 10)
    tb_error($sformatf("only %0d data bits checked", data_bits));
  test_checked = data_bits > 0;
endtask

// RANDOM ACQUISITION DRAW
// The acquisition target's conditions drawn from the test seed: the sign of CD at 1,600 ps/nm
// and of the offset at 2.5 GHz, a field of SOP2 x DGD (30 ps) x SOP1 with both Jones matrices
// uniform on SU(2), and a uniform initial sampling phase. The start is the one of
// acq_same_pol, from reset with the CD scan on. +draw=N takes the draw of test seed N, so that a
// list entry can hold one draw whatever seed the list runs with.
localparam real ACQ_RANDOM_CD_PS_NM = 1600.0;
localparam real ACQ_RANDOM_FO_HZ = 2.5e9;
localparam real ACQ_RANDOM_ESN0_DB = 16.0;
localparam int ACQ_RANDOM_FOE_BOUND = 64 + SF_WORDS;
localparam int ACQ_RANDOM_POLL_SLACK = 6;  // two STATUS reads

function automatic real acq_random_uniform(input int index);
  return acq_uniform(32'(seed) * 32'd16 + 32'(index) + 32'h00A5_0000);
endfunction

// Unit quaternion (a, b, c, d) from four normal draws, placed as
// [(a + jb) (c + jd); (-c + jd) (a - jb)]
task automatic acq_random_jones(input int matrix, input int first);
  real part[4];
  real norm;
  string name;
  for (int pair = 0; pair < 2; pair++) begin
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(1.0 - acq_random_uniform(first + 2 * pair)));
    angle = 2.0 * 3.14159265358979 * acq_random_uniform(first + 2 * pair + 1);
    part[2*pair] = radius * $cos(angle);
    part[2*pair+1] = radius * $sin(angle);
  end
  norm = $sqrt(part[0] ** 2 + part[1] ** 2 + part[2] ** 2 + part[3] ** 2);
  foreach (part[index]) part[index] = part[index] / norm;

  name = $sformatf("sop%0d", matrix);
  kd_model_set({name, "_00_re"}, part[0]);
  kd_model_set({name, "_00_im"}, part[1]);
  kd_model_set({name, "_01_re"}, part[2]);
  kd_model_set({name, "_01_im"}, part[3]);
  kd_model_set({name, "_10_re"}, -part[2]);
  kd_model_set({name, "_10_im"}, part[3]);
  kd_model_set({name, "_11_re"}, part[0]);
  kd_model_set({name, "_11_im"}, -part[1]);
  $display("SOP%0d = [(%0.6f, %0.6f) (%0.6f, %0.6f); (%0.6f, %0.6f) (%0.6f, %0.6f)]", matrix,
           part[0], part[1], part[2], part[3], -part[2], part[3], part[0], -part[1]);
endtask

// A retry restarts only the internal FOE time, so a polled FOE visit longer than the first
// bound had one
task automatic count_foe_visits(output int visits, output int retries);
  visits  = 0;
  retries = 0;
  foreach (acq_steps[index]) begin
    longint finish;
    if (acq_steps[index].state != int'(SEQ_FOE)) continue;
    finish = index + 1 < acq_steps.size() ? acq_steps[index+1].clock : acq_done;
    visits++;
    if (finish - acq_steps[index].clock > ACQ_RANDOM_FOE_BOUND + ACQ_RANDOM_POLL_SLACK) retries++;
  end
endtask

task automatic test_acq_random();
  bit done;
  real fo;
  longint reacqs;
  longint reinits;
  longint register_total;
  longint dd_mode;
  longint port_lock;
  int foe_visits;
  int foe_retries;
  real pol_ber[NPOL];
  int draw;

  if ($value$plusargs("draw=%d", draw)) seed = draw;
  mode_16qam = 1'b1;
  esn0_db = ACQ_RANDOM_ESN0_DB;
  cd_ps_nm = acq_random_uniform(0) < 0.5 ? ACQ_RANDOM_CD_PS_NM : -ACQ_RANDOM_CD_PS_NM;
  fo = acq_random_uniform(1) < 0.5 ? ACQ_RANDOM_FO_HZ : -ACQ_RANDOM_FO_HZ;
  clock_phase = acq_random_uniform(2);
  $display("random acquisition draw, seed %0d: 16QAM, %0.1f dB, CD %0.0f ps/nm, %0.1f GHz, DGD 30 ps, sampling phase %0.3f, +20 ppm",
           seed, esn0_db, cd_ps_nm, fo * 1e-9, clock_phase);
  kd_model_set("fo_hz", fo);
  kd_model_set("dgd_ps", 30.0);
  kd_model_set("jones_sop", 1.0);
  acq_random_jones(1, 4);
  acq_random_jones(2, 8);
  configure_model();
  launch_from_reset(32'h0, 32'h0000_0E7F);
  seq_poll(2 * ACQ_TARGET_CLOCKS, done);
  if (!done) acq_done = cycle - 1;
  port_lock = port_lock_clocks(done);
  show_seq_log();
  count_foe_visits(foe_visits, foe_retries);
  read_counter(ADDR_REACQS, reacqs);
  read_counter(ADDR_REINITS, reinits);
  read_counter(ADDR_ACQ_TOTAL, register_total);
  dd_mode = register_total - (ACQ_DD_CLOCKS - ACQ_DD_MODE_AT);
  if (done) show_state_times(reacqs == 0, 1'b1);
  after_lock_ber(done, pol_ber);

  $display("RESULT acq_random seed=%0d cd=%0.0f fo_ghz=%0.1f phase=%0.3f acq_dd_lock_clocks=%0d port_lock_clocks=%0d target=%0d reacqs=%0d reinits=%0d foe_visits=%0d foe_retries=%0d lock_worst=%0d lock_limit=%0d lock_bits=%0d ber_x=%0.2e ber_y=%0.2e",
           seed, cd_ps_nm, fo * 1e-9, clock_phase, done ? dd_mode : -1, port_lock,
           ACQ_TARGET_CLOCKS, reacqs, reinits, foe_visits, foe_retries, lock_worst,
           lock_worst_limit, lock_bits, pol_ber[0], pol_ber[1]);
  if (!done) begin
    tb_error($sformatf("no DD with lock %0d clocks after the launch, %0d reacquisitions",
                       2 * ACQ_TARGET_CLOCKS, reacqs));
    return;
  end
  if (reacqs != 0) tb_error($sformatf("%0d reacquisitions before lock", reacqs));
  expect_acq_target("", dd_mode, port_lock);
  test_checked = 1'b1;
endtask

task automatic run_seed_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "acq_random": test_acq_random();
    default: found = 1'b0;
  endcase
endtask
