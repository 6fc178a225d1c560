// SETTINGS
string test_name;
int seed = 1;
real esn0_db = 30.0;
real cd_ps_nm = 0.0;
real clock_phase = 0.3;  // initial sampling phase of the model, in samples
int mimo_shift = 7;
int tap_design = 0;
int tap_shift = 0;
bit seq_enable = 1'b0;
bit trace;
longint measure_beats;
real wall_start;
bit test_checked;  // the test reached and ran its own checks
longint commit_wait = 3 * SF_WORDS + LATENCY + 400;
longint lock_wait = 8 * SF_WORDS + 2000;

function automatic logic [31:0] mode_word();
  logic [31:0] word;
  word = '0;
  word[0] = mode_16qam;
  word[1] = seq_enable;
  word[3] = 1'b1;  // timing
  word[6] = 1'b1;  // cpr
  word[9] = 1'b1;  // dc
  word[10] = 1'b1;  // agc
  word[11] = 1'b1;  // iq
  return word;
endfunction

function automatic logic [31:0] mode_reset_word();
  logic [31:0] word;
  word = '0;
  word[0] = CFG_RESET.mode_16qam;
  word[1] = CFG_RESET.seq_enable;
  word[2] = CFG_RESET.cd_scan_enable;
  word[3] = CFG_RESET.timing_enable;
  word[4] = CFG_RESET.adapt_enable;
  word[5] = CFG_RESET.foe_track_enable;
  word[6] = CFG_RESET.cpr_enable;
  word[7] = CFG_RESET.llr_scale_auto;
  word[8] = CFG_RESET.capture_at_cpr;
  word[9] = CFG_RESET.dc_enable;
  word[10] = CFG_RESET.agc_enable;
  word[11] = CFG_RESET.iq_enable;
  return word;
endfunction

// MODEL AND RESET
task automatic configure_model();
  kd_model_set("p", real'(P));
  kd_model_set("mode_16qam", real'(mode_16qam));
  kd_model_set("seed", real'(seed));
  kd_model_set("esn0_db", esn0_db);
  kd_model_set("cd_ps_nm", cd_ps_nm);
  kd_model_set("clock_ppm", 20.0);
  kd_model_set("clock_phase", clock_phase);
  kd_model_set("mimo_shift", real'(mimo_shift));
  kd_model_set("tap_design", real'(tap_design));
  kd_model_set("tap_shift", real'(tap_shift));
  kd_model_start();
  model_ready = 1'b1;
endtask

task automatic reset_dut(input int clocks);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (clocks) @(posedge clk);
  rst_n <= 1'b1;
  repeat (RESET_SYNC_CLOCKS + 1) @(posedge clk);
endtask

// REGISTER PROGRAMMING
task automatic wait_commit_done();
  logic [31:0] status;
  longint start;
  start = cycle;
  do begin
    reg_read(ADDR_STATUS, status);
    if (cycle - start > commit_wait) begin
      tb_error($sformatf("COMMIT_PENDING still high after %0d clocks", cycle - start));
      break;
    end
  end while (status[STATUS_COMMIT_PENDING]);
endtask

task automatic load_taps();
  for (int out_pol = 0; out_pol < NPOL; out_pol++)
    for (int in_pol = 0; in_pol < NPOL; in_pol++)
      for (int tap = 0; tap < NTAP; tap++)
        reg_write(ADDR_TAP_BASE + 16'(4 * ((out_pol * NPOL + in_pol) * NTAP + tap)),
                  kd_model_static_tap(out_pol, in_pol, tap));
  reg_write(ADDR_CMD, 32'h20);
  repeat (8) @(posedge clk);

  // the set in use reads back whole
  for (int out_pol = 0; out_pol < NPOL; out_pol++)
    for (int in_pol = 0; in_pol < NPOL; in_pol++)
      for (int tap = 0; tap < NTAP; tap++)
        reg_expect(ADDR_TAP_BASE + 16'(4 * ((out_pol * NPOL + in_pol) * NTAP + tap)),
                   kd_model_static_tap(out_pol, in_pol, tap), 32'h0FFF_0FFF, $sformatf(
                   "TAP[%0d][%0d][%0d]", out_pol, in_pol, tap));
endtask

// LLR scale in force after bring-up, 1.0 unless a test sets it from the noise variance
logic [31:0] llr_scale_word = 32'h0000_0100;

task automatic program_static();
  reg_write(ADDR_MODE, mode_word());
  reg_write(ADDR_CD, 32'(int'(cd_ps_nm)) & 32'h0000_FFFF);
  reg_write(ADDR_LLR, llr_scale_word);
  load_taps();
  reg_write(ADDR_CMD, 32'h1);
  wait_commit_done();
  reg_expect(ADDR_CD_IN_USE, 32'(int'(cd_ps_nm)), 32'h0000_FFFF, "CD_IN_USE");
endtask

task automatic wait_lock(input longint clocks, output bit locked);
  longint start;
  start  = cycle;
  locked = 1'b0;
  while (cycle - start < clocks) begin
    @(posedge clk);
    if (trace && (cycle - start) % 512 == 0)
      $display(
          "[%0t] clock %0d: clkctl_word %0d, sampling error %0.3f ppm, locked %0b",
          $time,
          cycle,
          clkctl_word,
          kd_model_get(
              "period_ppm"
          ),
          out_locked
      );
    if (out_locked && m_axis_tvalid) begin
      locked = 1'b1;
      break;
    end
  end
endtask

// Static taps reach the symbol instant at one of the two timing roots only, so a failed lock
// is retried with the taps one T/2 sample further on.
task automatic bring_up(output bit locked);
  logic [31:0] status;
  for (int attempt = 0; attempt < 2; attempt++) begin
    if (attempt != 0) begin
      kd_model_set("tap_shift", real'(tap_shift + attempt));
      load_taps();
    end
    wait_lock(lock_wait, locked);
    reg_read(ADDR_STATUS, status);
    $display("[%0t] tap shift %0d: %s at clock %0d, STATUS 0x%08h", $time, tap_shift + attempt,
             locked ? "locked" : "no lock", cycle, status);
    if (locked) return;
  end
  tb_error("no superframe lock with either tap position");
endtask

// MEASUREMENT
// The sampling clock follows the symbol clock when the time covered by the measured clocks
// equals P symbols per clock within a fraction of a symbol.
real drift_symbols;

task automatic measure(input longint beats);
  longint start;
  real time_start;
  longint clock_start;
  scoreboard_reset();
  aligned = 1'b0;
  sb_enable = 1'b1;
  start = cycle;
  while (!aligned && cycle - start < 2 * SF_WORDS + LATENCY) @(posedge clk);
  if (!aligned) begin
    tb_error("no superframe start after lock");
    sb_enable = 1'b0;
    return;
  end
  start = cycle;
  time_start = kd_model_get("t");
  clock_start = cycle;
  while (beats_checked < beats && cycle - start < 4 * beats + 1000) begin
    @(posedge clk);
    if (trace && beats_checked % 512 == 0 && beats_checked != 0 && m_axis_tvalid)
      $display(
          "[%0t] %0d beats: %0d data bits, %0d errors, %0d erasures, %0d known errors",
          $time,
          beats_checked,
          data_bits,
          bit_errors,
          erasures,
          known_errors
      );
  end
  drift_symbols = kd_model_get("t") - time_start - real'((cycle - clock_start) * P);
  sb_enable = 1'b0;
  aligned = 1'b0;
  $display(
      "[%0t] measured %0d beats: %0d data bits, %0d errors, %0d erasures, %0d known bits with %0d errors, %0d flag errors in %0d",
      $time, beats_checked, data_bits, bit_errors, erasures, known_bits, known_errors, flag_errors,
      flag_checks);
  $display("[%0t] bit errors per polarization: X %0d, Y %0d", $time, pol_errors[0], pol_errors[1]);
  if (beats_checked < beats)
    tb_error($sformatf("only %0d of %0d beats checked", beats_checked, beats));
endtask

task automatic expect_clean_link(input longint min_bits);
  real lock_word;
  real mean;
  lock_word = kd_model_get("clkctl_lock");
  mean = clkctl_count != 0 ? clkctl_sum / real'(clkctl_count) : 0.0;
  $display(
      "[%0t] mean clkctl_word %0.2f (%0.2f cancels the clock error), sampling drift %0.3f symbols",
      $time, mean, lock_word, drift_symbols);
  if (data_bits < min_bits) tb_error($sformatf("only %0d data bits checked", data_bits));
  if (bit_errors != 0) tb_error($sformatf("%0d bit errors at high SNR", bit_errors));
  if (check_erasures && erasures != 0)
    tb_error($sformatf("%0d erasures in steady state", erasures));
  if (known_errors != 0) tb_error($sformatf("%0d known-symbol bit errors", known_errors));
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  if (missing_tx != 0) tb_error($sformatf("%0d symbols no longer kept by the model", missing_tx));
  if (lock_losses != 0) tb_error($sformatf("%0d losses of lock", lock_losses));
  if (clkctl_count == 0 || drift_symbols > 0.5 || drift_symbols < -0.5)
    tb_error("sampling clock not locked to the symbol clock");
endtask

task automatic show_saturation(input string when);
  logic [31:0] counts[8];
  for (int index = 0; index < 8; index++) reg_read(ADDR_SAT_INGEST + 16'(4 * index), counts[index]);
  $display(
      "[%0t] saturation counters %s: ingest %0d cdcomp %0d timing %0d mimo %0d adapt %0d foe %0d cpr %0d demap %0d",
      $time, when, counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6],
      counts[7]);
endtask

task automatic expect_no_saturation();
  show_saturation("at the end");
  for (int index = 0; index < 8; index++)
    reg_expect(ADDR_SAT_INGEST + 16'(4 * index), 32'h0, 32'hFFFF_FFFF, $sformatf(
               "SAT counter %0d", index));
endtask

// TESTS
task automatic test_smoke();
  configure_model();
  reset_dut(16);
  smoke_body();
endtask

task automatic smoke_body();
  bit locked;
  program_static();
  bring_up(locked);
  if (!locked) return;
  show_saturation("at lock");
  measure(measure_beats);
  expect_clean_link(measure_beats * P);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

task automatic test_cd_qpsk();
  if (!$value$plusargs("cd=%f", cd_ps_nm)) cd_ps_nm = P >= 128 ? 1600.0 : 200.0;
  $display("CD %0.1f ps/nm in the channel and in the CD register", cd_ps_nm);
  test_smoke();
endtask

// The static BER tests count from two superframes after lock, as the same-algorithm receiver
// that sets their Es/N0 does. kd_frame measures the initial quadrant on the first training after
// lock, so the superframe that carries the lock can leave kd_cpr turned by a quarter or half turn
// for some clocks, which is no part of the steady-state BER. +settle_sf=N changes the wait.
task automatic settle_after_lock();
  int superframes;
  if (!$value$plusargs("settle_sf=%d", superframes)) superframes = 2;
  $display("[%0t] counting from %0d superframes after lock", $time, superframes);
  repeat (superframes * SF_WORDS) @(posedge clk);
endtask

task automatic test_ber_16qam();
  bit locked;
  real ber;
  real theory;
  longint symbols;
  mode_16qam = 1'b1;
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = accuracy_esn0();
  if (!$value$plusargs("tap_design=%d", tap_design)) tap_design = 1;
  if (!$value$plusargs("symbols=%d", symbols)) symbols = P >= 128 ? 64'd1 << 20 : 64'd1 << 17;
  theory = kd_model_theory_ber(1, esn0_db);
  $display("Es/N0 %0.3f dB, theory BER %0.3e, %0d symbols per polarization", esn0_db, theory,
           symbols);

  // Software sets the LLR scale for 4 steps per nat from the channel noise, as the noise
  // estimate would (scale = 4 * 2^23 / sigma^2 per real dimension on the 16QAM grid of 256).
  begin
    real sigma2;
    sigma2 = 10.0 * 256.0 * 256.0 / (2.0 * (10.0 ** (esn0_db / 10.0)));
    llr_scale_word = 32'(int'(4.0 * 8388608.0 / sigma2));
    if (llr_scale_word > 32'h0000_FFFF) llr_scale_word = 32'h0000_FFFF;
    $display("LLR scale 0x%04h", llr_scale_word);
  end
  check_erasures = 1'b0;
  configure_model();
  reset_dut(16);
  program_static();
  bring_up(locked);
  if (!locked) return;
  settle_after_lock();
  measure(symbols / P);
  ber = data_bits != 0 ? (real'(bit_errors) + 0.5 * real'(erasures)) / real'(data_bits) : 1.0;
  $display(
      "RESULT ber=%0.4e target=1.1e-2 (theory %0.4e, %0d errors, %0d erasures counted as half, %0d bits)",
      ber, theory, bit_errors, erasures, data_bits);
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  if (lock_losses != 0) tb_error($sformatf("%0d losses of lock", lock_losses));
  if (ber > 1.1e-2) tb_error($sformatf("BER %0.4e above the 1.1e-2 target", ber));
  test_checked = data_bits > 0;
endtask

// ACCURACY
// Manual mode on the static MMSE taps with adaptation off. Frequency tracking is on at every
// offset. accuracy_adapt below runs the sequencer with adaptation.
task automatic test_accuracy();
  bit locked;
  real full_ghz;
  real ber;
  real error;
  longint symbols;
  mode_16qam = 1'b1;
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = accuracy_esn0();
  if (!$value$plusargs("fo_ghz=%f", full_ghz)) full_ghz = 0.0;
  if (!$value$plusargs("tap_design=%d", tap_design)) tap_design = 1;
  if (!$value$plusargs("symbols=%d", symbols)) symbols = 64'd1 << 20;
  accuracy_foe_loop();
  kd_model_set("fo_hz", offset_hz(full_ghz));
  llr_scale_word = llr_scale_16qam(esn0_db);
  check_erasures = 1'b0;
  $display("Es/N0 %0.3f dB, offset %0.2f GHz, %0d symbols per polarization, LLR scale 0x%04h",
           esn0_db, full_ghz, symbols, llr_scale_word);

  carrier_bring_up(MODE_FOE_TRACK, locked);
  if (!locked) return;
  show_saturation("at lock");
  settle_after_lock();
  accuracy_measure(symbols / P);
  increment_error(error);
  show_saturation("at the end");

  ber = data_bits != 0 ? (real'(bit_errors) + 0.5 * real'(erasures)) / real'(data_bits) : 1.0;
  $display(
      "RESULT accuracy fo_ghz=%0.2f esn0=%0.3f ber=%0.4e target=1.1e-2 (%0d errors, %0d erasures counted as half, %0d bits, FOE error %0.5f rad/symbol)",
      full_ghz, esn0_db, ber, bit_errors, erasures, data_bits, error);
  if (data_bits < symbols * 2 * 4 * 9 / 10)
    tb_error($sformatf("only %0d data bits checked", data_bits));
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  if (lock_losses != 0) tb_error($sformatf("%0d losses of lock", lock_losses));
  if (ber > 1.1e-2) tb_error($sformatf("BER %0.4e above the 1.1e-2 target", ber));
  test_checked = data_bits > 0;
endtask

localparam int ACCURACY_WINDOW_BEATS = 64;

// +foe_ki=N sets FOE_LOOP.KI_SHIFT for diagnosis, the reset value otherwise
task automatic accuracy_foe_loop();
  int ki_shift;
  if (!$value$plusargs("foe_ki=%d", ki_shift)) return;
  foe_loop_word = {24'h0, 4'(ki_shift), FOE_KP_SHIFT_RESET};
  $display("FOE_LOOP 0x%08h", foe_loop_word);
endtask

// ERROR PROFILE
// Bit errors of each polarization and known-symbol errors per window of the measurement, to
// tell bursts, slips and early errors from a raised floor
longint profile_errors[NPOL][$];
longint profile_known[$];
longint profile_increment[$];  // FOE_INC_MON against the channel at the window end, 1e-4 rad
bit profile_busy;

task automatic accuracy_profile();
  longint last[NPOL];
  longint last_known;
  longint next;
  foreach (profile_errors[pol]) profile_errors[pol].delete();
  profile_known.delete();
  profile_increment.delete();
  wait (sb_enable);
  last = '{0, 0};
  last_known = 0;
  next = ACCURACY_WINDOW_BEATS;
  do begin
    @(negedge clk);
    if (beats_checked >= next || (!sb_enable && beats_checked > next - ACCURACY_WINDOW_BEATS)) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        profile_errors[pol].push_back(pol_errors[pol] - last[pol]);
        last[pol] = pol_errors[pol];
      end
      profile_known.push_back(known_errors - last_known);
      last_known = known_errors;
      begin
        real error;
        increment_error(error);
        profile_increment.push_back(longint'(error * 1.0e4));
      end
      next += ACCURACY_WINDOW_BEATS;
    end
  end while (sb_enable);
  profile_busy = 1'b0;
endtask

function automatic string profile_line(input longint counts[$], input int first, input int last);
  string line;
  line = "";
  for (int index = first; index < last && index < counts.size(); index++)
    line = {line, $sformatf(" %0d", counts[index])};
  return line;
endfunction

task automatic show_profile();
  int windows;
  real mean[NPOL];
  longint worst[NPOL];
  int worst_at[NPOL];
  longint early[NPOL];
  int quarter;
  windows = profile_errors[0].size();
  if (windows == 0) return;
  quarter = (windows + 3) / 4;
  $display("error profile, %0d symbols per polarization per window: bit errors of X (X), of Y (Y), known-symbol errors (K) and the increment error at the window end in 1e-4 rad per symbol (F)",
           ACCURACY_WINDOW_BEATS * P);
  for (int first = 0; first < windows; first += 16) begin
    $display("  X %4d:%s", first, profile_line(profile_errors[0], first, first + 16));
    $display("  Y %4d:%s", first, profile_line(profile_errors[1], first, first + 16));
    $display("  K %4d:%s", first, profile_line(profile_known, first, first + 16));
    $display("  F %4d:%s", first, profile_line(profile_increment, first, first + 16));
  end
  for (int pol = 0; pol < NPOL; pol++) begin
    longint total;
    total = 0;
    worst[pol] = 0;
    worst_at[pol] = 0;
    early[pol] = 0;
    for (int index = 0; index < windows; index++) begin
      total += profile_errors[pol][index];
      if (index < quarter) early[pol] += profile_errors[pol][index];
      if (profile_errors[pol][index] > worst[pol]) begin
        worst[pol] = profile_errors[pol][index];
        worst_at[pol] = index;
      end
    end
    mean[pol] = real'(total) / real'(windows);
  end
  $display(
      "RESULT accuracy_profile windows=%0d mean_x=%0.1f mean_y=%0.1f worst_x=%0d@%0d worst_y=%0d@%0d first_quarter_x=%0.1f first_quarter_y=%0.1f per window",
      windows, mean[0], mean[1], worst[0], worst_at[0], worst[1], worst_at[1],
      real'(early[0]) / real'(quarter), real'(early[1]) / real'(quarter));
endtask

// The measurement of the accuracy tests, with the error profile and the slips over it
task automatic accuracy_measure(input longint beats);
  longint slips_before;
  longint slips_after;
  read_counter(ADDR_SLIPS, slips_before);
  profile_busy = 1'b1;
  fork
    accuracy_profile();
  join_none
  measure(beats);
  wait (!profile_busy);
  read_counter(ADDR_SLIPS, slips_after);
  $display("[%0t] SLIPS %0d over the measurement (%0d before it)", $time,
           slips_after - slips_before, slips_before);
  show_profile();
endtask

// The acquisition tests' bring-up at the accuracy SNR: the sequencer from reset with adaptation,
// frequency tracking and the reset values of ADAPT, the CD register at the channel CD and the
// scan off, as the double-precision receiver runs it. The count starts two superframes after
// the acquisition completes, and lock must hold through it. For diagnosis only, +acq_esn0
// acquires at another Es/N0 and drops to the measured one after the acquisition, and
// +cma_hold=N runs CMA in manual mode for N clocks and until lock, then forces RDE, PILOT and
// DD through ADAPT.FORCE for a superframe each, in place of the sequencer.
task automatic accuracy_manual_bring_up(input int cma_hold, output bit done);
  logic [31:0] mode;
  mode = acq_mode(1'b0, 1'b0, 1'b1, 1'b1);
  acq_commit(mode, acq_adapt(1'b0, ADAPT_CMA));
  acq_start = cycle;
  repeat (cma_hold) @(posedge clk);
  wait_lock(lock_wait, done);
  $display("[%0t] manual CMA: %s at clock %0d", $time, done ? "locked" : "no lock",
           cycle - acq_start);
  if (!done) return;
  acq_commit(mode, acq_adapt(1'b1, ADAPT_RDE));
  acq_commit(mode, acq_adapt(1'b1, ADAPT_PILOT));
  acq_commit(mode, acq_adapt(1'b1, ADAPT_DD));
  repeat (ACQ_DD_CLOCKS) @(posedge clk);
  done = out_locked;
  acq_done = cycle;
endtask

task automatic test_accuracy_adapt();
  bit done;
  real full_ghz;
  real acq_esn0;
  real ber;
  real error;
  longint symbols;
  longint reacqs;
  int cma_hold;
  logic [31:0] adapt_word;
  acq_taps_t taps;
  mode_16qam = 1'b1;
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = accuracy_esn0();
  if (!$value$plusargs("cma_hold=%d", cma_hold)) cma_hold = -1;
  if (!$value$plusargs("acq_esn0=%f", acq_esn0)) acq_esn0 = esn0_db;
  if (!$value$plusargs("fo_ghz=%f", full_ghz)) full_ghz = 0.0;
  if (!$value$plusargs("symbols=%d", symbols)) symbols = 64'd1 << 20;
  kd_model_set("fo_hz", offset_hz(full_ghz));
  llr_scale_word = llr_scale_16qam(esn0_db);
  check_erasures = 1'b0;
  $display("Es/N0 %0.3f dB (acquisition at %0.3f dB), offset %0.2f GHz, %0d symbols per polarization, LLR scale 0x%04h, ADAPT 0x%08h",
           esn0_db, acq_esn0, full_ghz, symbols, llr_scale_word, ADAPT_RESET);

  begin
    real measured_esn0;
    measured_esn0 = esn0_db;
    esn0_db = acq_esn0;
    configure_model();
    esn0_db = measured_esn0;
  end
  reset_dut(16);
  reg_write(ADDR_CD, 32'h0);
  reg_write(ADDR_LLR, llr_scale_word);
  accuracy_foe_loop();
  reg_write(ADDR_FOE_LOOP, foe_loop_word);
  if (cma_hold >= 0) begin
    accuracy_manual_bring_up(cma_hold, done);
    adapt_word = acq_adapt(1'b1, ADAPT_DD);
  end else begin
    seq_launch(acq_mode(1'b1, 1'b0, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
    seq_poll(4 * ACQ_TARGET_CLOCKS + 8 * SF_WORDS, done);
    show_seq_log();
    adapt_word = ADAPT_RESET;
  end
  read_counter(ADDR_REACQS, reacqs);
  $display("RESULT accuracy_adapt_acq_clocks=%0d reacqs=%0d", done ? acq_done - acq_start : -1,
           reacqs);
  if (!done) begin
    tb_error("no DD with lock from the sequencer at the accuracy Es/N0");
    return;
  end
  reg_expect(ADDR_ADAPT, adapt_word, 32'hFFFF_FFFF, "ADAPT");
  if (acq_esn0 != esn0_db) kd_model_set("esn0_db", esn0_db);
  repeat (2 * SF_WORDS) @(posedge clk);
  read_tap_set(taps);
  show_taps("at the start of the count", taps);
  show_saturation("at the start of the count");
  accuracy_measure(symbols / P);
  increment_error(error);
  read_tap_set(taps);
  show_taps("at the end", taps);
  show_saturation("at the end");
  expect_counter(ADDR_REACQS, reacqs, "REACQS over the count");

  ber = data_bits != 0 ? (real'(bit_errors) + 0.5 * real'(erasures)) / real'(data_bits) : 1.0;
  $display(
      "RESULT accuracy_adapt fo_ghz=%0.2f esn0=%0.3f ber=%0.4e target=1.1e-2 (%0d errors, %0d erasures counted as half, %0d bits, FOE error %0.5f rad/symbol)",
      full_ghz, esn0_db, ber, bit_errors, erasures, data_bits, error);
  if (data_bits < symbols * 2 * 4 * 9 / 10)
    tb_error($sformatf("only %0d data bits checked", data_bits));
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  if (lock_losses != 0) tb_error($sformatf("%0d losses of lock", lock_losses));
  if (ber > 1.1e-2) tb_error($sformatf("BER %0.4e above the 1.1e-2 target", ber));
  test_checked = data_bits > 0;
endtask

task automatic test_reset_mid_traffic();
  bit locked;
  logic [31:0] data;
  logic error;
  logic [31:0] unused;

  configure_model();
  reset_dut(16);
  program_static();
  bring_up(locked);
  if (!locked) return;
  measure(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);

  // Reset alone in mid-traffic, with a write whose access phase meets the synchronizer. It
  // must wait through the reset and one more clock, and complete in the second clock after the
  // release.
  repeat (37) @(posedge clk);
  rst_n <= 1'b0;
  repeat (9) @(posedge clk);
  rst_n <= 1'b1;
  apb_transfer(1'b1, ADDR_IRQ_MASK, 32'h0000_0005, 4'hF, 3'b000, unused, error);
  if (error || apb_last_wait_states != 2)
    tb_error($sformatf(
             "write held over the release: PSLVERR %0b, %0d wait states, expected 0 and 2",
             error,
             apb_last_wait_states
             ));
  reg_expect(ADDR_IRQ_MASK, 32'h0000_0005, 32'h0000_00FF, "IRQ_MASK written over the release");
  reg_expect(ADDR_MODE, mode_reset_word(), 32'h0000_0FFF, "MODE after reset");
  reg_write(ADDR_IRQ_MASK, 32'h0);

  // Second reset, setup phase in the last reset clock and access phase in the first clock after
  // the release: one wait state.
  repeat (53) @(posedge clk);
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  apb_transfer(1'b0, ADDR_ID, 32'h0, 4'h0, 3'b000, data, error);
  if (error || data !== ID_VALUE || apb_last_wait_states != 1)
    tb_error($sformatf(
             "read in the first clock after the release: 0x%08h, PSLVERR %0b, %0d wait states",
             data,
             error,
             apb_last_wait_states
             ));

  // Traffic resumes with the same latency, checked by the monitor on every tag
  program_static();
  bring_up(locked);
  if (!locked) return;
  measure(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);
  test_checked = 1'b1;
endtask

// Every register starts from a random power-up value and traffic runs through the reset.
task automatic test_random_init();
  if (!$test$plusargs("verilator+rand+reset+2")) begin
    tb_error("random_init needs +verilator+rand+reset+2 on the command line");
    return;
  end
  configure_model();
  reset_dut(16);
  smoke_body();
endtask

task automatic test_invalid_words();
  bit locked;
  int baseline_step;
  int window_step;
  int groups[4];

  configure_model();
  reset_dut(16);
  program_static();
  bring_up(locked);
  if (!locked) return;
  measure(SF_WORDS / 4);
  expect_clean_link(SF_WORDS / 4 * P);

  groups = '{1, 1, 2, 3};
  check_erasures = 1'b0;
  scoreboard_reset();
  sb_enable = 1'b1;
  for (int group = 0; group < 4; group++) begin
    longint first;
    longint last;
    longint window_end;

    // clkctl steps over the 300 clocks before the group
    repeat (300) @(posedge clk);
    baseline_step = 0;
    for (longint clock = cycle - 300; clock < cycle - 1; clock++) begin
      int step;
      step = out_clkctl[hist_slot(clock+1)] - out_clkctl[hist_slot(clock)];
      if (step < 0) step = -step;
      if (step > baseline_step) baseline_step = step;
    end

    invalid_clocks.delete();
    @(posedge clk);
    if (group == 0) tag_next = 1'b1;  // a tag on an invalid word still comes out
    invalid_pending = groups[group];
    repeat (groups[group] + 2) @(posedge clk);
    if (invalid_clocks.size() != groups[group]) begin
      tb_error($sformatf(
               "%0d invalid words driven, %0d intended", invalid_clocks.size(), groups[group]));
      continue;
    end
    first = invalid_clocks[0];
    last = invalid_clocks[$];
    window_end = last + LATENCY + 30;
    while (cycle <= window_end + 1) @(posedge clk);

    // beats of the invalid words and their direct neighbours
    for (longint clock = first; clock <= last; clock++)
    if (out_valid[hist_slot(clock+LATENCY)])
      tb_error($sformatf("TVALID high on the beat of invalid word %0d", clock));
    if (!out_valid[hist_slot(first-1+LATENCY)] || !out_all_zero[hist_slot(first-1+LATENCY)])
      tb_error($sformatf(
               "beat before invalid word %0d is not a full erasure with TVALID high", first));
    if (!out_valid[hist_slot(last+1+LATENCY)] || !out_all_zero[hist_slot(last+1+LATENCY)])
      tb_error($sformatf("beat after invalid word %0d is not a full erasure with TVALID high", last
               ));

    // erasures stay near the invalid words
    for (longint clock = first + LATENCY - 24; clock <= window_end; clock++) begin
      bit near;
      near = clock >= first + LATENCY - 2 && clock <= last + LATENCY + 6;
      if (!near && out_any_zero[hist_slot(clock)])
        tb_error($sformatf(
                 "erasure at output clock %0d, %0d clocks from invalid words %0d..%0d",
                 clock,
                 clock - LATENCY - first,
                 first,
                 last
                 ));
    end

    // the timing loop holds: no step larger than in the quiet stretch before
    window_step = 0;
    for (longint clock = first; clock < window_end; clock++) begin
      int step;
      step = out_clkctl[hist_slot(clock+1)] - out_clkctl[hist_slot(clock)];
      if (step < 0) step = -step;
      if (step > window_step) window_step = step;
    end
    $display("[%0t] invalid words %0d..%0d: largest clkctl step %0d, %0d before", $time, first,
             last, window_step, baseline_step);
    if (window_step > 2 * baseline_step + 2)
      tb_error(
          $sformatf(
          "clkctl_word stepped by %0d around invalid words, %0d before", window_step, baseline_step
          ));
  end

  sb_enable = 1'b0;
  $display("[%0t] around invalid words: %0d data bits, %0d errors, %0d erasures", $time, data_bits,
           bit_errors, erasures);
  if (bit_errors != 0 || known_errors != 0)
    tb_error($sformatf("%0d bit errors outside erasures", bit_errors + known_errors));
  if (lock_losses != 0) tb_error("lock lost around invalid words");
  if (erasures == 0) tb_error("no erasures seen around invalid words");
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  test_checked = data_bits > 0;
endtask

// One commit of LLR scale 0 and one back to 1.0. Each must switch every LLR of one beat and all
// beats after it, on the beat that carries the first word of a superframe.
task automatic commit_switch(input logic [31:0] scale, input int new_state,
                             output longint switched);
  logic [31:0] status;
  logic error;
  int refused;
  longint start;
  longint pending_fall;

  reg_write(ADDR_LLR, scale);
  llr_changes.delete();
  reg_write(ADDR_CMD, 32'h1);

  refused = 0;
  start   = cycle;
  do begin
    reg_read(ADDR_STATUS, status);
    if (status[STATUS_STAGING_LOCKED]) begin
      apb_write(ADDR_LLR, 32'h0000_0123, error);
      if (error) begin
        refused++;
      end else begin
        // the launch may fall between the status read and the write
        reg_read(ADDR_STATUS, status);
        if (status[STATUS_STAGING_LOCKED]) tb_error("staging write accepted while STAGING_LOCKED");
        reg_write(ADDR_LLR, scale);
      end
    end
  end while (status[STATUS_STAGING_LOCKED] && cycle - start < commit_wait);
  if (refused == 0) tb_error("STAGING_LOCKED never seen after COMMIT");
  reg_expect(ADDR_LLR, scale, 32'h0000_FFFF, "LLR staging after refused writes");

  // launched, marker in flight: staging is open again and must not reach the pending set
  if (!status[STATUS_COMMIT_PENDING]) tb_error("COMMIT_PENDING low before the marker left");
  apb_write(ADDR_LLR, 32'h0000_0040, error);
  if (error) tb_error("staging write refused after the launch");

  start = cycle;
  do
    reg_read(ADDR_STATUS, status);
  while (status[STATUS_COMMIT_PENDING] && cycle - start < commit_wait);
  pending_fall = cycle;
  reg_write(ADDR_LLR, scale);
  repeat (2 * LATENCY) @(posedge clk);

  switched = -1;
  foreach (llr_changes[index]) begin
    $display("[%0t] LLR state %0d from output clock %0d", $time, llr_changes[index].state,
             llr_changes[index].clock);
    if (llr_changes[index].state == 2)
      tb_error($sformatf("beat %0d mixes zero and non-zero LLRs", llr_changes[index].clock));
  end
  if (llr_changes.size() != 1 || llr_changes[0].state != new_state) begin
    tb_error($sformatf(
             "expected one switch to LLR state %0d, saw %0d changes", new_state, llr_changes.size()
             ));
    return;
  end
  switched = llr_changes[0].clock;
  if (pending_fall < switched || pending_fall - switched > 24)
    tb_error($sformatf(
             "COMMIT_PENDING fell at clock %0d, new scale from clock %0d", pending_fall, switched));
  if (!out_sf_start[hist_slot(switched)] && !out_sf_start[hist_slot(switched-1)])
    tb_error($sformatf("new configuration starts at clock %0d, not at a superframe start", switched
             ));
endtask

task automatic test_commit_in_flight();
  bit locked;
  longint switched;
  configure_model();
  reset_dut(16);
  program_static();
  bring_up(locked);
  if (!locked) return;
  measure(SF_WORDS / 4);
  expect_clean_link(SF_WORDS / 4 * P);

  check_erasures = 1'b0;
  commit_switch(32'h0000_0000, 0, switched);
  commit_switch(32'h0000_0100, 1, switched);
  measure(SF_WORDS / 4);
  check_erasures = 1'b1;
  expect_clean_link(SF_WORDS / 4 * P);
  test_checked = switched >= 0;
endtask

// REGISTER MAP OF THE INTERFACE SPECIFICATION
// Typed from the register map, not taken from kd_regs_pkg, so that a wrong reset value in the
// package cannot pass. Each entry gives the reset word of the shipped build (P = 128) and of the
// reduced one (P = 16), the bits the map lists, the bits that follow an input and the access.
typedef enum {
  SPEC_RO,
  SPEC_WO,
  SPEC_RW,
  SPEC_RW1C,
  SPEC_RWS
} spec_access_e;

typedef struct {
  string                name;
  logic [15:0]          addr;
  logic [31:0]          reset_p128;
  logic [31:0]          reset_p16;
  logic [31:0]          fields;
  logic [31:0]          inputs;
  spec_access_e access;
} spec_reg_t;

import "DPI-C" function int kd_tb_header_register(
  input string name,
  output int unsigned address,
  output int unsigned reset,
  output int unsigned fields
);

function automatic spec_reg_t spec_entry(input spec_reg_t entries[$], input string name);
  foreach (entries[index]) if (entries[index].name == name) return entries[index];
  $fatal(1, "%s is not in the register map table", name);
endfunction

function automatic logic [31:0] spec_reset(input spec_reg_t entry);
  return P == 16 ? entry.reset_p16 : entry.reset_p128;
endfunction

// Unlisted bits read 0, so a reset word is compared in every bit that follows no input
task automatic spec_expect_reset(input spec_reg_t entry);
  reg_expect(entry.addr, spec_reset(entry), ~entry.inputs, {entry.name, " reset"});
endtask

// sw/kd_regs.h describes the shipped build
task automatic spec_compare_header(input spec_reg_t entry);
  int unsigned address;
  int unsigned reset;
  int unsigned fields;
  int found;
  found = kd_tb_header_register(entry.name, address, reset, fields);
  if (found == 0) begin
    tb_error($sformatf("%s is missing from the register header", entry.name));
    return;
  end
  if (address != 32'(entry.addr))
    tb_error($sformatf(
             "%s at 0x%04h in the register header, 0x%04h in the register map",
             entry.name,
             address,
             entry.addr
             ));
  if (found[1] && (reset & ~entry.inputs) != (entry.reset_p128 & ~entry.inputs))
    tb_error($sformatf(
             "%s resets to 0x%08h in the register header, 0x%08h in the register map",
             entry.name,
             reset,
             entry.reset_p128
             ));
  if (found[2] && fields != entry.fields)
    tb_error($sformatf(
             "%s has fields 0x%08h in the register header, 0x%08h in the register map",
             entry.name,
             fields,
             entry.fields
             ));
endtask

task automatic test_apb_regs();
  spec_reg_t spec[$];
  logic [15:0] read_only[$];
  logic [15:0] unmapped[$];
  logic [31:0] data;
  logic error;

  if (P != 16 && P != 128) begin
    tb_error($sformatf("the register map gives no reset words for P = %0d", P));
    return;
  end
  spec = '{
      '{"ID", 16'h0000, 32'h4B44_0001, 32'h4B44_0001, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"PARAM", 16'h0004, 32'h0069_0F80, 32'h0069_0F10, 32'h00FF_FFFF, 32'h0, SPEC_RO},
      '{"CMD", 16'h0008, 32'h0, 32'h0, 32'h0000_003F, 32'h0, SPEC_WO},
      '{"STATUS", 16'h000C, 32'h0000_0080, 32'h0000_0080, 32'h0000_77FF, 32'h0000_011C, SPEC_RO},
      '{"IRQ_STATUS", 16'h0010, 32'h0, 32'h0, 32'h0000_00FF, 32'h0, SPEC_RW1C},
      '{"IRQ_MASK", 16'h0014, 32'h0, 32'h0, 32'h0000_00FF, 32'h0, SPEC_RW},
      '{"MODE", 16'h0100, 32'h0000_0E48, 32'h0000_0E48, 32'h0000_0FFF, 32'h0, SPEC_RWS},
      '{"CD", 16'h0104, 32'h0, 32'h0, 32'h0000_FFFF, 32'h0, SPEC_RWS},
      '{"DESKEW", 16'h0108, 32'h0, 32'h0, 32'h1F1F_1F1F, 32'h0, SPEC_RWS},
      '{"IQSKEW", 16'h010C, 32'h0, 32'h0, 32'h7F7F_7F7F, 32'h0, SPEC_RWS},
      '{"AGC", 16'h0110, 32'h000A_1000, 32'h000A_1000, 32'h000F_FFFF, 32'h0, SPEC_RWS},
      '{"LOS", 16'h0114, 32'h0100_0040, 32'h0100_0040, 32'hFFFF_FFFF, 32'h0, SPEC_RWS},
      '{"TIMING", 16'h0118, 32'h0000_0086, 32'h0000_0096, 32'h0000_00FF, 32'h0, SPEC_RWS},
      '{"ADAPT", 16'h011C, 32'h808F_3244, 32'h808F_3244, 32'hF7FF_FFFF, 32'h0, SPEC_RWS},
      '{"FOE", 16'h0120, 32'h0, 32'h0, 32'h00FF_FFFF, 32'h0, SPEC_RWS},
      '{"FOE_LOOP", 16'h0124, 32'h0000_00EE, 32'h0000_00EE, 32'h0000_00FF, 32'h0, SPEC_RWS},
      '{"LLR", 16'h0128, 32'h0000_0100, 32'h0000_0100, 32'h0000_FFFF, 32'h0, SPEC_RWS},
      '{"ADAPT_RATE", 16'h012C, 32'h0000_00BD, 32'h0000_00BD, 32'h0000_00FF, 32'h0, SPEC_RWS},
      '{"ACQ_CD_SCAN", 16'h0240, 32'h0, 32'h0, 32'h0000_FFFF, 32'h0, SPEC_RO},
      '{"ACQ_TIMING", 16'h0244, 32'h0, 32'h0, 32'h0000_FFFF, 32'h0, SPEC_RO},
      '{"ACQ_CMA", 16'h0248, 32'h0, 32'h0, 32'h0000_FFFF, 32'h0, SPEC_RO},
      '{"ACQ_FOE", 16'h024C, 32'h0, 32'h0, 32'h0000_FFFF, 32'h0, SPEC_RO},
      '{"ACQ_FRAME", 16'h0250, 32'h0, 32'h0, 32'h0000_FFFF, 32'h0, SPEC_RO},
      '{"ACQ_DD", 16'h0254, 32'h0, 32'h0, 32'h0000_FFFF, 32'h0, SPEC_RO},
      '{"ACQ_TOTAL", 16'h0258, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SLIPS", 16'h0300, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"REINITS", 16'h0304, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"REACQS", 16'h0308, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"CLIPS", 16'h030C, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"LOCK_LOSSES", 16'h0310, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SAT_INGEST", 16'h0320, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SAT_CDCOMP", 16'h0324, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SAT_TIMING", 16'h0328, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SAT_MIMO", 16'h032C, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SAT_ADAPT", 16'h0330, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SAT_FOE", 16'h0334, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO},
      '{"SAT_CPR", 16'h0338, 32'h0, 32'h0, 32'hFFFF_FFFF, 32'h0, SPEC_RO}
  };
  foreach (spec[index]) spec_compare_header(spec[index]);

  configure_model();
  reset_dut(16);

  // reset values
  foreach (spec[index]) spec_expect_reset(spec[index]);
  for (int tap = 0; tap < NPOL * NPOL * NTAP; tap++)
    reg_expect(ADDR_TAP_BASE + 16'(4 * tap), (tap == 7 || tap == 3 * NTAP + 7) ? 32'h400 : 32'h0,
               32'hFFFF_FFFF, $sformatf("TAP[%0d] reset", tap));

  // writable registers read back, then restored
  foreach (spec[index]) begin
    logic [31:0] pattern;
    if (spec[index].access != SPEC_RW && spec[index].access != SPEC_RWS) continue;
    pattern = 32'h5A5A_A5A5;
    reg_write(spec[index].addr, pattern);
    reg_expect(spec[index].addr, pattern & spec[index].fields, 32'hFFFF_FFFF, spec[index].name);
    reg_write(spec[index].addr, spec_reset(spec[index]));
  end
  reg_write(ADDR_IRQ_MASK, 32'h0000_00FF);
  reg_expect(ADDR_IRQ_MASK, 32'h0000_00FF, 32'h0000_00FF, "IRQ_MASK");
  apb_write(ADDR_IRQ_MASK, 32'h0, error, 4'hF, 3'b111);
  if (error) tb_error("PPROT must be ignored");
  reg_expect(ADDR_IRQ_MASK, 32'h0, 32'h0000_00FF, "IRQ_MASK after a write with PPROT 7");

  // partial writes refused without effect
  reg_expect_error(1'b1, spec_entry(spec, "MODE").addr, 32'h0000_0001, 4'h1);
  spec_expect_reset(spec_entry(spec, "MODE"));

  // read-only
  read_only = '{
      ADDR_ID,
      ADDR_PARAM,
      ADDR_STATUS,
      ADDR_CD_IN_USE,
      ADDR_CD_SCAN_RESULT,
      ADDR_FOE_INC_MON,
      ADDR_SNR_X,
      ADDR_SNR_Y,
      ADDR_DGD,
      ADDR_CLKCTL,
      ADDR_SF_POS,
      ADDR_SLIPS,
      ADDR_REINITS,
      ADDR_REACQS,
      ADDR_CLIPS,
      ADDR_LOCK_LOSSES,
      ADDR_SAT_INGEST,
      ADDR_SAT_CDCOMP,
      ADDR_SAT_TIMING,
      ADDR_SAT_MIMO,
      ADDR_SAT_ADAPT,
      ADDR_SAT_FOE,
      ADDR_SAT_CPR,
      ADDR_SAT_DEMAP,
      ADDR_CAPTURE_BASE
  };
  foreach (read_only[index]) reg_expect_error(1'b1, read_only[index], 32'hFFFF_FFFF);
  spec_expect_reset(spec_entry(spec, "ID"));
  spec_expect_reset(spec_entry(spec, "PARAM"));

  // unmapped
  unmapped = '{
      16'h0018,
      16'h00FC,
      16'h0130,
      16'h01FC,
      16'h0220,
      16'h0314,
      16'h0340,
      16'h0400,
      16'h0FFC,
      16'h10F0,
      16'h2000,
      16'h7FFC
  };
  foreach (unmapped[index]) begin
    reg_expect_error(1'b0, unmapped[index]);
    reg_expect_error(1'b1, unmapped[index], 32'h1);
  end

  // commands read as zero, counters clear
  reg_write(ADDR_CMD, 32'h8);
  repeat (4) @(posedge clk);
  reg_expect(ADDR_CMD, 32'h0, 32'hFFFF_FFFF, "CMD after COUNTER_CLEAR");
  for (int index = 0; index < 8; index++)
    reg_expect(ADDR_SAT_INGEST + 16'(4 * index), 32'h0, 32'hFFFF_FFFF, $sformatf(
               "SAT counter %0d", index));
  reg_read(ADDR_STATUS, data);
  $display("[%0t] STATUS 0x%08h, %0d APB transfers", $time, data, apb_transfers);
  test_checked = apb_transfers > 100;
endtask

// Packs one signed value per lane (XI, XQ, YI, YQ) into the byte fields of DESKEW or IQSKEW
function automatic logic [31:0] lane_fields(input int xi, input int xq, input int yi, input int yq,
                                            input int width);
  logic [31:0] word;
  logic [ 7:0] mask;
  mask = 8'((1 << width) - 1);
  word = {8'(yq) & mask, 8'(yi) & mask, 8'(xq) & mask, 8'(xi) & mask};
  return word;
endfunction

// Scoreboard over a stretch of output without the pass checks of measure, for a link that is
// expected to be broken. Counts wrong bits, erasures and flag errors of every aligned beat.
task automatic probe_link(input longint clocks, output longint wrong, output longint checked);
  longint start;
  scoreboard_reset();
  aligned = 1'b0;
  sb_enable = 1'b1;
  start = cycle;
  while (cycle - start < clocks) @(posedge clk);
  sb_enable = 1'b0;
  aligned = 1'b0;
  wrong = bit_errors + known_errors + erasures + flag_errors + missing_tx;
  checked = beats_checked;
  $display(
      "[%0t] probe: %0d beats checked, %0d bit errors, %0d known errors, %0d erasures, %0d flag errors, %0d lock losses",
      $time, beats_checked, bit_errors, known_errors, erasures, flag_errors, lock_losses);
endtask

task automatic test_lane_skew();
  bit locked;
  longint wrong;
  longint checked;
  logic [31:0] deskew;

  // XQ late and YI early by 8 samples against XI
  kd_model_set("skew_xq", 8.0);
  kd_model_set("skew_yi", -8.0);
  deskew = lane_fields(0, -8, 8, 0, 5);
  configure_model();

  // uncompensated, the link must not come up clean at either tap position
  reset_dut(16);
  program_static();
  reg_expect(ADDR_DESKEW, 32'h0, 32'h1F1F_1F1F, "DESKEW uncompensated");
  for (int attempt = 0; attempt < 2; attempt++) begin
    if (attempt != 0) begin
      kd_model_set("tap_shift", real'(tap_shift + attempt));
      load_taps();
    end
    wait_lock(lock_wait, locked);
    wrong   = 0;
    checked = 0;
    if (locked) probe_link(SF_WORDS, wrong, checked);
    $display("[%0t] without DESKEW, tap shift %0d: %s, %0d beats checked, %0d wrong bits or flags",
             $time, tap_shift + attempt, locked ? "locked" : "no lock", checked, wrong);
    if (locked && checked != 0 && wrong == 0 && lock_losses == 0)
      tb_error("link clean without DESKEW, the skew has no effect");
  end

  // compensated from a fresh reset
  kd_model_set("tap_shift", real'(tap_shift));
  reset_dut(16);
  reg_write(ADDR_DESKEW, deskew);
  program_static();
  reg_expect(ADDR_DESKEW, deskew, 32'h1F1F_1F1F, "DESKEW");
  bring_up(locked);
  if (!locked) return;
  measure(SF_WORDS);
  expect_clean_link(SF_WORDS * P);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// BER at a moderate Es/N0 with erasures counted as half an error, and its Es/N0 in theory
task automatic ber_run(input string name, output real ber, output real esn0_equal);
  show_saturation($sformatf("at lock, %s", name));
  measure(4 * SF_WORDS);
  ber = data_bits != 0 ? (real'(bit_errors) + 0.5 * real'(erasures)) / real'(data_bits) : 1.0;
  esn0_equal = ber > 0.0 ? kd_model_esn0_for_ber(0, ber) : 99.0;
  $display("[%0t] %s: BER %0.4e (%0d errors, %0d erasures, %0d bits), theory Es/N0 %0.3f dB",
           $time, name, ber, bit_errors, erasures, data_bits, esn0_equal);
  if (flag_errors != 0) tb_error($sformatf("%s: %0d flag errors", name, flag_errors));
  if (lock_losses != 0) tb_error($sformatf("%s: %0d losses of lock", name, lock_losses));
endtask

task automatic set_iq_impairments(input bit on);
  kd_model_set("dc_xi", on ? 6.0 : 0.0);
  kd_model_set("dc_xq", on ? -4.0 : 0.0);
  kd_model_set("dc_yi", on ? 3.0 : 0.0);
  kd_model_set("dc_yq", on ? -7.0 : 0.0);
  kd_model_set("iq_gain_db", on ? 1.0 : 0.0);
  kd_model_set("iq_phase_deg", on ? 5.0 : 0.0);
  kd_model_set("skew_xq", on ? 0.25 : 0.0);
  kd_model_set("skew_yq", on ? -0.125 : 0.0);
endtask

// Fresh model start and reset with the same seed, IQSKEW set against the model's lane skews
task automatic iq_bring_up(input bit impaired, input real esn0, output bit locked);
  logic [31:0] iqskew;
  iqskew = impaired ? lane_fields(0, -16, 0, 8, 7) : 32'h0;
  set_iq_impairments(impaired);
  esn0_db = esn0;
  configure_model();
  reset_dut(16);
  reg_write(ADDR_IQSKEW, iqskew);
  program_static();
  reg_expect(ADDR_IQSKEW, iqskew, 32'h7F7F_7F7F, "IQSKEW");
  bring_up(locked);
endtask

task automatic test_iq_impairments();
  real penalty_limit_db = 0.5;  // Es/N0 penalty against the unimpaired run
  bit  locked;
  real moderate_db;
  real ber_reference;
  real ber_impaired;
  real esn0_reference;
  real esn0_impaired;

  moderate_db = kd_model_esn0_for_ber(0, 3.0e-4);

  // impaired at 30 dB, clean
  iq_bring_up(1'b1, 30.0, locked);
  if (!locked) return;
  measure(SF_WORDS);
  expect_clean_link(SF_WORDS * P);
  expect_no_saturation();

  // unimpaired and impaired at the same moderate Es/N0 and seed
  check_erasures = 1'b0;
  iq_bring_up(1'b0, moderate_db, locked);
  if (!locked) return;
  ber_run("unimpaired", ber_reference, esn0_reference);
  expect_no_saturation();
  iq_bring_up(1'b1, moderate_db, locked);
  if (!locked) return;
  ber_run("impaired", ber_impaired, esn0_impaired);
  $display(
      "RESULT iq_penalty_db=%0.3f limit=%0.1f (Es/N0 %0.3f dB, BER %0.4e unimpaired, %0.4e impaired)",
      esn0_reference - esn0_impaired, penalty_limit_db, moderate_db, ber_reference, ber_impaired);
  if (esn0_reference - esn0_impaired > penalty_limit_db)
    tb_error($sformatf(
             "impairments cost %0.3f dB, limit %0.1f dB",
             esn0_reference - esn0_impaired,
             penalty_limit_db
             ));
  expect_no_saturation();
  test_checked = data_bits > 0;
endtask

task automatic expect_saturation_zero(input string when);
  logic [31:0] count;
  for (int index = 0; index < 8; index++) begin
    reg_read(ADDR_SAT_INGEST + 16'(4 * index), count);
    if (count != 0) tb_error($sformatf("SAT counter %0d is %0d %s", index, count, when));
  end
endtask

// Polls STATUS until the LOS bit equals level, for at most limit clocks. Returns the access
// clock of the first read that showed it, or -1.
task automatic wait_los(input bit level, input longint limit, output longint seen);
  logic [31:0] status;
  longint start;
  start = cycle;
  seen  = -1;
  while (cycle - start < limit) begin
    reg_read(ADDR_STATUS, status);
    if (status[STATUS_LOS] == level) begin
      seen = cycle - 1;
      return;
    end
  end
endtask

task automatic test_zero_input();
  bit locked;
  logic [31:0] data;
  longint los_count;
  longint gap_start;
  longint gap_end;
  longint los_rise;
  longint los_fall;
  longint tags_in_start;
  longint tags_out_start;

  configure_model();
  reset_dut(16);
  reg_write(ADDR_IRQ_MASK, 32'h1);
  program_static();
  bring_up(locked);
  if (!locked) return;
  measure(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);

  reg_read(ADDR_LOS, data);
  los_count = longint'(data[31:16]);
  if (los_count == 0) los_count = 1;
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1 << STATUS_LOS, "STATUS.LOS before the gap");
  reg_expect(ADDR_IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS.LOS before the gap");
  if (irq !== 1'b0) tb_error("irq high before the gap");
  tags_in_start  = tags_in;
  tags_out_start = tags_out;

  // zeros for twice the qualification
  @(posedge clk);
  kd_model_set("blank", 1.0);
  gap_start = cycle + 1;  // first word the model makes from now on
  wait_los(1'b1, los_count + 200, los_rise);
  if (los_rise < 0) begin
    tb_error($sformatf("STATUS.LOS not set %0d clocks into the gap", los_count + 200));
  end else begin
    $display("[%0t] LOS set at clock %0d, %0d clocks into the gap (COUNT %0d)", $time, los_rise,
             los_rise - gap_start, los_count);
    if (los_rise - gap_start < los_count)
      tb_error($sformatf(
               "LOS set after %0d zero words, COUNT is %0d", los_rise - gap_start, los_count));
  end
  reg_expect(ADDR_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.LOS in the gap");
  if (irq !== 1'b1) tb_error("irq low with LOS set and unmasked");
  expect_saturation_zero("in the gap");
  while (cycle < gap_start + 2 * los_count) @(posedge clk);
  reg_expect(ADDR_STATUS, 32'h1 << STATUS_LOS, 32'h1 << STATUS_LOS, "STATUS.LOS at the gap end");

  // signal back, no reset
  @(posedge clk);
  kd_model_set("blank", 0.0);
  gap_end = cycle + 1;
  $display("[%0t] zero words from clock %0d to %0d", $time, gap_start, gap_end - 1);
  wait_los(1'b0, los_count + 200, los_fall);
  if (los_fall < 0)
    tb_error($sformatf("STATUS.LOS still set %0d clocks after the return", los_count + 200));
  else
    $display(
        "[%0t] LOS cleared at clock %0d, %0d clocks after the return",
        $time,
        los_fall,
        los_fall - gap_end
    );
  reg_write(ADDR_IRQ_STATUS, 32'h1);
  reg_expect(ADDR_IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS.LOS cleared after the return");
  if (irq !== 1'b0) tb_error("irq still high after the clear");
  expect_saturation_zero("after the return");

  // every tag of the gap out once, checked for latency by the monitor
  repeat (LATENCY + 2) @(posedge clk);
  $display("[%0t] tags over the gap: %0d in, %0d out", $time, tags_in - tags_in_start,
           tags_out - tags_out_start);
  if (tags_in - tags_in_start == 0) tb_error("no tag entered over the gap");

  // relock without reset
  wait_lock(lock_wait, locked);
  if (!locked) begin
    tb_error("no lock after the signal returned");
    return;
  end
  $display("[%0t] locked again at clock %0d", $time, cycle);
  measure(SF_WORDS);
  expect_clean_link(SF_WORDS * P);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1 << STATUS_LOS, "STATUS.LOS at the end");
  expect_no_saturation();
  test_checked = los_rise >= 0 && los_fall >= 0;
endtask

task automatic test_timing_lock_time();
  longint bound = 512;
  logic [31:0] status;
  longint release_clock;
  longint first_read;
  longint rise;
  bit drop;

  configure_model();
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  release_clock = cycle;  // first clock with rst_n high
  reg_expect(ADDR_TIMING, {24'h0, TIMING_KI_SHIFT_RESET, TIMING_KP_SHIFT_RESET}, 32'h0000_00FF,
             "TIMING reset value");

  // poll back to back, every read is three clocks
  first_read = -1;
  rise = -1;
  drop = 1'b0;
  while (cycle - release_clock < 2 * bound) begin
    reg_read(ADDR_STATUS, status);
    if (first_read < 0) begin
      first_read = cycle - 1;
      if (status[STATUS_TIMING_LOCKED])
        tb_error(
            $sformatf(
            "TIMING_LOCKED already set %0d clocks after the release", first_read - release_clock));
    end
    if (rise < 0 && status[STATUS_TIMING_LOCKED]) rise = cycle - 1;
    else if (rise >= 0 && !status[STATUS_TIMING_LOCKED] && !drop) begin
      drop = 1'b1;
      tb_error($sformatf("TIMING_LOCKED fell at clock %0d after rising", cycle - 1 - release_clock
               ));
    end
  end

  if (rise < 0) begin
    tb_error($sformatf("TIMING_LOCKED not set %0d clocks after the release", cycle - release_clock
             ));
    return;
  end
  $display("RESULT timing_lock_clocks=%0d bound=%0d (first read at %0d, polled every 3 clocks)",
           rise - release_clock, bound, first_read - release_clock);
  if (rise - release_clock > bound)
    tb_error(
        $sformatf(
        "TIMING_LOCKED set %0d clocks after the release, bound %0d", rise - release_clock, bound));
  test_checked = 1'b1;
endtask

// MAIN
initial begin
  real wall_end;
  rst_n = 1'b0;
  adc_valid = 1'b0;
  adc_tag = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  pprot = '0;

  if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_qpsk";
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("mimo_shift=%d", mimo_shift));
  void'($value$plusargs("tap_shift=%d", tap_shift));
  void'($value$plusargs("tap_design=%d", tap_design));
  void'($value$plusargs("esn0=%f", esn0_db));
  void'($value$plusargs("seq_enable=%d", seq_enable));
  void'($value$plusargs("max_cycles=%d", max_cycles));
  trace = $test$plusargs("trace");
  if (!$value$plusargs("beats=%d", measure_beats)) measure_beats = 2 * SF_WORDS;
  tag_lfsr = 32'h1 + 32'(seed) * 32'h9E37_79B9;
  if (tag_lfsr == 0) tag_lfsr = 32'h1;

  // Power up with rst_n high, then assert it before the first edge, so that every
  // asynchronous reset sees a falling edge. Data registers keep their power-up state.
  rst_n = 1'b1;
  #100 rst_n = 1'b0;

  $display("test %s, seed %0d, P %0d, latency %0d", test_name, seed, P, LATENCY);
  wall_start = kd_model_wall_seconds();

  case (test_name)
    "smoke_qpsk": begin
      mode_16qam = 1'b0;
      test_smoke();
    end
    "smoke_16qam": begin
      mode_16qam = 1'b1;
      test_smoke();
    end
    "cd_qpsk": test_cd_qpsk();
    "ber_16qam": test_ber_16qam();
    "reset_mid_traffic": test_reset_mid_traffic();
    "random_init": test_random_init();
    "invalid_words": test_invalid_words();
    "commit_in_flight": test_commit_in_flight();
    "apb_regs": test_apb_regs();
    "lane_skew": test_lane_skew();
    "iq_impairments": test_iq_impairments();
    "zero_input": test_zero_input();
    "timing_lock_time": test_timing_lock_time();
    "accuracy": test_accuracy();
    "accuracy_adapt": test_accuracy_adapt();
    default: begin
      bit found;
      run_carrier_test(test_name, found);
      if (!found) run_acq_test(test_name, found);
      if (!found) run_seed_test(test_name, found);
      if (!found) run_lock_test(test_name, found);
      if (!found) tb_error($sformatf("unknown test %s", test_name));
    end
  endcase

  repeat (LATENCY + 8) @(posedge clk);
  lock_check_finish();
  wall_end = kd_model_wall_seconds();
  $display("simulated %0d clocks in %0.1f s, %0.1f clocks per second", cycle,
           wall_end - wall_start, real'(cycle) / (wall_end - wall_start + 1e-9));
  $display("tags in %0d, out %0d, TVALID checks %0d, errors %0d", tags_in, tags_out, tvalid_checks,
           error_count);
  if (tags_out == 0) tb_error("no tag came out");
  if (tvalid_checks == 0) tb_error("no TVALID check ran");
  if (!test_checked) tb_error("the test did not reach its own checks");
  if (error_count != 0) $fatal(1, "TEST FAILED: %s, %0d errors", test_name, error_count);
  $display("TEST PASSED");
  $finish;
end
