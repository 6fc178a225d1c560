// CARRIER TESTS
// Frequency offset, phase slips, SNR estimate and LLR scale.

localparam logic [31:0] MODE_FOE_TRACK = 32'h0000_0020;
localparam logic [31:0] MODE_LLR_AUTO = 32'h0000_0080;
localparam logic [31:0] MODE_CD_SCAN = 32'h0000_0004;
localparam int IRQ_LOCK_LOST_BIT = 1;
localparam int IRQ_LOCK_GAINED_BIT = 2;
localparam int IRQ_SLIP_BIT = 5;
localparam real NCO_TURN = 16777216.0;
localparam real TWO_PI = 6.28318530717958647692;

// Offsets are given at the full rate. At P = 16 the symbol rate is one eighth, so the model
// gets one eighth of the offset and the rotation per symbol is the same as at P = 128.
function automatic real offset_hz(input real full_rate_ghz);
  return full_rate_ghz * 1.0e9 * real'(P) / 128.0;
endfunction

function automatic real increment_of(input real radians_per_symbol);
  return radians_per_symbol / TWO_PI * NCO_TURN;
endfunction

function automatic real signed_field(input logic [31:0] word, input int width);
  return real'(int'(word << (32 - width)) >>> (32 - width));
endfunction

logic [31:0] foe_loop_word = {24'h0, FOE_KI_SHIFT_RESET, FOE_KP_SHIFT_RESET};

// The static bring-up with extra MODE bits in the same commit, so frequency tracking and the
// automatic scale are in force before the first frame confirmation.
task automatic carrier_program(input logic [31:0] extra_mode);
  reg_write(ADDR_MODE, mode_word() | extra_mode);
  reg_write(ADDR_FOE_LOOP, foe_loop_word);
  reg_write(ADDR_CD, 32'(int'(cd_ps_nm)) & 32'h0000_FFFF);
  reg_write(ADDR_LLR, llr_scale_word);
  load_taps();
  reg_write(ADDR_CMD, 32'h1);
  wait_commit_done();
  reg_expect(ADDR_MODE, mode_word() | extra_mode, 32'h0000_0FFF, "MODE");
endtask

task automatic carrier_bring_up(input logic [31:0] extra_mode, output bit locked);
  configure_model();
  reset_dut(16);
  carrier_program(extra_mode);
  bring_up(locked);
endtask

task automatic read_counter(input logic [15:0] addr, output longint value);
  logic [31:0] data;
  reg_read(addr, data);
  value = longint'(data);
endtask

// FREQUENCY OFFSET
// FOE_INC_MON in rad per symbol, and its error against the channel offset
task automatic read_increment(output real in_use);
  logic [31:0] data;
  reg_read(ADDR_FOE_INC_MON, data);
  in_use = signed_field(data, NCO_W) * TWO_PI / NCO_TURN;
endtask

task automatic increment_error(output real error);
  real in_use;
  read_increment(in_use);
  error = in_use - kd_model_get("fo_rad");
endtask

// The floor steps of the FOE estimator hold the loop about 4,500 NCO steps (1.7e-3 rad per
// symbol) below the offset, so the limit is 3e-3 rad per symbol, about 23 MHz at the full rate.
real inc_tolerance = 3.0e-3;
real inc_worst;
longint inc_samples;
bit inc_sampling;

task automatic sample_increment(input longint every);
  real error;
  real in_use;
  inc_worst   = 0.0;
  inc_samples = 0;
  while (inc_sampling) begin
    repeat (every) @(posedge clk);
    if (!inc_sampling) break;
    read_increment(in_use);
    error = in_use - kd_model_get("fo_rad");
    inc_samples++;
    if (error < 0.0) error = -error;
    if (error > inc_worst) inc_worst = error;
    if (trace || error > inc_tolerance)
      $display("[%0t] FOE_INC_MON %0.5f rad/symbol, channel %0.5f, error %0.5f", $time, in_use,
               kd_model_get("fo_rad"), in_use - kd_model_get("fo_rad"));
  end
endtask

task automatic measure_tracking(input longint beats);
  inc_sampling = 1'b1;
  fork
    sample_increment(256);
    begin
      measure(beats);
      inc_sampling = 1'b0;
    end
  join
  $display("[%0t] increment checked %0d times, worst error %0.5f rad/symbol, limit %0.5f", $time,
           inc_samples, inc_worst, inc_tolerance);
  if (inc_samples == 0) tb_error("FOE_INC_MON never sampled");
  if (inc_worst > inc_tolerance)
    tb_error($sformatf(
             "FOE_INC_MON off by %0.5f rad/symbol, limit %0.5f", inc_worst, inc_tolerance));
endtask

task automatic expect_no_slips(input string when);
  longint slips;
  read_counter(ADDR_SLIPS, slips);
  if (slips != 0) tb_error($sformatf("SLIPS is %0d %s", slips, when));
endtask

task automatic test_foe_offset();
  bit locked;
  real full_ghz;
  real error;
  real in_use;
  if (!$value$plusargs("fo_ghz=%f", full_ghz)) full_ghz = 2.5;
  kd_model_set("fo_hz", offset_hz(full_ghz));
  $display("offset %0.3f GHz at the full rate, %0.4f rad per symbol, %0.0f NCO steps", full_ghz,
           TWO_PI * offset_hz(full_ghz) / (real'(P) * 384.0e6),
           increment_of(TWO_PI * offset_hz(full_ghz) / (real'(P) * 384.0e6)));

  carrier_bring_up(MODE_FOE_TRACK, locked);
  if (!locked) return;
  read_increment(in_use);
  error = in_use - kd_model_get("fo_rad");
  $display("RESULT foe_at_lock=%0.5f channel=%0.5f error=%0.5f rad/symbol", in_use,
           kd_model_get("fo_rad"), error);
  if (error > inc_tolerance || error < -inc_tolerance)
    tb_error($sformatf("coarse offset not loaded, FOE_INC_MON %0.5f rad/symbol", in_use));

  measure_tracking(measure_beats);
  expect_clean_link(measure_beats * P);
  expect_no_slips("with a constant offset");
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// From -2.5 to +2.5 GHz after lock at KI_SHIFT 8. The sweep integrator of the loop removes the
// standing lag of 2^KI_SHIFT times the sweep per word, but the kd_foe note puts the error peak
// after the start of a sweep at about 0.65 of that lag. FOE_INC_MON shows the increment of the
// word leaving kd_foe, which the channel sampled INPUT_TO_MIMO_OUT + FOE_DEPTH clocks before the
// read, so the sweep over those clocks adds to it.
localparam int FOE_SWEEP_KI_SHIFT = 8;
localparam real FOE_SWEEP_PEAK = 0.65;
localparam int FOE_MONITOR_AGE = INPUT_TO_MIMO_OUT + FOE_DEPTH;

task automatic test_foe_sweep();
  bit locked;
  real start_ghz = -2.5;
  real end_ghz = 2.5;
  longint sweep_words;
  real rate;
  real lag;
  if (!$value$plusargs("sweep_words=%d", sweep_words)) sweep_words = 12 * SF_WORDS;
  rate = (offset_hz(end_ghz) - offset_hz(start_ghz)) / (real'(sweep_words) / 384.0e6);
  lag = TWO_PI * (offset_hz(end_ghz) - offset_hz(start_ghz)) / (real'(P) * 384.0e6) /
      real'(sweep_words) * (FOE_SWEEP_PEAK * real'(1 << FOE_SWEEP_KI_SHIFT) + real'(FOE_MONITOR_AGE));
  foe_loop_word = {24'h0, 4'(FOE_SWEEP_KI_SHIFT), FOE_KP_SHIFT_RESET};
  kd_model_set("fo_hz", offset_hz(start_ghz));
  carrier_bring_up(MODE_FOE_TRACK, locked);
  if (!locked) return;
  measure_tracking(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);

  $display("[%0t] sweep from %0.2f to %0.2f GHz over %0d clocks, %0.3e Hz/s in the model, lag %0.4f rad/symbol",
           $time, start_ghz, end_ghz, sweep_words, rate, lag);
  inc_tolerance = lag + 3.0e-3;
  kd_model_set("fo_rate_hz_s", rate);
  fork
    begin
      repeat (sweep_words) @(posedge clk);
      kd_model_set("fo_hz", offset_hz(end_ghz));
      kd_model_set("fo_rate_hz_s", 0.0);
    end
    measure_tracking(sweep_words + SF_WORDS / 2);
  join
  $display("RESULT foe_sweep_worst_error=%0.5f rad/symbol (lag %0.5f), %0d bit errors, %0d lock losses",
           inc_worst, lag, bit_errors, lock_losses);
  expect_clean_link(sweep_words * P);
  expect_no_slips("over the sweep");
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// PHASE SLIPS
// A quarter turn within one symbol looks the same to the phase search before and after it, so
// the unwrap cannot follow and the output turns by a quarter. The pilots must find and undo it.
localparam int SLIP_TURNED_MAX = 143;
localparam int SLIP_TURNED_TRAINING = 399;

longint error_first;
longint error_last;

// The monitor checks one beat at the rising edge before this falling edge, so the count read
// here is settled and the beat's own first and last wrong symbol go with it. The range is kept
// per symbol, not per beat, because a beat at P = 128 spans two pilots.
task automatic watch_errors(input longint clocks);
  longint seen_errors;
  seen_errors = bit_errors + known_errors;
  repeat (clocks) begin
    @(negedge clk);
    if (aligned && bit_errors + known_errors != seen_errors) begin
      if (error_first < 0) error_first = beat_error_first;
      error_last  = beat_error_last;
      seen_errors = bit_errors + known_errors;
    end
  end
endtask

// nth pilot after a symbol, as a transmitted index
function automatic longint pilot_after(input longint symbol, input int nth);
  int found;
  found = 0;
  for (longint index = symbol + 1; index < symbol + 3 * SF_SYMBOLS; index++) begin
    int pos;
    pos = kd_model_tx_pos(index);
    if (pos >= TRAIN_LEN && pos % PILOT_SPACING == 0) begin
      found++;
      if (found == nth) return index;
    end
  end
  return -1;
endfunction

// Last symbol of the phase-search block that holds a transmitted symbol. Output lane j belongs
// to block j / BLOCK, and lane 0 of the aligned beats is align_base + k P.
function automatic longint block_last(input longint symbol);
  return align_base + ((symbol - align_base) / BLOCK) * BLOCK + BLOCK - 1;
endfunction

// The kd_cpr note corrects a slip from the first block after the block of the second pilot that
// sees it, so at most 143 symbols leave turned, or 399 when the training lies between. The burst
// turns the symbol burst_delay after the model's last sample in part and every later symbol in
// full, so the first pilot after that symbol is the first one that surely sees it.
// At P = 128 a word holds two pilot spacings and a superframe a whole number of words, so the
// symbol after the model's last sample is nearly always a pilot. The burst therefore waits for
// the word before its place (position modulo period) and is delayed within that word to land on
// it, which sets its distance from the next pilot at every P.
localparam int SLIP_AFTER_PILOT = SF_SYMBOLS - PILOT_SPACING + BLOCK;
localparam int SLIP_PLACES[3] = '{1, 24, 47};  // symbols after a pilot

task automatic slip_burst(input int index, input real quarter_turns, input int period,
                          input int place);
  longint burst_symbol;
  longint due;
  longint bound;
  longint slips_before;
  longint slips_after;
  int delay;
  read_counter(ADDR_SLIPS, slips_before);
  do begin
    @(posedge clk);
    delay = (place - kd_model_tx_pos(longint'($ceil(kd_model_get("t")))) % period + period) %
        period;
  end while (delay >= P);
  kd_model_set("burst_symbols", 1.0);
  kd_model_set("burst_delay", real'(delay));
  kd_model_set("burst_rad", quarter_turns * TWO_PI / 4.0);
  burst_symbol = longint'($ceil(kd_model_get("t"))) + delay;
  due = block_last(pilot_after(burst_symbol, 2));
  bound = kd_model_tx_pos(burst_symbol) >= SF_SYMBOLS - PILOT_SPACING ||
      kd_model_tx_pos(burst_symbol) < TRAIN_LEN ? SLIP_TURNED_TRAINING : SLIP_TURNED_MAX;
  error_first = -1;
  error_last = -1;
  watch_errors(LATENCY + 2 * SF_WORDS + 400);
  read_counter(ADDR_SLIPS, slips_after);

  $display(
      "RESULT slip burst=%0.1f quarter turns at symbol %0d (superframe position %0d): errors from %0d to %0d, correction due after %0d, SLIPS %0d -> %0d",
      quarter_turns, burst_symbol, kd_model_tx_pos(burst_symbol), error_first, error_last, due,
      slips_before, slips_after);
  if (due - burst_symbol > bound)
    tb_error($sformatf("burst %0d: %0d symbols turned before the correction, over the note's %0d",
                       index, due - burst_symbol, bound));
  if (lock_losses != 0) tb_error($sformatf("burst %0d: lock lost", index));
  if (error_first < 0) tb_error($sformatf("burst %0d: no bit error, the burst did not slip", index));
  else if (error_first < burst_symbol - CPR_WINDOW)
    tb_error($sformatf("burst %0d: errors start at %0d, before the burst", index, error_first));
  if (error_last > due)
    tb_error($sformatf("burst %0d: errors up to symbol %0d, correction due after %0d", index,
                       error_last, due));
  if (slips_after - slips_before != NPOL)
    tb_error($sformatf("burst %0d: SLIPS rose by %0d, expected %0d (one per polarization)", index,
                       slips_after - slips_before, NPOL));
  if (flag_errors != 0) tb_error($sformatf("burst %0d: %0d flag errors", index, flag_errors));
endtask

task automatic slip_align();
  scoreboard_reset();
  aligned = 1'b0;
  sb_enable = 1'b1;
  while (!aligned) @(posedge clk);
endtask

// Three bursts at different distances from the next pilot, then one after the last pilot of a
// superframe, whose correction waits across the training.
task automatic test_phase_slip();
  bit locked;
  real turns[3] = '{1.0, -1.0, 2.0};
  logic [31:0] irq_status;

  carrier_bring_up(32'h0, locked);
  if (!locked) return;
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  measure(SF_WORDS / 4);
  expect_clean_link(SF_WORDS / 4 * P);
  expect_no_slips("before the bursts");

  check_erasures = 1'b0;
  foreach (turns[index]) begin
    slip_align();
    repeat (50 + 37 * index) @(posedge clk);
    slip_burst(index, turns[index], PILOT_SPACING, SLIP_PLACES[index]);
    sb_enable = 1'b0;
  end

  slip_align();
  slip_burst(3, 1.0, SF_SYMBOLS, SLIP_AFTER_PILOT);
  sb_enable = 1'b0;

  reg_read(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_SLIP_BIT]) tb_error("IRQ_STATUS.SLIP not set after corrected slips");
  check_erasures = 1'b1;
  measure(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// SNR ESTIMATE
// SNR_X and SNR_Y are linear in Q10.6. Against the channel Es/N0 a reading may lie 2.0 dB below
// (the estimate counts the equalizer's ISI as noise) and 0.8 dB above.
localparam real SNR_LOW_DB = 2.0;
localparam real SNR_HIGH_DB = 0.8;

function automatic real snr_db(input logic [31:0] word);
  if (word[15:0] == 0) return -99.0;
  return 10.0 * $log10(real'(word[15:0]) / 64.0);
endfunction

// The estimates behind a reading, from the pilot sums that kd_frame hands to its noise pipeline:
// the corner noise alone, four times the radial noise alone, and the W of the reading. Each is
// averaged in dB over the superframes that a sweep point collects.
localparam int PILOT_KINDS = 3;

real pilot_db_sum[PILOT_KINDS][NPOL];
int pilot_db_count;

function automatic real pilot_db(input real signal, input real noise);
  if (signal <= 0.0) return -99.0;
  if (noise <= 0.0) return 99.0;
  return 10.0 * $log10((mode_16qam ? 5.0 / 9.0 : 1.0) * signal / noise);
endfunction

always @(posedge clk) begin
  if (dut.u_frame.noise_start) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      real corner;
      real magnitude;
      real energy;
      real corner_noise;
      real radial_noise;
      real noise;
      corner = real'(dut.u_frame.known_corner[pol]);
      magnitude = real'(dut.u_frame.known_magnitude[pol]);
      energy = real'(dut.u_frame.known_energy[pol]);
      corner_noise = 2.0 * NPILOT * energy - corner * corner;
      radial_noise = 4.0 * (NPILOT * energy - magnitude * magnitude);
      noise = corner_noise < 1.125 * radial_noise ? corner_noise : 1.125 * radial_noise;
      pilot_db_sum[0][pol] <= pilot_db_sum[0][pol] + pilot_db(corner * corner, corner_noise);
      pilot_db_sum[1][pol] <= pilot_db_sum[1][pol] + pilot_db(2.0 * NPILOT * energy - radial_noise,
                                                              radial_noise);
      pilot_db_sum[2][pol] <= pilot_db_sum[2][pol] + pilot_db(2.0 * NPILOT * energy - noise, noise);
    end
    pilot_db_count <= pilot_db_count + 1;
  end
end

// A measurement over superframe n takes effect at the start of superframe n + 2, so a change of
// the channel shows in full four superframes later.
task automatic snr_sweep(input string name);
  bit locked;
  real points[5] = '{20.0, 17.0, 14.0, 11.0, 8.0};
  real time_start;
  longint clock_start;
  esn0_db = points[0];
  carrier_bring_up(32'h0, locked);
  if (!locked) return;
  time_start = kd_model_get("t");
  clock_start = cycle;
  foreach (points[index]) begin
    logic [31:0] snr_x;
    logic [31:0] snr_y;
    real db[NPOL];
    kd_model_set("esn0_db", points[index]);
    repeat (SF_WORDS) @(posedge clk);
    pilot_db_sum = '{default: 0.0};
    pilot_db_count = 0;
    repeat (3 * SF_WORDS) @(posedge clk);
    reg_read(ADDR_SNR_X, snr_x);
    reg_read(ADDR_SNR_Y, snr_y);
    db[0] = snr_db(snr_x);
    db[1] = snr_db(snr_y);
    $display("RESULT snr %s esn0=%0.1f dB SNR_X=0x%04h (%0.2f dB) SNR_Y=0x%04h (%0.2f dB) sampling drift %0.3f symbols",
             name, points[index], snr_x[15:0], db[0], snr_y[15:0], db[1],
             kd_model_get("t") - time_start - real'((cycle - clock_start) * P));
    if (pilot_db_count > 0)
      $display("RESULT snr %s esn0=%0.1f dB pilots of %0d superframes, outputs 0 and 1: corner %0.2f %0.2f, radial %0.2f %0.2f, W %0.2f %0.2f dB",
               name, points[index], pilot_db_count,
               pilot_db_sum[0][0] / pilot_db_count, pilot_db_sum[0][1] / pilot_db_count,
               pilot_db_sum[1][0] / pilot_db_count, pilot_db_sum[1][1] / pilot_db_count,
               pilot_db_sum[2][0] / pilot_db_count, pilot_db_sum[2][1] / pilot_db_count);
    for (int pol = 0; pol < NPOL; pol++)
      if (db[pol] < points[index] - SNR_LOW_DB || db[pol] > points[index] + SNR_HIGH_DB)
        tb_error($sformatf(
                 "%s: SNR_%s reads %0.2f dB at Es/N0 %0.1f dB, allowed -%0.1f to +%0.1f dB",
                 name,
                 pol == 0 ? "X" : "Y",
                 db[pol],
                 points[index],
                 SNR_LOW_DB,
                 SNR_HIGH_DB
                 ));
    if (!out_locked) tb_error($sformatf("%s: lock lost at %0.1f dB", name, points[index]));
  end
endtask

task automatic test_snr_estimate();
  mode_16qam = 1'b0;
  snr_sweep("QPSK");
  mode_16qam = 1'b1;
  snr_sweep("16QAM");
  test_checked = 1'b1;
endtask

// LLR SCALE
// With the automatic scale one QPSK LLR step is one nat for the noise that kd_frame measured.
// Max-log is exact in QPSK, so among the bits that show |v| the fraction decided wrongly must be
// 1 / (1 + exp(|v|)) if the measured noise is the real one.
localparam int LLR_BINS = 32;
localparam real LLR_STEPS_PER_NAT = 1.0;
localparam real LLR_TOLERANCE = 1.25;  // about 1 dB of noise variance either way

longint llr_right[LLR_BINS];
longint llr_wrong[LLR_BINS];
real llr_sum[LLR_BINS];
real llr_signed_sum[NPOL];  // LLR times the sign of the bit sent, erasures included
longint llr_count[NPOL];

function automatic real normal_cdf(input real x);
  // Abramowitz and Stegun 7.1.26 on erf, error below 1.5e-7
  real t;
  real z;
  real erf_value;
  z = x / $sqrt(2.0);
  t = 1.0 / (1.0 + 0.3275911 * (z < 0.0 ? -z : z));
  erf_value = 1.0 - t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 +
      t * 1.061405429)))) * $exp(-z * z);
  return z < 0.0 ? 0.5 * (1.0 - erf_value) : 0.5 * (1.0 + erf_value);
endfunction

// Mean of the 6-bit LLR for a QPSK bit whose LLR in nats is N(2 rho, 4 rho), rounded half away
// from zero and clipped to 31
function automatic real expected_llr_mean(input real rho);
  real mean;
  real sigma;
  real total;
  mean  = 2.0 * rho;
  sigma = 2.0 * $sqrt(rho);
  total = 31.0 * (1.0 - normal_cdf((30.5 - mean) / sigma)) -
      31.0 * normal_cdf((-30.5 - mean) / sigma);
  for (int value = -30; value <= 30; value++) begin
    real low;
    real high;
    if (value == 0) continue;
    low = real'(value) - 0.5;
    high = low + 1.0;
    total += real'(value) * (normal_cdf((high - mean) / sigma) - normal_cdf((low - mean) / sigma));
  end
  return total;
endfunction

task automatic collect_llrs(input longint clocks);
  for (int bin = 0; bin < LLR_BINS; bin++) begin
    llr_right[bin] = 0;
    llr_wrong[bin] = 0;
    llr_sum[bin]   = 0.0;
  end
  llr_signed_sum = '{0.0, 0.0};
  llr_count = '{0, 0};
  repeat (clocks) begin
    longint clock;
    @(negedge clk);
    clock = cycle - 1;
    if (!aligned || !m_axis_tvalid || !m_axis_tuser[LOCK_BIT]) continue;
    for (int lane = 0; lane < P; lane++) begin
      longint index;
      index = align_base + (clock - align_clock) * P + lane;
      if (pos_known(kd_model_tx_pos(index))) continue;
      for (int pol = 0; pol < NPOL; pol++) begin
        int sent;
        sent = kd_model_tx_bits(pol, index);
        if (sent < 0) continue;
        for (int slot = 0; slot < 2; slot++) begin
          int value;
          int magnitude;
          value = int'(llr_at(pol, lane, slot));
          llr_signed_sum[pol] += sent[slot] ? -real'(value) : real'(value);
          llr_count[pol]++;
          if (value == 0) continue;
          magnitude = value < 0 ? -value : value;
          if (magnitude >= LLR_BINS) continue;
          if ((value < 0) == sent[slot]) llr_right[magnitude]++;
          else llr_wrong[magnitude]++;
          llr_sum[magnitude] += real'(magnitude);
        end
      end
    end
  end
endtask

task automatic test_llr_auto();
  bit locked;
  real steps_per_nat;
  real slope_num;
  real slope_den;
  real slope;
  longint wrong_total;
  logic [31:0] snr_start[NPOL];
  logic [31:0] snr_end[NPOL];
  esn0_db = 8.0;
  carrier_bring_up(MODE_LLR_AUTO, locked);
  if (!locked) return;

  // the first estimate after lock takes effect four superframes on
  repeat (4 * SF_WORDS) @(posedge clk);
  reg_read(ADDR_SNR_X, snr_start[0]);
  reg_read(ADDR_SNR_Y, snr_start[1]);
  scoreboard_reset();
  aligned   = 1'b0;
  sb_enable = 1'b1;
  while (!aligned) @(posedge clk);
  collect_llrs(4 * SF_WORDS);
  sb_enable = 1'b0;
  reg_read(ADDR_SNR_X, snr_end[0]);
  reg_read(ADDR_SNR_Y, snr_end[1]);

  // mean LLR against the distribution that the measured SNR predicts
  for (int pol = 0; pol < NPOL; pol++) begin
    real rho;
    real expected;
    real seen;
    rho = (real'(snr_start[pol][15:0]) + real'(snr_end[pol][15:0])) / 128.0;
    expected = expected_llr_mean(rho);
    seen = llr_count[pol] != 0 ? llr_signed_sum[pol] / real'(llr_count[pol]) : 0.0;
    $display("RESULT llr_mean pol %0d: %0.3f, expected %0.3f for the measured SNR %0.2f dB (%0d bits)",
             pol, seen, expected, 10.0 * $log10(rho + 1.0e-9), llr_count[pol]);
    if (llr_count[pol] == 0 || rho <= 0.0 || seen > 1.12 * expected || seen < expected / 1.12)
      tb_error($sformatf("pol %0d: mean LLR %0.3f, expected %0.3f within 12 %%", pol, seen,
                         expected));
  end

  // Least-squares slope through the origin of the measured log ratio against |v|, on bins
  // with at least 40 wrong decisions, which is about 0.16 nats of counting error per bin.
  steps_per_nat = LLR_STEPS_PER_NAT;
  slope_num = 0.0;
  slope_den = 0.0;
  wrong_total = 0;
  for (int bin = 1; bin < LLR_BINS - 1; bin++) begin
    real measured;
    real nats;
    wrong_total += llr_wrong[bin];
    if (llr_wrong[bin] < 40 || llr_right[bin] < 40) continue;
    measured = $ln(real'(llr_right[bin]) / real'(llr_wrong[bin]));
    nats = real'(bin) / steps_per_nat;
    $display("RESULT llr |v|=%0d: %0d right, %0d wrong, log ratio %0.3f, theory %0.3f nats", bin,
             llr_right[bin], llr_wrong[bin], measured, nats);
    slope_num += measured * nats;
    slope_den += nats * nats;
  end
  if (slope_den == 0.0) begin
    tb_error($sformatf("too few wrong decisions to check the LLR scale (%0d)", wrong_total));
    return;
  end
  slope = slope_num / slope_den;
  $display("RESULT llr_calibration=%0.3f (1.0 is exact, limit %0.3f to %0.3f)", slope,
           1.0 / LLR_TOLERANCE, LLR_TOLERANCE);
  if (slope > LLR_TOLERANCE || slope < 1.0 / LLR_TOLERANCE)
    tb_error($sformatf("LLRs are %0.3f times the true log-likelihood ratio", slope));
  test_checked = 1'b1;
endtask

// LOW SNR
// The link is judged in windows of window_clocks output clocks. A window is wrong when either
// polarization shows an error rate above 0.1, which a slip corrected at the pilots cannot cause
// (at most 399 symbols turned in a window of 8,192). Wrong windows on a locked link are allowed
// only as the lead-up to a loss of lock, which the pilot check of kd_frame declares within three
// groups of 64 pilots (12,288 symbols) of the link going wrong. A run of wrong windows that
// outlasts that, or that ends without a loss of lock, is a locked link that delivered wrong
// bits. One window more is allowed, because a window that goes wrong in its middle may stay
// under the rate and the groups close on whole words.
localparam real WRONG_WINDOW_RATE = 0.1;
localparam int LOSS_BOUND_SYMBOLS = 3 * 64 * PILOT_SPACING;

int wrong_windows_total;
int wrong_runs;
int wrong_run_longest;
int wrong_locked_faults;
longint windows_seen;
longint windows_after_loss;
longint good_windows_at_end;

task automatic observe_link(input string name, input longint clocks, input longint window_clocks);
  longint window_errors[NPOL];
  longint window_bits;
  longint window_losses;
  longint window;
  int run;
  int run_limit;
  real time_start;
  longint clock_start;
  scoreboard_reset();
  aligned = 1'b0;
  sb_enable = 1'b1;
  wrong_windows_total = 0;
  wrong_runs = 0;
  wrong_run_longest = 0;
  wrong_locked_faults = 0;
  windows_seen = 0;
  windows_after_loss = 0;
  good_windows_at_end = 0;
  run = 0;
  run_limit = int'((LOSS_BOUND_SYMBOLS + window_clocks * P - 1) / (window_clocks * P)) + 1;
  window = 0;
  time_start = kd_model_get("t");
  clock_start = cycle;

  // a run still open at the planned end is followed until it resolves
  while (window < clocks / window_clocks || (run > 0 && run <= run_limit)) begin
    bit wrong;
    window_errors = pol_errors;
    window_bits   = data_bits;
    window_losses = lock_losses;
    repeat (window_clocks) @(posedge clk);
    window++;
    if (lock_losses != window_losses) begin
      if (run > 0)
        $display("[%0t] %s: lock lost after %0d wrong windows", $time, name, run);
      run = 0;
      good_windows_at_end = 0;
      continue;
    end
    if (!aligned || data_bits == window_bits) continue;
    windows_seen++;
    if (lock_losses != 0) windows_after_loss++;
    wrong = 1'b0;
    for (int pol = 0; pol < NPOL; pol++)
      if (real'(pol_errors[pol] - window_errors[pol]) >
          WRONG_WINDOW_RATE * real'(data_bits - window_bits) / 2.0)
        wrong = 1'b1;
    // A sampling drift of half a symbol or more is a slip of the timing loop.
    if (trace || wrong)
      $display("[%0t] %s window %0d: errors X %0d Y %0d in %0d bits%s, sampling drift %0.3f symbols",
               $time, name, window, pol_errors[0] - window_errors[0],
               pol_errors[1] - window_errors[1], data_bits - window_bits, wrong ? ", wrong" : "",
               kd_model_get("t") - time_start - real'((cycle - clock_start) * P));
    if (wrong) begin
      if (run == 0) wrong_runs++;
      run++;
      wrong_windows_total++;
      good_windows_at_end = 0;
      if (run > wrong_run_longest) wrong_run_longest = run;
      if (run == run_limit + 1) begin
        wrong_locked_faults++;
        tb_error($sformatf("%s: wrong bits on a locked link for %0d windows with no loss of lock",
                           name, run));
      end
    end else begin
      if (run > 0 && run <= run_limit) begin
        wrong_locked_faults++;
        tb_error($sformatf("%s: %0d wrong windows on a locked link that ended without a loss of lock",
                           name, run));
      end
      run = 0;
      good_windows_at_end++;
    end
  end
  sb_enable = 1'b0;
endtask

function automatic real observed_ber();
  return data_bits != 0 ? (real'(bit_errors) + 0.5 * real'(erasures)) / real'(data_bits) : 1.0;
endfunction

// Every run ends with a correct link: locked, with correct windows after the last loss of lock,
// and, when lock was never lost, a BER close to theory.
task automatic judge_low_snr(input string name, input real ber_limit);
  real ber;
  ber = observed_ber();
  $display(
      "RESULT %s ber=%0.4e limit=%0.2e windows=%0d wrong_windows=%0d longest_wrong_run=%0d wrong_on_locked_link=%0d lock_losses=%0d locked_at_end=%0b",
      name, ber, ber_limit, windows_seen, wrong_windows_total, wrong_run_longest,
      wrong_locked_faults, lock_losses, out_locked);
  if (!out_locked) tb_error($sformatf("%s: not locked at the end", name));
  if (windows_seen < 8) tb_error($sformatf("%s: only %0d windows observed", name, windows_seen));
  if (good_windows_at_end < 2)
    tb_error($sformatf("%s: the run does not end with a correct link (%0d good windows at the end)",
                       name, good_windows_at_end));
  if (lock_losses == 0 && ber > ber_limit)
    tb_error($sformatf("%s: BER %0.4e above %0.2e", name, ber, ber_limit));
endtask

// A window of 8,192 symbols per polarization and six superframes per run. With static taps
// nothing reacquires the timing root after a loss of lock, so the test does what software would
// do: CMD.REACQUIRE and the static bring-up at both roots, then two more superframes.
task automatic low_snr_run(input string name, input real ber_limit);
  longint window_clocks;
  window_clocks = 8192 / P;
  observe_link(name, 6 * SF_WORDS, window_clocks);
  if (lock_losses != 0 && good_windows_at_end < 2) begin
    longint losses;
    bit locked;
    losses = lock_losses;
    $display("[%0t] %s: %0d losses of lock, reacquiring", $time, name, losses);
    reg_write(ADDR_CMD, 32'h2);
    bring_up(locked);
    if (locked) observe_link(name, 2 * SF_WORDS, window_clocks);
    lock_losses += losses;
  end
  judge_low_snr(name, ber_limit);
endtask

task automatic test_qpsk_low_snr();
  bit locked;
  real theory;
  int first_seed;
  esn0_db = 9.18;
  theory = kd_model_theory_ber(0, esn0_db);
  first_seed = seed;
  check_erasures = 1'b0;
  for (int run = 0; run < 3; run++) begin
    seed = first_seed + run;
    $display("[%0t] seed %0d at %0.2f dB, theory BER %0.3e", $time, seed, esn0_db, theory);
    carrier_bring_up(MODE_FOE_TRACK, locked);
    if (!locked) continue;
    low_snr_run($sformatf("qpsk_9db seed %0d", seed), 2.0 * theory);
  end
  seed = first_seed;

  // from 30 dB to 9.18 dB after lock
  esn0_db = 30.0;
  carrier_bring_up(MODE_FOE_TRACK, locked);
  if (!locked) return;
  measure(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);
  kd_model_set("esn0_db", 9.18);
  $display("[%0t] Es/N0 dropped to 9.18 dB", $time);
  low_snr_run("qpsk_drop", 2.0 * theory);
  test_checked = 1'b1;
endtask

// TRACKING
// Register scale of four steps per nat for the channel noise on the 16QAM grid of 256
function automatic logic [31:0] llr_scale_16qam(input real esn0);
  real variance;
  variance = 10.0 * 256.0 * 256.0 / (2.0 * (10.0 ** (esn0 / 10.0)));
  return 32'(int'(4.0 * 8388608.0 / variance)) & 32'h0000_FFFF;
endfunction

// 500 kHz combined linewidth and 500 krad/s SOP rotation at the Es/N0 of the accuracy tests. The
// static bring-up is followed by forced DD adaptation, which must follow the SOP. Every run of wrong windows of 4,096 symbols is a slip that the pilots did not
// correct, because a corrected one turns at most 384 symbols.
// By default the rotation axis is (1,1,1)/sqrt(3) after the random SOP of the seed, so only part
// of it mixes the two outputs. +worst turns about S2 of the transmitted polarizations instead,
// which mixes them over the whole rotation, and +reverse turns the rotation back halfway. The
// reversal is judged on lock and slips only, and its BER is printed.
task automatic test_tracking();
  bit locked;
  bit worst;
  bit reverse;
  longint symbols;
  longint slips;
  real ber;
  real sop_rate;
  real linewidth;
  string axis;
  mode_16qam = 1'b1;
  worst = $test$plusargs("worst");
  reverse = $test$plusargs("reverse");
  if (worst) axis = "worst";
  else axis = "random";
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = accuracy_esn0();
  if (!$value$plusargs("tap_design=%d", tap_design)) tap_design = 1;
  if (!$value$plusargs("symbols=%d", symbols)) symbols = 64'd1 << 20;
  if (!$value$plusargs("sop_rate=%f", sop_rate)) sop_rate = 5.0e5;
  if (!$value$plusargs("linewidth=%f", linewidth)) linewidth = 500.0e3;
  kd_model_set("linewidth_hz", linewidth);
  kd_model_set("sop_axis", worst ? 2.0 : 0.0);
  acq_random_sop(seed + 200);
  check_erasures = 1'b0;
  $display("Es/N0 %0.3f dB, %0.0f Hz linewidth, %0.0f rad/s SOP rotation, %s axis, reversal %0b, %0d symbols per polarization",
           esn0_db, linewidth, sop_rate, axis, reverse, symbols);
  llr_scale_word = llr_scale_16qam(esn0_db);
  carrier_bring_up(MODE_FOE_TRACK, locked);
  if (!locked) return;

  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b1), acq_adapt(1'b1, ADAPT_DD));
  reg_write(ADDR_CMD, 32'h8);
  kd_model_set("sop_rate_rad_s", sop_rate);
  fork
    observe_link("tracking", symbols / P, 4096 / P);
    if (reverse) begin
      repeat (symbols / P / 2) @(posedge clk);
      kd_model_set("sop_rate_rad_s", -sop_rate);
      $display("[%0t] SOP rotation reversed", $time);
    end
  join

  read_counter(ADDR_SLIPS, slips);
  ber = observed_ber();
  $display(
      "RESULT tracking axis=%s reverse=%0b ber=%0.4e target=1.3e-2 slips_corrected=%0d uncorrected_slips=%0d (%0d errors, %0d erasures, %0d bits, %0d windows, %0d lock losses)",
      axis, reverse, ber, slips, wrong_runs, bit_errors, erasures, data_bits,
      windows_seen, lock_losses);
  if (lock_losses != 0) tb_error($sformatf("%0d losses of lock", lock_losses));
  if (wrong_runs != 0) tb_error($sformatf("%0d cycle slips stayed uncorrected", wrong_runs));
  if (data_bits < symbols * 2 * 4 * 9 / 10)
    tb_error($sformatf("only %0d data bits checked", data_bits));
  if (!reverse && ber > 1.3e-2) tb_error($sformatf("BER %0.4e above the 1.3e-2 target", ber));
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  expect_no_saturation();
  test_checked = data_bits > 0;
endtask

// MONITORS
// Every monitor of the register map against the channel that the model built. CD_IN_USE,
// SLIPS and the saturation counters are exact, SNR_X and SNR_Y have the tolerance of the
// kd_frame note, DGD that of the kd_dgd note against the channel and FOE_INC_MON that of
// the monitor accuracy table of the interface specification. CD_SCAN_RESULT has no tolerance
// at P = 16, where the scan metric is flat, so it is printed and must only be the CD in use.
localparam real MONITOR_ESN0_DB = 15.0;
localparam real DGD_TOLERANCE_T = 0.025;
localparam real MONITOR_CD_PS_NM = 400.0;
localparam real MONITOR_FO_GHZ = 1.0;

// FOE_INC_MON tolerance, 3.7 x 2^(-KI_SHIFT/2) x the estimate scatter plus 3e-4 rad per symbol,
// read 16 x 2^KI_SHIFT clean words after the coarse load. The static taps' ISI (EVM -24.7 dB)
// turns 15 dB into 14.5 dB, where one QPSK estimate scatters by 0.0228 rad per symbol. KI_SHIFT
// 10 keeps the settling time at 16,384 clocks.
localparam logic [3:0] MONITOR_FOE_KI_SHIFT = 4'd10;
localparam real MONITOR_FOE_SCATTER = 0.0228;

function automatic real monitor_foe_tolerance();
  return 3.7 * (2.0 ** (-real'(MONITOR_FOE_KI_SHIFT) / 2.0)) * MONITOR_FOE_SCATTER + 3.0e-4;
endfunction

// The model sets its symbol rate only when it starts, so the rate is taken from the clock.
function automatic real dgd_one_symbol_ps();
  return 1.0e12 / (real'(P) * 384.0e6);
endfunction

// Static taps for a DGD of one symbol. The channel delays its X axis by half the DGD and
// advances Y by as much, so the column of input X is moved one T/2 tap earlier and the column
// of input Y one tap later. Tap t meets the sample t positions back, so a larger shift delays.
task automatic load_dgd_taps(input int root_shift);
  for (int out_pol = 0; out_pol < NPOL; out_pol++)
    for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
      kd_model_set("tap_shift", real'(root_shift + (in_pol == 0 ? -1 : 1)));
      for (int tap = 0; tap < NTAP; tap++)
        reg_write(ADDR_TAP_BASE + 16'(4 * ((out_pol * NPOL + in_pol) * NTAP + tap)),
                  kd_model_static_tap(out_pol, in_pol, tap));
    end
  reg_write(ADDR_CMD, 32'h20);
  repeat (8) @(posedge clk);
  kd_model_set("tap_shift", real'(root_shift));
endtask

task automatic monitor_bring_up(output bit locked);
  logic [31:0] status;
  esn0_db = MONITOR_ESN0_DB;
  cd_ps_nm = MONITOR_CD_PS_NM;
  kd_model_set("fo_hz", offset_hz(MONITOR_FO_GHZ));
  kd_model_set("dgd_ps", dgd_one_symbol_ps());
  acq_random_sop(seed + 300);
  foe_loop_word = {24'h0, MONITOR_FOE_KI_SHIFT, FOE_KP_SHIFT_RESET};
  configure_model();
  reset_dut(16);
  carrier_program(MODE_FOE_TRACK);
  locked = 1'b0;
  for (int attempt = 0; attempt < 2 && !locked; attempt++) begin
    load_dgd_taps(tap_shift + attempt);
    wait_lock(lock_wait, locked);
    reg_read(ADDR_STATUS, status);
    $display("[%0t] DGD taps at root shift %0d: %s at clock %0d, STATUS 0x%08h", $time,
             tap_shift + attempt, locked ? "locked" : "no lock", cycle, status);
  end
  if (!locked) tb_error("no superframe lock with the DGD taps at either root");
endtask

task automatic expect_monitor_exact(input logic [15:0] addr, input int width, input longint expected,
                                    input string name);
  logic [31:0] data;
  longint seen;
  reg_read(addr, data);
  seen = longint'(signed_field(data, width));
  $display("RESULT monitor %s=%0d expected=%0d", name, seen, expected);
  if (seen != expected) tb_error($sformatf("%s reads %0d, expected %0d", name, seen, expected));
endtask

task automatic test_monitors();
  bit locked;
  logic [31:0] data;
  logic [31:0] status;
  real value;
  real channel;
  longint start;
  longint monitor_lock_clock;

  monitor_bring_up(locked);
  if (!locked) return;
  monitor_lock_clock = cycle;
  measure(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);

  // CD in use from the register, no scan yet
  expect_monitor_exact(ADDR_CD_IN_USE, CD_W, longint'(MONITOR_CD_PS_NM), "CD_IN_USE");
  expect_monitor_exact(ADDR_CD_SCAN_RESULT, CD_W, 0, "CD_SCAN_RESULT before a scan");

  // SNR per polarization, a full estimate after lock takes effect four superframes on
  repeat (4 * SF_WORDS) @(posedge clk);
  for (int pol = 0; pol < NPOL; pol++) begin
    real db;
    reg_read(pol == 0 ? ADDR_SNR_X : ADDR_SNR_Y, data);
    db = snr_db(data);
    $display("RESULT monitor SNR_%s=0x%04h (%0.2f dB) channel=%0.2f dB", pol == 0 ? "X" : "Y",
             data[15:0], db, MONITOR_ESN0_DB);
    if (db < MONITOR_ESN0_DB - SNR_LOW_DB || db > MONITOR_ESN0_DB + SNR_HIGH_DB)
      tb_error($sformatf("SNR_%s reads %0.2f dB at Es/N0 %0.1f dB, allowed -%0.1f to +%0.1f dB",
                         pol == 0 ? "X" : "Y", db, MONITOR_ESN0_DB, SNR_LOW_DB, SNR_HIGH_DB));
  end

  // DGD from the taps in use, in 0.1 ps, within the kd_dgd note's 0.025 T of the channel
  reg_read(ADDR_DGD, data);
  value = real'(data[15:0]) / 10.0;
  channel = dgd_one_symbol_ps();
  $display("RESULT monitor DGD=%0.1f ps channel=%0.1f ps error=%0.4f T", value, channel,
           (value - channel) / channel);
  if (value < channel * (1.0 - DGD_TOLERANCE_T) || value > channel * (1.0 + DGD_TOLERANCE_T))
    tb_error($sformatf("DGD reads %0.1f ps against %0.1f ps, allowed %0.3f T", value, channel,
                       DGD_TOLERANCE_T));

  // cycle slips, none so far and exactly one per polarization after a quarter turn
  expect_monitor_exact(ADDR_SLIPS, CNT_W, 0, "SLIPS before the burst");
  kd_model_set("burst_symbols", 1.0);
  kd_model_set("burst_rad", TWO_PI / 4.0);
  repeat (LATENCY + SF_WORDS) @(posedge clk);
  expect_monitor_exact(ADDR_SLIPS, CNT_W, NPOL, "SLIPS after one quarter-turn burst");

  // frequency offset, once the loop has settled from the coarse load before lock
  while (cycle - monitor_lock_clock < 16 * (longint'(1) << MONITOR_FOE_KI_SHIFT)) @(posedge clk);
  reg_read(ADDR_FOE_INC_MON, data);
  value = signed_field(data, NCO_W) * TWO_PI / NCO_TURN;
  channel = kd_model_get("fo_rad");
  $display("RESULT monitor FOE_INC_MON=%0.5f rad/symbol channel=%0.5f error=%0.5f tolerance=%0.5f",
           value, channel, value - channel, monitor_foe_tolerance());
  if (value - channel > monitor_foe_tolerance() || channel - value > monitor_foe_tolerance())
    tb_error($sformatf("FOE_INC_MON %0.5f rad/symbol against %0.5f, allowed %0.5f", value, channel,
                       monitor_foe_tolerance()));

  // saturation counters of every unit
  for (int index = 0; index < 8; index++)
    expect_monitor_exact(ADDR_SAT_INGEST + 16'(4 * index), CNT_W, 0, $sformatf("SAT counter %0d",
                         index));

  // Blind CD scan in manual mode. The result is in use from the end of the scan on.
  reg_write(ADDR_MODE, mode_word() | MODE_FOE_TRACK | MODE_CD_SCAN);
  reg_write(ADDR_CMD, 32'h1);
  wait_commit_done();
  start = cycle;
  do reg_read(ADDR_STATUS, status);
  while (!status[STATUS_SCAN_BUSY] && cycle - start < SF_WORDS + 2 * LATENCY);
  if (!status[STATUS_SCAN_BUSY]) tb_error("the CD scan did not start after the commit");
  while (status[STATUS_SCAN_BUSY] && cycle - start < 4 * SF_WORDS) reg_read(ADDR_STATUS, status);
  if (status[STATUS_SCAN_BUSY]) tb_error("the CD scan did not end");
  reg_read(ADDR_CD_SCAN_RESULT, data);
  $display("RESULT monitor CD_SCAN_RESULT=%0d ps/nm channel=%0.0f ps/nm (no tolerance at P = %0d, not checked)",
           longint'(signed_field(data, CD_W)), MONITOR_CD_PS_NM, P);
  expect_monitor_exact(ADDR_CD_IN_USE, CD_W, longint'(signed_field(data, CD_W)),
                       "CD_IN_USE after the scan");
  test_checked = 1'b1;
endtask

// SATURATION INVARIANT
// The interface allows an input RMS of 15 to 45 LSB per lane with at most one clip in 10^4
// samples. A dispersed signal is close to Gaussian, so the clip rule binds first: one clip in
// 10^4 is 3.89 standard deviations, an RMS of 32 LSB. The test runs the sequencer from reset at
// both edges with CD, DGD and a random SOP, and every saturation counter must read zero
// throughout. CLIPS shows that the input stayed inside the range.
localparam real SAT_RMS_LOW = 15.0;
localparam real SAT_RMS_HIGH = 32.0;
localparam real SAT_CLIP_LIMIT = 1.0e-4;

task automatic sat_invariant_run(input real rms, input int key);
  logic [31:0] counts[8];
  logic [31:0] status;
  logic [31:0] clips;
  longint start;
  longint acquired_at;
  bit reported;
  bit saturated;
  real clip_rate;

  mode_16qam = 1'b1;
  esn0_db = 20.0;
  cd_ps_nm = 1600.0;
  kd_model_set("adc_rms", rms);
  kd_model_set("dgd_ps", 30.0);
  acq_random_sop(key);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'(int'(cd_ps_nm)) & 32'h0000_FFFF);
  reg_write(ADDR_LLR, llr_scale_word);
  acq_commit(acq_mode(1'b1, 1'b1, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));

  start = cycle;
  acquired_at = -1;
  reported = 1'b0;
  while (cycle - start < 2 * ACQ_TARGET_CLOCKS) begin
    repeat (256) @(posedge clk);
    reg_read(ADDR_STATUS, status);
    if (acquired_at < 0 && status[STATUS_ACQUIRED] && status[STATUS_LOCKED])
      acquired_at = cycle - start;
    saturated = 1'b0;
    for (int index = 0; index < 8; index++) begin
      reg_read(ADDR_SAT_INGEST + 16'(4 * index), counts[index]);
      if (counts[index] != 0) saturated = 1'b1;
    end
    if (!reported && saturated) begin
      reported = 1'b1;
      tb_error($sformatf(
               "RMS %0.0f: saturation at clock %0d in state %0d: ingest %0d cdcomp %0d timing %0d mimo %0d adapt %0d foe %0d cpr %0d demap %0d",
               rms, cycle - start, status[14:12], counts[0], counts[1], counts[2], counts[3],
               counts[4], counts[5], counts[6], counts[7]));
    end
  end

  reg_read(ADDR_CLIPS, clips);
  clip_rate = real'(clips) / (real'(cycle - start) * real'(NLANE * S));
  $display(
      "RESULT sat_invariant rms=%0.0f clip_rate=%0.2e acquired_at=%0d saturated=%0b ingest %0d cdcomp %0d timing %0d mimo %0d adapt %0d foe %0d cpr %0d demap %0d",
      rms, clip_rate, acquired_at, reported, counts[0], counts[1], counts[2], counts[3],
      counts[4], counts[5], counts[6], counts[7]);
  if (clip_rate > SAT_CLIP_LIMIT)
    tb_error($sformatf("RMS %0.0f: clip rate %0.2e, the input is outside the specified range",
                       rms, clip_rate));
  if (acquired_at < 0)
    tb_error($sformatf("RMS %0.0f: no DD mode with lock within %0d clocks", rms,
                       2 * ACQ_TARGET_CLOCKS));
endtask

task automatic test_sat_invariant();
  sat_invariant_run(SAT_RMS_LOW, seed + 400);
  sat_invariant_run(SAT_RMS_HIGH, seed + 401);
  test_checked = 1'b1;
endtask

// WRONG LINK UNDER LOCK
// A polarization swap in the channel after lock leaves a link whose trainings still correlate
// but whose bits are wrong. The trainings alone would take four misses, three superframes or
// more, so only the pilot check of the kd_frame note can drop lock within its bound of three
// groups of 64 pilots (12,288 symbols). One group may also hold a training, and the filters and
// kd_frame's own pipeline, which the note does not give, get 32 clocks.
localparam int PILOT_GROUP_SYMBOLS = 64 * PILOT_SPACING;
localparam int WRONG_LINK_MARGIN = 32;

function automatic longint wrong_link_bound();
  return longint'(LATENCY) + (3 * PILOT_GROUP_SYMBOLS + TRAIN_LEN + P - 1) / P +
      WRONG_LINK_MARGIN;
endfunction

// Below 20 dB the link cannot be error-free, so the count must stay within twice the
// theoretical BER instead.
task automatic wrong_link_measure(input longint beats);
  real limit;
  measure(beats);
  if (esn0_db >= 20.0) begin
    expect_clean_link(beats * P);
    return;
  end
  limit = 2.0 * kd_model_theory_ber(int'(mode_16qam), esn0_db);
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors", flag_errors));
  if (lock_losses != 0) tb_error($sformatf("%0d losses of lock", lock_losses));
  if (real'(bit_errors) > limit * real'(data_bits))
    tb_error($sformatf("%0d bit errors in %0d at %0.2f dB, limit %0.2e", bit_errors, data_bits,
                       esn0_db, limit));
endtask

task automatic test_frame_wrong_link();
  bit locked;
  longint losses;
  longint reacqs;
  longint jump_clock;
  longint lost_after;
  longint wrong_bits;
  longint lost_at;
  logic [31:0] irq_status;

  // 16QAM with +qam, where the pilot check counts lone pilots
  mode_16qam = $test$plusargs("qam");
  carrier_bring_up(32'h0, locked);
  if (!locked) return;
  wrong_link_measure(SF_WORDS / 4);
  read_counter(ADDR_LOCK_LOSSES, losses);
  read_counter(ADDR_REACQS, reacqs);
  reg_write(ADDR_IRQ_STATUS, 32'hFF);

  // swap with the scoreboard running, so the wrong bits of the locked link are counted
  scoreboard_reset();
  aligned = 1'b0;
  sb_enable = 1'b1;
  while (!aligned) @(posedge clk);
  @(posedge clk);
  if ($test$plusargs("conj")) conjugate_input = 1'b1;
  else kd_model_set("sop_jump_deg", 180.0);
  jump_clock = cycle;
  while (out_locked && cycle - jump_clock < 8 * SF_WORDS + LATENCY) @(posedge clk);
  lost_at = cycle;
  lost_after = lost_at - 1 - jump_clock;
  wrong_bits = bit_errors + known_errors;
  sb_enable = 1'b0;
  aligned = 1'b0;
  $display("RESULT frame_wrong_link lost_after=%0d clocks bound=%0d wrong_bits=%0d in %0d checked",
           lost_after, wrong_link_bound(), wrong_bits, data_bits + known_bits);
  if (out_locked) begin
    tb_error($sformatf("lock held %0d clocks after a polarization swap", cycle - jump_clock));
    return;
  end
  if (wrong_bits == 0) tb_error("the swap left no wrong bit on the locked link");
  if (lost_after > wrong_link_bound())
    tb_error($sformatf("lock lost %0d clocks after the swap, the pilot check allows %0d",
                       lost_after, wrong_link_bound()));

  // reacquisition in manual mode: search, first confirmation and lock on three trainings
  wait_lock(4 * SF_WORDS + LATENCY, locked);
  $display("RESULT frame_wrong_link relock_after=%0d clocks", locked ? cycle - lost_at : -1);
  if (!locked) begin
    tb_error("no lock again after the loss on the wrong link");
    return;
  end
  expect_counter(ADDR_LOCK_LOSSES, losses + 1, "LOCK_LOSSES after the wrong link");
  expect_counter(ADDR_REACQS, reacqs, "REACQS in manual mode");
  reg_read(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_LOCK_LOST_BIT] || !irq_status[IRQ_LOCK_GAINED_BIT])
    tb_error($sformatf("IRQ_STATUS 0x%02h, LOCK_LOST and LOCK_GAINED expected", irq_status[7:0]));
  wrong_link_measure(2 * SF_WORDS);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// DISPATCH
task automatic run_carrier_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "foe_offset": test_foe_offset();
    "foe_sweep": test_foe_sweep();
    "phase_slip": test_phase_slip();
    "snr_estimate": test_snr_estimate();
    "llr_auto": test_llr_auto();
    "qpsk_low_snr": test_qpsk_low_snr();
    "tracking": test_tracking();
    "monitors": test_monitors();
    "frame_wrong_link": test_frame_wrong_link();
    "sat_invariant": test_sat_invariant();
    default: found = 1'b0;
  endcase
endtask
