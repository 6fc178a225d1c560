// ACQUISITION TESTS
// Sequencer, CD scan, adaptation and reacquisition.

localparam int ACQ_TARGET_CLOCKS = 4096;
localparam int ACQ_DD_CLOCKS = 256;
localparam int ACQ_DD_MODE_AT = 128;  // DD state time at which adaptation switches to DD
// The port's lock follows ACQUIRED by one pilot run (LOCK_PILOTS pilots, one every 64 symbols),
// and the margin covers the poll, the quadrant and the port registers.
localparam int ACQ_LOCK_RUN_CLOCKS = ((4 * P < 256) ? 4 * P : 256) * 64 / P;
localparam int ACQ_LOCK_MARGIN = 32;
localparam int ACQ_LOG_MAX = 64;

string acq_state_names[8] = '{
    "IDLE", "CD_SCAN", "TIMING", "CMA", "FOE", "FRAME", "DD", "LOS_WAIT"
};

// STIMULUS HELPERS
// A repeatable uniform draw in [0, 1) from a key, so channel settings follow the test seed.
function automatic real acq_uniform(input int unsigned key);
  int unsigned value;
  value = key * 32'h9E37_79B1 + 32'h7F4A_7C15;
  value = value ^ (value >> 15);
  value = value * 32'h2C1B_3C6D;
  value = value ^ (value >> 12);
  value = value * 32'h297A_2D39;
  value = value ^ (value >> 15);
  return real'(value) / 4294967296.0;
endfunction

// Random SOP, uniform on the Poincare sphere
task automatic acq_random_sop(input int key);
  real theta;
  real phi;
  theta = $acos(1.0 - 2.0 * acq_uniform(32'(key) * 2 + 1)) * 180.0 / 3.14159265358979;
  phi = 360.0 * acq_uniform(32'(key) * 2 + 2);
  kd_model_set("sop_theta_deg", theta);
  kd_model_set("sop_phi_deg", phi);
  $display("SOP theta %0.1f phi %0.1f degrees on the Poincare sphere", theta, phi);
endtask

function automatic logic [31:0] acq_mode(input bit seq, input bit scan, input bit adapt,
                                         input bit foe_track);
  logic [31:0] word;
  word = mode_word();
  word[1] = seq;
  word[2] = scan;
  word[4] = adapt;
  word[5] = foe_track;
  return word;
endfunction

function automatic logic [31:0] acq_adapt(input bit forced, input kd_adapt_mode_e force_mode);
  logic [31:0] word;
  word = ADAPT_RESET;
  word[25:24] = force_mode;
  word[26] = forced;
  return word;
endfunction

task automatic acq_commit(input logic [31:0] mode, input logic [31:0] adapt);
  reg_write(ADDR_MODE, mode);
  reg_write(ADDR_ADAPT, adapt);
  reg_write(ADDR_CMD, 32'h1);
  wait_commit_done();
endtask

function automatic int sign_extend16(input logic [31:0] word);
  return int'(signed'(word[15:0]));
endfunction

function automatic real abs_real(input real value);
  return value < 0.0 ? -value : value;
endfunction

// TAP SETS
typedef logic [31:0] acq_taps_t[NPOL*NPOL*NTAP];

function automatic int tap_index(input int out_pol, input int in_pol, input int tap);
  return (out_pol * NPOL + in_pol) * NTAP + tap;
endfunction

function automatic real tap_power(input logic [31:0] word);
  real re;
  real im;
  re = real'(signed'(word[11:0]));
  im = real'(signed'(word[27:16]));
  return re * re + im * im;
endfunction

// Loads a whole set with adaptation off and checks the read-back of the set in use
task automatic write_tap_set(input acq_taps_t taps);
  foreach (taps[index]) reg_write(ADDR_TAP_BASE + 16'(4 * index), taps[index]);
  reg_write(ADDR_CMD, 32'h20);
  repeat (8) @(posedge clk);
  foreach (taps[index])
    reg_expect(ADDR_TAP_BASE + 16'(4 * index), taps[index], 32'h0FFF_0FFF, $sformatf(
               "TAP[%0d] after the load", index));
endtask

task automatic read_tap_set(output acq_taps_t taps);
  foreach (taps[index]) reg_read(ADDR_TAP_BASE + 16'(4 * index), taps[index]);
endtask

function automatic real block_power(input acq_taps_t taps, input int out_pol, input int in_pol);
  real sum;
  sum = 0.0;
  for (int tap = 0; tap < NTAP; tap++) sum += tap_power(taps[tap_index(out_pol, in_pol, tap)]);
  return sum;
endfunction

// Energy-weighted tap centre of one output row, in T/2 taps
function automatic real row_centroid(input acq_taps_t taps, input int out_pol);
  real weighted;
  real total;
  weighted = 0.0;
  total = 0.0;
  for (int in_pol = 0; in_pol < NPOL; in_pol++)
    for (int tap = 0; tap < NTAP; tap++) begin
      weighted += real'(tap) * tap_power(taps[tap_index(out_pol, in_pol, tap)]);
      total += tap_power(taps[tap_index(out_pol, in_pol, tap)]);
    end
  return total > 0.0 ? weighted / total : -1.0;
endfunction

// Normalized distance between two sets, 0 for equal sets
function automatic real tap_change(input acq_taps_t old_taps, input acq_taps_t new_taps);
  real diff;
  real total;
  diff  = 0.0;
  total = 0.0;
  foreach (old_taps[index]) begin
    real dre;
    real dim;
    dre = real'(signed'(new_taps[index][11:0])) - real'(signed'(old_taps[index][11:0]));
    dim = real'(signed'(new_taps[index][27:16])) - real'(signed'(old_taps[index][27:16]));
    diff += dre * dre + dim * dim;
    total += tap_power(old_taps[index]);
  end
  return total > 0.0 ? $sqrt(diff / total) : 0.0;
endfunction

function automatic bit is_reset_spike(input acq_taps_t taps);
  foreach (taps[index]) begin
    logic [31:0] expected;
    expected = (index == tap_index(0, 0, NTAP / 2) || index == tap_index(1, 1, NTAP / 2)) ?
        32'h400 : 32'h0;
    if ((taps[index] & 32'h0FFF_0FFF) != expected) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic show_taps(input string when, input acq_taps_t taps);
  $display("[%0t] taps %s: power XX %0.0f XY %0.0f YX %0.0f YY %0.0f, centre X %0.2f Y %0.2f", $time,
           when, block_power(taps, 0, 0), block_power(taps, 0, 1), block_power(taps, 1, 0),
           block_power(taps, 1, 1), row_centroid(taps, 0), row_centroid(taps, 1));
endtask

// SEQUENCER
typedef struct {
  longint clock;
  int     state;
} acq_step_t;

acq_step_t acq_steps[$];
longint acq_start;  // first clock in which the sequencer can have left IDLE
longint acq_done;  // first read that showed DD and LOCKED

// STATUS of the last read_seq_state
logic [31:0] seq_status;

task automatic read_seq_state(output int state);
  reg_read(ADDR_STATUS, seq_status);
  state = int'(seq_status[STATUS_SEQ_STATE_LSB+:3]);
endtask

// Done means ACQUIRED, superframe lock and the locked flag on the output
function automatic bit seq_acquired();
  return seq_status[STATUS_LOCKED] && seq_status[STATUS_ACQUIRED] && out_locked;
endfunction

// COARSE LOAD
// With foe_load_watch set, seq_poll reads FOE_INC_MON after each change from FOE to FRAME.
// The load takes about ten clocks to reach the monitor through the kd_foe pipeline, and the loop
// holds it for 24 clocks after the load, so the read waits FOE_LOAD_READ_DELAY clocks.
localparam int FOE_LOAD_READ_DELAY = 12;

bit foe_load_watch;
real foe_load_errors[$];

task automatic read_foe_load(input int next_state);
  real error;
  repeat (FOE_LOAD_READ_DELAY) @(posedge clk);
  increment_error(error);
  foe_load_errors.push_back(error);
  $display("[%0t] coarse load %0d, read on the way to %s: %0.5f rad per symbol off the channel",
           $time, foe_load_errors.size(), acq_state_names[next_state], error);
endtask

// Polls STATUS back to back (one read every three clocks) and logs every state change until
// the acquisition is done.
task automatic seq_poll(input longint limit, output bit done);
  int state;
  int last_state;
  longint start;
  start = cycle;
  done = 1'b0;
  last_state = acq_steps.size() != 0 ? acq_steps[$].state : -1;
  while (cycle - start < limit) begin
    read_seq_state(state);
    if (state != last_state) begin
      acq_step_t step;
      step.clock = cycle - 1;
      step.state = state;
      if (acq_steps.size() < ACQ_LOG_MAX) acq_steps.push_back(step);
      $display("[%0t] clock %0d: sequencer %s, STATUS 0x%08h", $time, cycle - 1,
               acq_state_names[state], seq_status);
      if (foe_load_watch && last_state == int'(SEQ_FOE) && state == int'(SEQ_FRAME))
        read_foe_load(state);
      last_state = state;
    end
    if (seq_acquired()) begin
      done = 1'b1;
      acq_done = cycle - 1;
      return;
    end
  end
endtask

// Launches SEQ_ENABLE and marks the start of acquisition. The start is the clock after the last
// read that still showed IDLE, so the figure errs long by up to one poll.
task automatic seq_launch(input logic [31:0] mode, input logic [31:0] adapt);
  int state;
  longint start;
  acq_steps.delete();
  reg_write(ADDR_MODE, mode);
  reg_write(ADDR_ADAPT, adapt);
  reg_write(ADDR_CMD, 32'h1);
  start = cycle;
  acq_start = cycle;
  while (cycle - start < commit_wait) begin
    read_seq_state(state);
    if (state != int'(SEQ_IDLE)) begin
      acq_step_t step;
      step.clock = cycle - 1;
      step.state = state;
      acq_steps.push_back(step);
      $display("[%0t] clock %0d: sequencer %s, STATUS 0x%08h", $time, cycle - 1,
               acq_state_names[state], seq_status);
      return;
    end
    acq_start = cycle;
  end
  tb_error($sformatf("sequencer still IDLE %0d clocks after the commit of SEQ_ENABLE", commit_wait
           ));
endtask

// Clock of the last polled entry to DD, or -1
function automatic longint polled_dd_start();
  longint dd_start;
  dd_start = -1;
  foreach (acq_steps[index]) if (acq_steps[index].state == int'(SEQ_DD)) dd_start = acq_steps[index].clock;
  return dd_start;
endfunction

// The acquisition-time registers must agree with the polled log within two polls, when the
// polled start is the sequencer leaving IDLE
task automatic show_state_times(input bit expect_single, input bit check_total);
  logic [15:0] addr[6];
  longint times[6];
  longint total;
  longint sum;
  longint dd_start;
  addr = '{ADDR_ACQ_CD_SCAN, ADDR_ACQ_TIMING, ADDR_ACQ_CMA, ADDR_ACQ_FOE, ADDR_ACQ_FRAME,
           ADDR_ACQ_DD};
  sum = 0;
  foreach (addr[index]) begin
    read_counter(addr[index], times[index]);
    sum += times[index];
  end
  read_counter(ADDR_ACQ_TOTAL, total);
  $display("RESULT acq_state_clocks CD_SCAN=%0d TIMING=%0d CMA=%0d FOE=%0d FRAME=%0d DD=%0d TOTAL=%0d",
           times[0], times[1], times[2], times[3], times[4], times[5], total);
  dd_start = polled_dd_start();
  if (dd_start >= 0)
    $display("[%0t] polled DD adaptation from clock %0d of the acquisition", $time,
             dd_start + ACQ_DD_MODE_AT - acq_start);
  if (times[5] != ACQ_DD_CLOCKS)
    tb_error($sformatf("ACQ_DD %0d after completion, expected %0d", times[5], ACQ_DD_CLOCKS));
  if (expect_single && sum != total)
    tb_error($sformatf("state times add up to %0d, ACQ_TOTAL %0d", sum, total));
  if (check_total && (dd_start < 0 || total > dd_start + ACQ_DD_CLOCKS - acq_start + 8 || total < dd_start + ACQ_DD_CLOCKS - acq_start - 8))
    tb_error($sformatf("ACQ_TOTAL %0d against %0d clocks polled", total, acq_done - acq_start));
endtask

// At 30 dB the pilot run completes at its first try, so the port's lock must follow the entry to
// DD by the DD state time of ACQUIRED and one run.
task automatic expect_port_lock_after_dd();
  longint dd_start;
  longint after_dd;
  dd_start = polled_dd_start();
  after_dd = dd_start >= 0 ? acq_done - dd_start : -1;
  $display("RESULT port_lock_after_dd=%0d limit=%0d", after_dd,
           ACQ_DD_CLOCKS + ACQ_LOCK_RUN_CLOCKS + ACQ_LOCK_MARGIN);
  if (dd_start < 0 || after_dd > ACQ_DD_CLOCKS + ACQ_LOCK_RUN_CLOCKS + ACQ_LOCK_MARGIN)
    tb_error($sformatf("port's lock %0d clocks after the polled entry to DD, limit %0d",
                       after_dd, ACQ_DD_CLOCKS + ACQ_LOCK_RUN_CLOCKS + ACQ_LOCK_MARGIN));
endtask

task automatic show_seq_log();
  for (int index = 0; index < acq_steps.size(); index++) begin
    longint finish;
    finish = index + 1 < acq_steps.size() ? acq_steps[index+1].clock : acq_done;
    $display("  %-9s from clock %0d for %0d clocks", acq_state_names[acq_steps[index].state],
             acq_steps[index].clock, finish - acq_steps[index].clock);
  end
endtask

task automatic expect_counter(input logic [15:0] addr, input longint expected, input string name);
  longint value;
  read_counter(addr, value);
  if (value != expected) tb_error($sformatf("%s is %0d, expected %0d", name, value, expected));
endtask

// ACQUISITION TARGET
// Clocks from the launch to the last rise of locked at the port, for a poll that ended done
function automatic longint port_lock_clocks(input bit done);
  return done ? lock_rise - acq_start : -1;
endfunction

// Clocks from the launch to DD mode on the last visit of DD in the polled log
function automatic longint polled_dd_clocks();
  for (int index = acq_steps.size() - 1; index >= 0; index--)
    if (acq_steps[index].state == int'(SEQ_DD))
      return acq_steps[index].clock + ACQ_DD_MODE_AT - acq_start;
  return -1;
endfunction

// DD mode and the lock that the port shows must both come within the target
task automatic expect_acq_target(input string label, input longint dd_mode,
                                 input longint port_lock);
  if (dd_mode < 0 || dd_mode > ACQ_TARGET_CLOCKS)
    tb_error($sformatf("%sDD mode after %0d clocks, target %0d", label, dd_mode,
                       ACQ_TARGET_CLOCKS));
  if (port_lock < 0 || port_lock > ACQ_TARGET_CLOCKS)
    tb_error($sformatf("%slocked at the port after %0d clocks, target %0d", label, port_lock,
                       ACQ_TARGET_CLOCKS));
endtask

// Reset, then IRQ_MASK = LOCK_GAINED, CD and the launch at a fixed clock after the release
localparam int ACQ_SETUP_AT = 30;  // clock after the release of reset

task automatic launch_from_reset(input logic [31:0] cd_word, input logic [31:0] mode);
  longint release_clock;
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  release_clock = cycle;
  while (cycle - release_clock < ACQ_SETUP_AT) @(posedge clk);
  reg_write(ADDR_IRQ_MASK, 32'(1) << IRQ_LOCK_GAINED_BIT);
  reg_write(ADDR_CD, cd_word);
  seq_launch(mode, ADAPT_RESET);
endtask

// The lock window closes first, then each output's BER over two superframes, -1 without lock
task automatic after_lock_ber(input bit done, output real pol_ber[NPOL]);
  longint start;
  start = cycle;
  while (lock_open && cycle - start < LOCK_ALIGN_CLOCKS + LOCK_WINDOW_CLOCKS + 8) @(posedge clk);
  foreach (pol_ber[pol]) pol_ber[pol] = -1.0;
  if (!done) return;
  measure(2 * SF_WORDS);
  foreach (pol_ber[pol]) pol_ber[pol] = real'(pol_errors[pol]) / real'(data_bits / NPOL + 1);
endtask

// ADAPTATION TESTS
// At 30 dB the noise alone leaves no bit error, so the misadjustment of the blind equalizer is
// what these bounds judge. CMA keeps a modulus error on 16QAM that never vanishes, and RDE must
// come close to the decision-directed solution.
localparam real BLIND_CMA_BER = 1.0e-3;
localparam real BLIND_RDE_BER = 1.0e-4;

// Probes two superframes, so that at least one whole superframe is checked after the alignment
// on the first start flag, and judges the wrong and undecided bits against the bound.
task automatic judge_blind(input string mode, input real bound);
  longint wrong;
  longint checked;
  longint bits;
  real ber;
  probe_link(2 * SF_WORDS, wrong, checked);
  bits = data_bits + known_bits;
  ber = bits != 0 ? real'(bit_errors + known_errors + erasures) / real'(bits) : 1.0;
  $display("RESULT adapt_blind %s: %0d beats, %0d wrong and %0d undecided of %0d bits, BER %0.2e (bound %0.0e), %0d flag errors, %0d lock losses, probe count %0d",
           mode, checked, bit_errors + known_errors, erasures, bits, ber, bound, flag_errors,
           lock_losses, wrong);
  if (checked < SF_WORDS / 2)
    tb_error($sformatf("%0d aligned beats under %s, expected at least %0d", checked, mode,
                       SF_WORDS / 2));
  if (ber > bound) tb_error($sformatf("BER %0.2e under %s, bound %0.0e", ber, mode, bound));
  if (flag_errors != 0 || missing_tx != 0 || lock_losses != 0)
    tb_error($sformatf("%0d flag errors, %0d missing symbols and %0d lock losses under %s",
                       flag_errors, missing_tx, lock_losses, mode));
endtask

// Blind CMA from the reset spike, then RDE and DD forced in manual mode.
task automatic test_adapt_blind();
  bit locked;
  acq_taps_t taps;

  mode_16qam = 1'b1;
  kd_model_set("dgd_ps", 30.0);
  kd_model_set("pdl_db", 2.0);
  acq_random_sop(seed);
  configure_model();
  reset_dut(16);
  read_tap_set(taps);
  if (!is_reset_spike(taps)) tb_error("tap set in use is not the reset spike");
  reg_write(ADDR_LLR, llr_scale_word);
  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b0, ADAPT_CMA));

  wait_lock(lock_wait, locked);
  if (!locked) begin
    tb_error($sformatf("no superframe lock %0d clocks into CMA", lock_wait));
    return;
  end
  $display("[%0t] locked under CMA at clock %0d", $time, cycle);
  read_tap_set(taps);
  show_taps("under CMA", taps);
  if (is_reset_spike(taps)) tb_error("taps still at the reset spike under CMA");
  judge_blind("CMA", BLIND_CMA_BER);

  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b1, ADAPT_RDE));
  judge_blind("RDE", BLIND_RDE_BER);

  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b1, ADAPT_DD));
  repeat (SF_WORDS / 2) @(posedge clk);
  measure(measure_beats);
  expect_clean_link(measure_beats * P);
  read_tap_set(taps);
  show_taps("under DD", taps);
  expect_counter(ADDR_LOCK_LOSSES, 0, "LOCK_LOSSES");
  expect_counter(ADDR_REACQS, 0, "REACQS");
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// Both rows start on input X. The singularity detector must reinitialize the Y row, count it
// once per event, and lock must follow.
task automatic test_adapt_same_pol();
  bit locked;
  acq_taps_t taps;
  longint reinits;
  longint reinits_at_lock;

  kd_model_set("sop_theta_deg", 0.0);
  configure_model();
  reset_dut(16);
  foreach (taps[index]) taps[index] = 32'h0;
  taps[tap_index(0, 0, NTAP/2)] = 32'h400;
  taps[tap_index(1, 0, NTAP/2)] = 32'h400;
  write_tap_set(taps);
  expect_counter(ADDR_REINITS, 0, "REINITS before adaptation");
  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b0, ADAPT_CMA));

  wait_lock(lock_wait, locked);
  read_counter(ADDR_REINITS, reinits_at_lock);
  read_tap_set(taps);
  show_taps("at the end of the wait for lock", taps);
  $display("[%0t] REINITS %0d, %s", $time, reinits_at_lock, locked ? "locked" : "no lock");
  if (reinits_at_lock == 0) tb_error("no singularity reinitialization counted");
  if (!locked) begin
    tb_error("no superframe lock after the reinitialization");
    return;
  end
  if (block_power(taps, 1, 1) <= block_power(taps, 1, 0))
    tb_error("Y output still taken from input X");
  if (block_power(taps, 0, 0) <= block_power(taps, 0, 1))
    tb_error("X output no longer taken from input X");

  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b1, ADAPT_DD));
  measure(measure_beats);
  expect_clean_link(measure_beats * P);
  read_counter(ADDR_REINITS, reinits);
  if (reinits != reinits_at_lock)
    tb_error($sformatf("REINITS rose from %0d to %0d on a separated link", reinits_at_lock, reinits
             ));
  expect_no_saturation();
  test_checked = 1'b1;
endtask

localparam real ALIGN_STATIC_BER = 1.0e-2;

// Static taps for the channel with the Y row moved by one or two symbols. The aligner must
// take the skew up, and DD adaptation must then run on the aligned streams.
task automatic test_adapt_align();
  int skew;
  bit locked;
  acq_taps_t taps;

  if (!$value$plusargs("skew=%d", skew)) skew = 1;
  mode_16qam = 1'b1;
  kd_model_set("dgd_ps", 30.0);
  kd_model_set("sop_theta_deg", 90.0);
  kd_model_set("sop_phi_deg", 0.0);
  $display("Y row moved by %0d symbols, DGD 30 ps, SOP at 45 degrees (90 on the sphere)", skew);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_MODE, mode_word());
  reg_write(ADDR_LLR, llr_scale_word);
  reg_write(ADDR_CMD, 32'h1);
  wait_commit_done();

  locked = 1'b0;
  for (int attempt = 0; attempt < 2 && !locked; attempt++) begin
    kd_model_set("tap_shift", real'(tap_shift + attempt));
    for (int out_pol = 0; out_pol < NPOL; out_pol++)
      for (int in_pol = 0; in_pol < NPOL; in_pol++)
        for (int tap = 0; tap < NTAP; tap++) begin
          int source;
          source = out_pol == 1 ? tap - 2 * skew : tap;
          taps[tap_index(out_pol, in_pol, tap)] = source >= 0 && source < NTAP ?
              32'(kd_model_static_tap(out_pol, in_pol, source)) : 32'h0;
        end
    write_tap_set(taps);
    wait_lock(lock_wait, locked);
    $display("[%0t] tap shift %0d: %s", $time, tap_shift + attempt, locked ? "locked" : "no lock");
  end
  if (!locked) begin
    tb_error("no superframe lock with the skewed rows");
    return;
  end

  // The static taps invert SOP and PDL but not the DGD, so a few errors remain on both rows. A
  // row left one symbol off by the aligner would be wrong on about half of its bits.
  measure(measure_beats);
  for (int pol = 0; pol < NPOL; pol++) begin
    real rate;
    rate = real'(pol_errors[pol]) / real'(data_bits / NPOL + 1);
    $display("RESULT align_static pol=%0d ber=%0.2e", pol, rate);
    if (rate > ALIGN_STATIC_BER)
      tb_error($sformatf("polarization %0d has a BER of %0.2e under static taps", pol, rate));
  end
  if (data_bits < measure_beats * P) tb_error($sformatf("only %0d data bits checked", data_bits));
  if (flag_errors != 0) tb_error($sformatf("%0d flag errors under static taps", flag_errors));
  if (lock_losses != 0) tb_error($sformatf("%0d losses of lock under static taps", lock_losses));

  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b1, ADAPT_DD));
  repeat (SF_WORDS / 2) @(posedge clk);
  measure(measure_beats);
  expect_clean_link(measure_beats * P);
  read_tap_set(taps);
  show_taps("after DD", taps);
  expect_counter(ADDR_LOCK_LOSSES, 0, "LOCK_LOSSES");
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// DD tracking of a rotating SOP, switched on after convergence
task automatic test_adapt_sop_track();
  real rate;
  bit locked;
  acq_taps_t old_taps;
  acq_taps_t new_taps;
  real start_time;

  if (!$value$plusargs("sop_rate=%f", rate)) rate = 5.0e5;
  mode_16qam = 1'b1;
  kd_model_set("dgd_ps", 30.0);
  acq_random_sop(seed + 100);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_LLR, llr_scale_word);
  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b0, ADAPT_CMA));
  wait_lock(lock_wait, locked);
  if (!locked) begin
    tb_error("no superframe lock under CMA");
    return;
  end
  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b1, ADAPT_DD));
  measure(SF_WORDS / 2);
  expect_clean_link(SF_WORDS / 2 * P);

  read_tap_set(old_taps);
  kd_model_set("sop_rate_rad_s", rate);
  start_time = kd_model_get("t");
  measure(measure_beats);
  read_tap_set(new_taps);
  $display("RESULT sop_track rate=%0.0f rad/s, %0.2f rad turned on the sphere, tap change %0.3f",
           rate, rate * (kd_model_get("t") - start_time) / kd_model_get("symbol_rate"),
           tap_change(old_taps, new_taps));
  expect_clean_link(measure_beats * P);
  if (tap_change(old_taps, new_taps) < 0.1) tb_error("taps did not follow the rotating SOP");
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// DGD with PDL on the same axes puts the energy centre of the taps away from the point where
// the determinant detector locks, which stands in for a static detector bias, so the COG steer
// must settle at a non-zero value. The COG word is read off the kd_adapt port and the Farrow
// phase from the bit-exact chain, which follows the design clock by clock while it matches, so
// the test needs +chain.
import "DPI-C" function int kd_bx_chain_fine_phase();

localparam int FINE_PHASE_CLAMP = 512;
localparam int COG_CLAMP = 16383;  // steer clamp of a quarter T/2 sample, 2^23 >>> 9
localparam real COG_SETTLED = 4096.0;  // 1/16 of a T/2 sample in COG units

task automatic test_adapt_cog();
  int periods;
  bit locked;
  acq_taps_t taps;
  real centre[$];
  real cog_mean[$];
  int fine_peak[$];
  int cog_peak[$];
  real lock_word;
  longint sat_timing;

  if (!$value$plusargs("periods=%d", periods)) periods = 12;
  if (!$test$plusargs("chain")) begin
    tb_error("adapt_cog reads the Farrow phase from the bit-exact chain and needs +chain");
    return;
  end
  kd_model_set("dgd_ps", 100.0);
  kd_model_set("pdl_db", 4.0);
  kd_model_set("sop_theta_deg", 90.0);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_LLR, llr_scale_word);
  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b0, ADAPT_CMA));
  wait_lock(lock_wait, locked);
  if (!locked) begin
    tb_error("no superframe lock under CMA");
    return;
  end
  acq_commit(acq_mode(1'b0, 1'b0, 1'b1, 1'b0), acq_adapt(1'b1, ADAPT_DD));

  lock_word = kd_model_get("clkctl_lock");
  for (int period = 0; period < periods; period++) begin
    real period_clkctl_sum;
    real cog_sum;
    int fine_low;
    int fine_high;
    int cog_low;
    int cog_high;
    period_clkctl_sum = 0.0;
    cog_sum = 0.0;
    fine_low = FINE_PHASE_CLAMP;
    fine_high = -FINE_PHASE_CLAMP;
    cog_low = COG_CLAMP;
    cog_high = -COG_CLAMP;
    for (int clock = 0; clock < SF_WORDS; clock++) begin
      int fine;
      int cog;
      @(posedge clk);
      fine = kd_bx_chain_fine_phase();
      cog = int'(dut.adapt_timing_cog);
      period_clkctl_sum += real'(clkctl_word);
      cog_sum += real'(cog);
      if (fine < fine_low) fine_low = fine;
      if (fine > fine_high) fine_high = fine;
      if (cog < cog_low) cog_low = cog;
      if (cog > cog_high) cog_high = cog;
    end
    read_tap_set(taps);
    read_counter(ADDR_SAT_TIMING, sat_timing);
    centre.push_back(0.5 * (row_centroid(taps, 0) + row_centroid(taps, 1)));
    cog_mean.push_back(cog_sum / real'(SF_WORDS));
    fine_peak.push_back(fine_high > -fine_low ? fine_high : -fine_low);
    cog_peak.push_back(cog_high > -cog_low ? cog_high : -cog_low);
    $display("[%0t] superframe %0d: COG %0.0f (%0d to %0d), fine phase %0d to %0d, tap centre X %0.3f Y %0.3f, mean clkctl %0.1f (%0.1f cancels f0), SAT_TIMING %0d, locked %0b",
             $time, period, cog_mean[$], cog_low, cog_high, fine_low, fine_high,
             row_centroid(taps, 0), row_centroid(taps, 1), period_clkctl_sum / real'(SF_WORDS),
             lock_word, sat_timing, out_locked);
  end

  begin
    real low;
    real high;
    real cog_low;
    real cog_high;
    int fine_worst;
    int cog_worst;
    low = centre[periods-4];
    high = centre[periods-4];
    cog_low = cog_mean[periods-4];
    cog_high = cog_mean[periods-4];
    fine_worst = 0;
    cog_worst = 0;
    for (int index = periods - 4; index < periods; index++) begin
      if (centre[index] < low) low = centre[index];
      if (centre[index] > high) high = centre[index];
      if (cog_mean[index] < cog_low) cog_low = cog_mean[index];
      if (cog_mean[index] > cog_high) cog_high = cog_mean[index];
      if (fine_peak[index] > fine_worst) fine_worst = fine_peak[index];
      if (cog_peak[index] > cog_worst) cog_worst = cog_peak[index];
    end
    $display("RESULT cog centre=%0.3f spread=%0.3f over the last 4 superframes, centre tap %0d",
             centre[periods-1], high - low, NTAP / 2);
    $display("RESULT cog term=%0.0f spread=%0.0f peak=%0d, fine phase peak=%0d of %0d",
             cog_mean[periods-1], cog_high - cog_low, cog_worst, fine_worst, FINE_PHASE_CLAMP);
    if (high - low > 0.5) tb_error($sformatf("tap centre still moving by %0.3f taps", high - low));
    if (centre[periods-1] < NTAP / 2 - 2 || centre[periods-1] > NTAP / 2 + 2)
      tb_error($sformatf("tap centre %0.3f pinned away from tap %0d", centre[periods-1], NTAP / 2));
    if (cog_high - cog_low > COG_SETTLED)
      tb_error($sformatf("COG term still moving by %0.0f over the last 4 superframes",
                         cog_high - cog_low));
    if (cog_worst >= COG_CLAMP) tb_error("COG term at its clamp");
    if (fine_worst >= FINE_PHASE_CLAMP) tb_error("Farrow phase pinned at its clamp");
    if (cog_worst == 0) tb_error("COG term stayed at zero, so the static bias was not seen");
  end
  if (sat_timing != 0) tb_error($sformatf("SAT_TIMING counted %0d", sat_timing));
  measure(measure_beats);
  expect_clean_link(measure_beats * P);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// ACQUISITION TESTS WITH THE SEQUENCER
typedef struct {
  real cd;
  real fo;
  int  seed;
  int  sf_phase;
  bit  qam;
  real esn0;
} acq_case_t;

// Conditions of the acquisition runs, selected by +case
acq_case_t acq_cases[6] = '{
    '{1600.0, 2.5e9, 1, 0, 1'b1, 30.0},
    '{-1600.0, -2.5e9, 2, 4096, 1'b1, 30.0},
    '{1600.0, -2.5e9, 3, 8192, 1'b1, 30.0},
    '{-1600.0, 2.5e9, 4, 12288, 1'b0, 30.0},
    '{1600.0, 2.5e9, 5, 0, 1'b1, 20.0},
    '{-1600.0, -2.5e9, 6, 0, 1'b1, 20.0}
};

task automatic acq_setup(input acq_case_t setting);
  seed = setting.seed;
  mode_16qam = setting.qam;
  esn0_db = setting.esn0;
  cd_ps_nm = setting.cd;
  kd_model_set("fo_hz", setting.fo);
  kd_model_set("dgd_ps", 30.0);
  kd_model_set("sf_phase", real'(setting.sf_phase));
  acq_random_sop(setting.seed);
  $display("acquisition: %s, CD %0.0f ps/nm, offset %0.2f GHz, DGD 30 ps, Es/N0 %0.1f dB, superframe phase %0d, seed %0d",
           setting.qam ? "16QAM" : "QPSK", setting.cd, setting.fo * 1e-9, setting.esn0,
           setting.sf_phase, setting.seed);
endtask

// Scan result against the channel at P = 128. CD_SCAN_RESULT carries no tolerance, so this limit
// is the tests' own.
localparam real CD_SCAN_TOLERANCE = 200.0;

task automatic expect_cd_near(input logic [15:0] addr, input real expected, input real tolerance,
                              input string name);
  logic [31:0] data;
  reg_read(addr, data);
  $display("[%0t] %s %0d ps/nm", $time, name, sign_extend16(data));
  if (abs_real(real'(sign_extend16(data)) - expected) > tolerance)
    tb_error($sformatf("%s %0d ps/nm, expected %0.0f within %0.0f", name, sign_extend16(data),
                       expected, tolerance));
endtask

// The fine loop has a time constant of thousands of clocks, so shortly after lock the increment
// is mostly the coarse estimate. No limit is given for it, so it is logged and the clean link is
// the check.
task automatic show_foe(input real fo);
  logic [31:0] data;
  real expected;
  real seen;
  reg_read(ADDR_FOE_INC_MON, data);
  seen = real'(signed'(data[23:0]));
  expected = fo / kd_model_get("symbol_rate") * 16777216.0;
  $display("RESULT foe_inc_mon=%0.0f offset_inc=%0.0f error=%0.2e rad per symbol", seen, expected,
           (seen - expected) / 16777216.0 * 2.0 * 3.14159265358979);
endtask

// Acquisition time under the specification's conditions, from the launch of SEQ_ENABLE to DD
// mode and to the rise of locked at the port
task automatic test_acq_time();
  int index;
  acq_case_t setting;
  bit done;
  longint total;
  longint reacqs;
  longint port_lock;

  if (!$value$plusargs("case=%d", index)) index = 0;
  setting = acq_case(index);
  void'($value$plusargs("cd=%f", setting.cd));
  void'($value$plusargs("fo=%f", setting.fo));
  void'($value$plusargs("sf_phase=%d", setting.sf_phase));
  void'($value$plusargs("esn0=%f", setting.esn0));
  if ($test$plusargs("worst_phase")) acq_find_worst_phase(setting);
  acq_setup(setting);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'h0);
  reg_write(ADDR_LLR, llr_scale_word);
  seq_launch(acq_mode(1'b1, 1'b1, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
  seq_poll(2 * ACQ_TARGET_CLOCKS, done);
  total = done ? acq_done - acq_start : -1;
  port_lock = port_lock_clocks(done);
  show_seq_log();
  read_counter(ADDR_REACQS, reacqs);
  if (done) show_state_times(reacqs == 0, 1'b1);
  $display("RESULT acq_clocks=%0d target=%0d case=%0d reacqs=%0d", total, ACQ_TARGET_CLOCKS,
           index, reacqs);
  if (!done) begin
    tb_error($sformatf("no DD with lock %0d clocks after the launch", 2 * ACQ_TARGET_CLOCKS));
    return;
  end
  expect_port_lock_after_dd();
  // DD adaptation starts at DD state time 128 and lock holds through DD, so the DD-mode time is
  // the register total less the last 128 clocks of DD.
  begin
    longint register_total;
    longint dd_mode;
    read_counter(ADDR_ACQ_TOTAL, register_total);
    dd_mode = register_total - (ACQ_DD_CLOCKS - ACQ_DD_MODE_AT);
    $display("RESULT acq_dd_lock_clocks=%0d port_lock_clocks=%0d target=%0d case=%0d (completion at %0d)",
             dd_mode, port_lock, ACQ_TARGET_CLOCKS, index, register_total);
    expect_acq_target("", dd_mode, port_lock);
  end
  expect_cd_near(ADDR_CD_SCAN_RESULT, setting.cd, CD_SCAN_TOLERANCE, "CD_SCAN_RESULT");
  expect_cd_near(ADDR_CD_IN_USE, setting.cd, CD_SCAN_TOLERANCE, "CD_IN_USE");
  expect_chain_scan();
  measure(4 * SF_WORDS);
  expect_clean_link(4 * SF_WORDS * P);
  show_foe(setting.fo);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// Acquisition with the CD scan on at the Es/N0 of the adaptive accuracy test, at the four
// corners of CD and offset of the case table in 16QAM. Only the time is judged, because the
// accuracy tests measure the BER. The target holds at P = 128. A reduced build takes the
// channel of seq_bring_up, because its scan metric is flat, and there it only has to acquire.
// +esn0= moves every corner to another Es/N0, for diagnosis.
task automatic test_acq_accuracy();
  int first;
  int last;
  int judged;
  longint worst;
  longint worst_port;
  longint most_reacqs;

  if ($value$plusargs("case=%d", first)) last = first;
  else begin
    first = 0;
    last  = 3;
  end
  worst       = 0;
  worst_port  = 0;
  most_reacqs = 0;
  judged      = 0;
  for (int index = first; index <= last; index++) begin
    acq_case_t setting;
    bit done;
    longint reacqs;
    longint register_total;
    longint dd_mode;
    longint port_lock;

    wait (!lock_open);
    setting = acq_case(index);
    setting.qam = 1'b1;
    if (!$value$plusargs("esn0=%f", setting.esn0)) setting.esn0 = accuracy_esn0();
    if (P < 128) begin
      setting.cd = 0.0;
      setting.fo = setting.fo / 8.0;
    end
    acq_setup(setting);
    configure_model();
    reset_dut(16);
    reg_write(ADDR_CD, 32'h0);
    reg_write(ADDR_LLR, llr_scale_16qam(setting.esn0));
    seq_launch(acq_mode(1'b1, 1'b1, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
    seq_poll(P < 128 ? 4 * ACQ_TARGET_CLOCKS + 8 * SF_WORDS : 2 * ACQ_TARGET_CLOCKS, done);
    show_seq_log();
    read_counter(ADDR_REACQS, reacqs);
    if (reacqs > most_reacqs) most_reacqs = reacqs;
    if (!done) begin
      $display("RESULT acq_accuracy case=%0d acq_dd_lock_clocks=-1 reacqs=%0d", index, reacqs);
      tb_error($sformatf("case %0d: no DD with lock at %0.2f dB", index, setting.esn0));
      continue;
    end
    show_state_times(reacqs == 0, 1'b1);
    read_counter(ADDR_ACQ_TOTAL, register_total);
    dd_mode = register_total - (ACQ_DD_CLOCKS - ACQ_DD_MODE_AT);
    port_lock = port_lock_clocks(done);
    if (dd_mode > worst) worst = dd_mode;
    if (port_lock > worst_port) worst_port = port_lock;
    judged++;
    $display("RESULT acq_accuracy case=%0d acq_dd_lock_clocks=%0d port_lock_clocks=%0d target=%0d reacqs=%0d",
             index, dd_mode, port_lock, ACQ_TARGET_CLOCKS, reacqs);
    if (P == 128) expect_acq_target($sformatf("case %0d: ", index), dd_mode, port_lock);
  end
  $display("RESULT acq_accuracy worst_dd_lock_clocks=%0d worst_port_lock_clocks=%0d most_reacqs=%0d acquired=%0d of %0d%s",
           worst, worst_port, most_reacqs, judged, last - first + 1,
           P == 128 ? "" : " (the target is judged at P = 128 only)");
  test_checked = judged == last - first + 1;
endtask

// CD register of the wrong sign with the scan off. The sequencer must time out, force the scan
// and lock; a later commit of an unrelated field must leave the scan result in use.
task automatic test_acq_wrong_cd();
  acq_case_t setting;
  bit done;
  longint reacqs;
  longint losses;
  logic [31:0] status;
  longint start;

  setting = '{1600.0, 0.0, seed, 0, 1'b0, 30.0};
  acq_setup(setting);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'(-int'(setting.cd)) & 32'h0000_FFFF);
  reg_write(ADDR_LLR, llr_scale_word);
  seq_launch(acq_mode(1'b1, 1'b0, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
  seq_poll(6 * ACQ_TARGET_CLOCKS, done);
  show_seq_log();
  read_counter(ADDR_REACQS, reacqs);
  $display("RESULT wrong_cd_clocks=%0d reacqs=%0d", done ? acq_done - acq_start : -1, reacqs);
  if (!done) begin
    tb_error("no DD with lock after a CD register of the wrong sign");
    return;
  end
  if (reacqs == 0) tb_error("locked without a reacquisition on a CD register of the wrong sign");
  reg_expect(ADDR_STATUS, 32'h1 << STATUS_SCAN_FORCED, 32'h1 << STATUS_SCAN_FORCED,
             "STATUS.SCAN_FORCED");
  expect_cd_near(ADDR_CD_SCAN_RESULT, setting.cd, CD_SCAN_TOLERANCE, "CD_SCAN_RESULT");
  expect_cd_near(ADDR_CD_IN_USE, setting.cd, CD_SCAN_TOLERANCE, "CD_IN_USE");
  measure(2 * SF_WORDS);
  expect_clean_link(2 * SF_WORDS * P);

  // unrelated commit after lock
  read_counter(ADDR_LOCK_LOSSES, losses);
  reg_write(ADDR_LLR, llr_scale_word);
  reg_write(ADDR_CMD, 32'h1);
  start = cycle;
  do begin
    reg_read(ADDR_STATUS, status);
    if (!status[STATUS_LOCKED] || !out_locked) begin
      tb_error($sformatf("lock dropped %0d clocks after an unrelated commit", cycle - start));
      break;
    end
  end while (status[STATUS_COMMIT_PENDING] && cycle - start < commit_wait);
  repeat (2 * LATENCY) @(posedge clk);
  expect_cd_near(ADDR_CD_IN_USE, setting.cd, CD_SCAN_TOLERANCE, "CD_IN_USE after the commit");
  measure(2 * SF_WORDS);
  expect_clean_link(2 * SF_WORDS * P);
  expect_counter(ADDR_LOCK_LOSSES, losses, "LOCK_LOSSES after the commit");
  expect_counter(ADDR_REACQS, reacqs, "REACQS after the commit");
  expect_no_saturation();
  test_checked = 1'b1;
endtask

import "DPI-C" function int kd_bx_chain_scan_result();
import "DPI-C" function int kd_bx_chain_scan_count();

// With +chain the scan model has run beside the design, and CD_SCAN_RESULT must be its result
task automatic expect_chain_scan();
  logic [31:0] data;
  if (!$test$plusargs("chain")) return;
  reg_read(ADDR_CD_SCAN_RESULT, data);
  $display("[%0t] CD scans in the chain model %0d, result %0d, CD_SCAN_RESULT %0d", $time,
           kd_bx_chain_scan_count(), kd_bx_chain_scan_result(), sign_extend16(data));
  if (sign_extend16(data) != kd_bx_chain_scan_result())
    tb_error($sformatf("CD_SCAN_RESULT %0d, the scan model gives %0d", sign_extend16(data),
                       kd_bx_chain_scan_result()));
endtask

// Lock with the sequencer at the condition of +case, without the timing figure
task automatic seq_bring_up(output bit done);
  acq_case_t setting;
  int index;
  if (!$value$plusargs("case=%d", index)) index = 0;
  setting = acq_case(index);
  if (P < 128) begin
    setting.cd = 0.0;
    setting.fo = setting.fo / 8.0;
  end
  acq_setup(setting);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'h0);
  reg_write(ADDR_LLR, llr_scale_word);
  // The scan runs at every P. At P = 16 its result is set by metric noise, and the residual CD
  // it leaves is under one symbol of spread, which the equalizer takes up.
  seq_launch(acq_mode(1'b1, 1'b1, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
  seq_poll(3 * ACQ_TARGET_CLOCKS + 8 * SF_WORDS, done);
  show_seq_log();
  if (!done) begin
    tb_error("no DD with lock from the sequencer");
    return;
  end
  $display("[%0t] acquired in %0d clocks", $time, acq_done - acq_start);
  measure(2 * SF_WORDS);
  expect_clean_link(2 * SF_WORDS * P);
endtask

// All-zero ADC input in mid-traffic with the sequencer on, then the signal back without reset.
// The return from LOS is one reacquisition. At P = 128 the pilot check can drop superframe lock
// before LOS qualifies, and that loss in DD is a reacquisition of its own, which starts the
// acquisition that ACQ_TOTAL then counts through LOS_WAIT.
task automatic test_acq_zero_input();
  bit done;
  logic [31:0] data;
  longint los_count;
  longint rise;
  longint fall;
  longint reacqs;
  longint losses;
  longint gap_start;
  longint gap_reacqs;
  longint gap_losses;
  longint state_sum;
  longint total;
  int state;

  seq_bring_up(done);
  if (!done) return;
  read_counter(ADDR_REACQS, reacqs);
  read_counter(ADDR_LOCK_LOSSES, losses);
  reg_read(ADDR_LOS, data);
  los_count = longint'(data[31:16]);

  @(posedge clk);
  kd_model_set("blank", 1.0);
  gap_start = cycle + 1;
  wait_los(1'b1, los_count + 200, rise);
  if (rise < 0) tb_error("STATUS.LOS not set in the gap");
  repeat (int'(los_count)) @(posedge clk);
  read_seq_state(state);
  read_counter(ADDR_REACQS, gap_reacqs);
  read_counter(ADDR_LOCK_LOSSES, gap_losses);
  $display("[%0t] in the gap: sequencer %s, STATUS 0x%08h, %0d reacquisitions and %0d lock losses before LOS_WAIT",
           $time, acq_state_names[state], seq_status, gap_reacqs - reacqs, gap_losses - losses);
  if (state != int'(SEQ_LOS_WAIT)) tb_error("sequencer not in LOS_WAIT during loss of signal");
  // LOS qualifies well inside the TIMING bound, so at most one reacquisition comes before it
  if (gap_reacqs - reacqs > 1)
    tb_error($sformatf("%0d reacquisitions before LOS_WAIT", gap_reacqs - reacqs));
  expect_saturation_zero("in the gap");

  @(posedge clk);
  kd_model_set("blank", 0.0);
  wait_los(1'b0, los_count + 200, fall);
  if (fall < 0) tb_error("STATUS.LOS still set after the return");
  acq_steps.delete();
  acq_start = cycle;
  seq_poll(3 * ACQ_TARGET_CLOCKS + 8 * SF_WORDS, done);
  show_seq_log();
  $display("RESULT zero_input_relock_clocks=%0d", done ? acq_done - acq_start : -1);
  if (!done) begin
    tb_error("no DD with lock after the signal returned");
    return;
  end
  show_state_times(gap_reacqs == reacqs, 1'b0);

  // With a reacquisition before LOS, ACQ_TOTAL runs from it, so it holds the wait in LOS_WAIT
  // and stays inside the clocks since the gap started.
  if (gap_reacqs != reacqs) begin
    logic [15:0] addr[6];
    addr = '{ADDR_ACQ_CD_SCAN, ADDR_ACQ_TIMING, ADDR_ACQ_CMA, ADDR_ACQ_FOE, ADDR_ACQ_FRAME,
             ADDR_ACQ_DD};
    state_sum = 0;
    foreach (addr[index]) begin
      longint value;
      read_counter(addr[index], value);
      state_sum += value;
    end
    read_counter(ADDR_ACQ_TOTAL, total);
    $display("[%0t] ACQ_TOTAL %0d, state times %0d, %0d clocks from the gap start to DD with lock",
             $time, total, state_sum, acq_done - gap_start);
    if (total <= state_sum + int'(los_count))
      tb_error($sformatf("ACQ_TOTAL %0d leaves out the LOS wait (state times %0d, LOS COUNT %0d)",
                         total, state_sum, los_count));
    if (total > acq_done - gap_start)
      tb_error($sformatf("ACQ_TOTAL %0d longer than the %0d clocks since the gap started", total,
                         acq_done - gap_start));
  end
  expect_chain_scan();
  expect_counter(ADDR_REACQS, gap_reacqs + 1, "REACQS after the return");
  measure(2 * SF_WORDS);
  expect_clean_link(2 * SF_WORDS * P);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// A polarization swap in the channel after lock. The frame must lose lock and the sequencer must
// reacquire without reset, counted once in REACQS.
task automatic test_acq_lock_loss();
  bit done;
  longint reacqs;
  longint losses;
  longint jump_clock;

  seq_bring_up(done);
  if (!done) return;
  read_counter(ADDR_REACQS, reacqs);
  read_counter(ADDR_LOCK_LOSSES, losses);
  reg_write(ADDR_IRQ_STATUS, 32'hFF);

  @(posedge clk);
  kd_model_set("sop_jump_deg", 180.0);
  jump_clock = cycle;
  acq_steps.delete();
  while (out_locked && cycle - jump_clock < 8 * SF_WORDS + LATENCY) @(posedge clk);
  if (out_locked) begin
    tb_error($sformatf("lock held %0d clocks after a polarization swap", cycle - jump_clock));
    return;
  end
  $display("[%0t] lock lost %0d clocks after the swap", $time, cycle - jump_clock);
  acq_start = cycle;
  seq_poll(3 * ACQ_TARGET_CLOCKS + 8 * SF_WORDS, done);
  show_seq_log();
  $display("RESULT lock_loss_relock_clocks=%0d", done ? acq_done - acq_start : -1);
  if (!done) begin
    tb_error("no DD with lock after the loss of lock");
    return;
  end
  show_state_times(1'b1, 1'b0);
  expect_chain_scan();
  expect_counter(ADDR_REACQS, reacqs + 1, "REACQS after the loss of lock");
  expect_counter(ADDR_LOCK_LOSSES, losses + 1, "LOCK_LOSSES after the loss of lock");
  reg_expect(ADDR_IRQ_STATUS, 32'h0E, 32'h0E, "IRQ_STATUS LOCK_LOST, LOCK_GAINED and REACQ");
  measure(2 * SF_WORDS);
  expect_clean_link(2 * SF_WORDS * P);
  expect_no_saturation();
  test_checked = 1'b1;
endtask

// The channel of accuracy_adapt at -2.5 GHz on seed 2, with an SOP at which the same-algorithm
// receiver loads the coarse offset 1.6e-2 rad per symbol off. The sequencer runs from reset.
// Every coarse load must lie within the kd_foe note's 0.006 rad per symbol of the channel
// offset, the error up to which the accuracy target holds. +draw=N takes another seed.
localparam real FOE_LOAD_BOUND = 0.006;

task automatic test_acq_foe_load();
  bit done;
  real full_ghz;
  real theta;
  real phi;
  real worst;
  mode_16qam = 1'b1;
  if (!$value$plusargs("draw=%d", seed)) seed = 2;
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = accuracy_esn0();
  if (!$value$plusargs("fo_ghz=%f", full_ghz)) full_ghz = -2.5;
  if (!$value$plusargs("sop_theta=%f", theta)) theta = 75.0;
  if (!$value$plusargs("sop_phi=%f", phi)) phi = 120.0;
  kd_model_set("fo_hz", offset_hz(full_ghz));
  kd_model_set("sop_theta_deg", theta);
  kd_model_set("sop_phi_deg", phi);
  llr_scale_word = llr_scale_16qam(esn0_db);
  configure_model();
  reset_dut(16);
  reg_write(ADDR_CD, 32'h0);
  reg_write(ADDR_LLR, llr_scale_word);
  reg_write(ADDR_FOE_LOOP, foe_loop_word);

  foe_load_errors.delete();
  foe_load_watch = 1'b1;
  seq_launch(acq_mode(1'b1, 1'b0, 1'b1, 1'b1), acq_adapt(1'b0, ADAPT_CMA));
  seq_poll(4 * ACQ_TARGET_CLOCKS + 8 * SF_WORDS, done);
  foe_load_watch = 1'b0;
  show_seq_log();

  worst = 0.0;
  foreach (foe_load_errors[index])
    if (abs_real(foe_load_errors[index]) > abs_real(worst)) worst = foe_load_errors[index];
  $display("RESULT foe_load draw=%0d sop=%0.0f,%0.0f fo_ghz=%0.2f esn0=%0.2f loads=%0d load_error=%0.5f bound=%0.4f rad per symbol acquired=%0b",
           seed, theta, phi, full_ghz, esn0_db, foe_load_errors.size(), worst, FOE_LOAD_BOUND,
           done);
  if (!done) tb_error("no DD with lock from the sequencer");
  if (foe_load_errors.size() == 0) tb_error("no exit from FOE was seen");
  foreach (foe_load_errors[index])
    if (abs_real(foe_load_errors[index]) > FOE_LOAD_BOUND)
      tb_error($sformatf("coarse load %0d is %0.5f rad per symbol off the channel, bound %0.4f",
                         index + 1, foe_load_errors[index], FOE_LOAD_BOUND));
  test_checked = 1'b1;
endtask

// SAME-POLARIZATION START
// A link on which CMA converges both outputs on one polarization, one symbol apart, so the first
// confirmation in FOE finds the same training on both outputs and the Y row is reinitialized.
// The field is SOP2 x DGD x SOP1 with fixed Jones matrices, rows of (real, imaginary) entries.
// Each draw fixes CD, offset, initial sampling phase and both matrices, and +noise=N fixes the
// noise seed in place of the suite seed. ADAPT is written with its reset value by the launch, so
// the configuration is the one of MODE alone.
localparam int SAME_POL_DRAWS = 4;
localparam real SAME_POL_CD[SAME_POL_DRAWS] = '{-1600.0, 1600.0, 1600.0, 1600.0};
localparam real SAME_POL_FO_HZ[SAME_POL_DRAWS] = '{2.5e9, 2.5e9, 2.5e9, -2.5e9};
localparam real SAME_POL_PHASE[SAME_POL_DRAWS] = '{0.3, 0.934, 0.934, 0.180};
typedef real jones_t[2][2][2];  // row, column, real and imaginary part

localparam real SAME_POL_SOP1[SAME_POL_DRAWS][2][2][2] = '{
    '{'{'{0.756662, -0.145767}, '{0.187157, 0.609251}},
      '{'{-0.187157, 0.609251}, '{0.756662, 0.145767}}},
    '{'{'{0.756662, -0.145767}, '{0.187157, 0.609251}},
      '{'{-0.187157, 0.609251}, '{0.756662, 0.145767}}},
    '{'{'{0.595610, 0.100468}, '{0.791953, 0.089246}},
      '{'{-0.791953, 0.089246}, '{0.595610, -0.100468}}},
    '{'{'{-0.667154, -0.413266}, '{-0.612162, -0.096818}},
      '{'{0.612162, -0.096818}, '{-0.667154, 0.413266}}}
};
localparam real SAME_POL_SOP2[SAME_POL_DRAWS][2][2][2] = '{
    '{'{'{0.593292, -0.608227}, '{-0.420668, 0.317968}},
      '{'{0.420668, 0.317968}, '{0.593292, 0.608227}}},
    '{'{'{0.593292, -0.608227}, '{-0.420668, 0.317968}},
      '{'{0.420668, 0.317968}, '{0.593292, 0.608227}}},
    '{'{'{-0.317863, 0.453034}, '{-0.306043, -0.774636}},
      '{'{0.306043, -0.774636}, '{-0.317863, -0.453034}}},
    '{'{'{-0.387261, -0.356556}, '{-0.507560, 0.682114}},
      '{'{0.507560, 0.682114}, '{-0.387261, 0.356556}}}
};
// Field of SOP2 x DGD x SOP1
task automatic set_jones_field(input real dgd_ps, input jones_t sop1, input jones_t sop2);
  kd_model_set("dgd_ps", dgd_ps);
  kd_model_set("jones_sop", 1.0);
  for (int row = 0; row < 2; row++)
    for (int col = 0; col < 2; col++) begin
      kd_model_set($sformatf("sop1_%0d%0d_re", row, col), sop1[row][col][0]);
      kd_model_set($sformatf("sop1_%0d%0d_im", row, col), sop1[row][col][1]);
      kd_model_set($sformatf("sop2_%0d%0d_re", row, col), sop2[row][col][0]);
      kd_model_set($sformatf("sop2_%0d%0d_im", row, col), sop2[row][col][1]);
    end
endtask

task automatic test_acq_same_pol();
  int draw;
  bit done;
  longint reacqs;
  longint reinits;
  longint register_total;
  longint dd_mode;
  longint port_lock;

  if (!$value$plusargs("draw=%d", draw)) draw = 1;
  void'($value$plusargs("noise=%d", seed));
  if (draw < 1 || draw > SAME_POL_DRAWS) begin
    tb_error($sformatf("no same-polarization draw %0d", draw));
    return;
  end
  mode_16qam = 1'b1;
  esn0_db = 16.0;
  cd_ps_nm = SAME_POL_CD[draw-1];
  clock_phase = SAME_POL_PHASE[draw-1];
  kd_model_set("fo_hz", SAME_POL_FO_HZ[draw-1]);
  set_jones_field(30.0, SAME_POL_SOP1[draw-1], SAME_POL_SOP2[draw-1]);
  $display("same-polarization start, draw %0d: 16QAM, %0.1f dB, CD %0.0f ps/nm, %0.1f GHz, DGD 30 ps, sampling phase %0.3f, seed %0d",
           draw, esn0_db, cd_ps_nm, SAME_POL_FO_HZ[draw-1] / 1.0e9, clock_phase, seed);
  configure_model();
  launch_from_reset(32'h0, 32'h0000_0E7F);
  seq_poll(2 * ACQ_TARGET_CLOCKS, done);
  if (!done) acq_done = cycle - 1;
  port_lock = port_lock_clocks(done);
  show_seq_log();
  read_counter(ADDR_REACQS, reacqs);
  read_counter(ADDR_REINITS, reinits);
  read_counter(ADDR_ACQ_TOTAL, register_total);
  dd_mode = register_total - (ACQ_DD_CLOCKS - ACQ_DD_MODE_AT);
  $display("RESULT acq_same_pol draw=%0d acq_dd_lock_clocks=%0d port_lock_clocks=%0d target=%0d reacqs=%0d reinits=%0d",
           draw, done ? dd_mode : -1, port_lock, ACQ_TARGET_CLOCKS, reacqs, reinits);
  if (!done) begin
    tb_error($sformatf("no DD with lock %0d clocks after the launch, %0d reacquisitions",
                       2 * ACQ_TARGET_CLOCKS, reacqs));
    return;
  end
  show_state_times(reacqs == 0, 1'b1);
  if (reacqs != 0) tb_error($sformatf("%0d reacquisitions before lock", reacqs));
  expect_acq_target("", dd_mode, port_lock);
  test_checked = 1'b1;
endtask

// DRAWS FROM A CASE FILE
// Each line of the case file is one draw: its name, Es/N0 in dB, CD in ps/nm, offset in GHz,
// initial sampling phase, DGD in ps, the CD register in ps/nm, MODE in hex, 1 when the
// acquisition target is judged, then SOP1 and SOP2, each as four (real, imaginary) entries in
// row order. The ADC lanes have the model's RMS of 30 LSB.
localparam string ACQ_DRAW_FILE = "dv/tests/cases/acq_draws.txt";
localparam int ACQ_DRAW_FIELDS = 25;
localparam int ACQ_DRAW_TIMED_POLL = 3 * ACQ_TARGET_CLOCKS;  // reaches the late locks of a miss
localparam int ACQ_DRAW_FORCED_POLL = 6 * ACQ_TARGET_CLOCKS;  // a timeout and a forced scan

// FIRST CMA VISIT
// +cma_bound=N also judges the first CMA visit, which must end within N clocks on a pass of the
// convergence test and a detection after it. 1,024 clocks and one superframe leave the rest of
// an acquisition its time within the target.
function automatic longint first_cma_clocks();
  for (int index = 0; index < acq_steps.size(); index++)
    if (acq_steps[index].state == int'(SEQ_CMA))
      return (index + 1 < acq_steps.size() ? acq_steps[index+1].clock : acq_done) -
             acq_steps[index].clock;
  return -1;
endfunction

function automatic void split_words(input string line, output string words[$]);
  int start;
  start = -1;
  for (int index = 0; index <= line.len(); index++) begin
    bit space;
    space = index == line.len() || line.getc(index) == 8'h20 || line.getc(index) == 8'h09 ||
        line.getc(index) == 8'h0A || line.getc(index) == 8'h0D;
    if (!space && start < 0) start = index;
    if (space && start >= 0) begin
      words.push_back(line.substr(start, index - 1));
      start = -1;
    end
  end
endfunction

task automatic read_acq_draw(input string name, output string words[$]);
  string path;
  string line;
  int file;
  path = ACQ_DRAW_FILE;
  void'($value$plusargs("draw_file=%s", path));
  file = $fopen(path, "r");
  if (file == 0) begin
    tb_error($sformatf("cannot open the case file %s", path));
    return;
  end
  while ($fgets(line, file) > 0) begin
    string fields[$];
    split_words(line, fields);
    if (fields.size() != 0 && fields[0] == name) begin
      words = fields;
      break;
    end
  end
  $fclose(file);
endtask

task automatic test_acq_draw();
  string name;
  string words[$];
  jones_t sop[2];
  logic [31:0] mode;
  logic [31:0] counts[8];
  bit timed;
  bit done;
  longint dd_mode;
  longint port_lock;
  longint reacqs;
  longint reinits;
  longint cma_clocks;
  int cma_bound;
  real pol_ber[NPOL];

  if (!$value$plusargs("draw=%s", name)) name = "D";
  if (!$value$plusargs("cma_bound=%d", cma_bound)) cma_bound = 0;
  void'($value$plusargs("noise=%d", seed));
  read_acq_draw(name, words);
  if (words.size() != ACQ_DRAW_FIELDS) begin
    tb_error($sformatf("no draw %s of %0d fields in the case file", name, ACQ_DRAW_FIELDS));
    return;
  end
  esn0_db = words[1].atoreal();
  cd_ps_nm = words[2].atoreal();
  clock_phase = words[4].atoreal();
  mode = 32'(words[7].atohex());
  timed = words[8].atoi() != 0;
  mode_16qam = mode[0];
  for (int index = 0; index < 16; index++)
    sop[index/8][index%8/4][index%4/2][index%2] = words[9+index].atoreal();
  kd_model_set("fo_hz", words[3].atoreal() * 1.0e9);
  set_jones_field(words[5].atoreal(), sop[0], sop[1]);
  $display("acquisition draw %s: %s, %0.1f dB, CD %0.0f ps/nm, %s GHz, DGD %s ps, sampling phase %0.3f, CD register %s ps/nm, MODE 0x%08h, seed %0d",
           name, mode_16qam ? "16QAM" : "QPSK", esn0_db, cd_ps_nm, words[3], words[5],
           clock_phase, words[6], mode, seed);
  configure_model();

  launch_from_reset(32'(words[6].atoi()) & 32'h0000_FFFF, mode);
  seq_poll(timed ? ACQ_DRAW_TIMED_POLL : ACQ_DRAW_FORCED_POLL, done);
  if (!done) acq_done = cycle - 1;
  dd_mode = polled_dd_clocks();
  port_lock = port_lock_clocks(done);
  show_seq_log();
  cma_clocks = first_cma_clocks();
  read_counter(ADDR_REACQS, reacqs);
  read_counter(ADDR_REINITS, reinits);
  if (done && reacqs == 0) show_state_times(1'b1, 1'b1);
  after_lock_ber(done, pol_ber);

  for (int index = 0; index < 8; index++) reg_read(ADDR_SAT_INGEST + 16'(4 * index), counts[index]);
  $display("RESULT acq_draw draw=%s first_cma_clocks=%0d dd_clocks=%0d port_lock_clocks=%0d target=%0d reacqs=%0d reinits=%0d lock_worst=%0d lock_limit=%0d ber_x=%0.2e ber_y=%0.2e sat_ingest=%0d sat_cdcomp=%0d sat_timing=%0d sat_mimo=%0d sat_adapt=%0d sat_foe=%0d sat_cpr=%0d sat_demap=%0d",
           name, cma_clocks, dd_mode, port_lock, timed ? ACQ_TARGET_CLOCKS : 0, reacqs, reinits, lock_worst,
           lock_worst_limit, pol_ber[0], pol_ber[1], counts[0], counts[1], counts[2], counts[3],
           counts[4], counts[5], counts[6], counts[7]);
  if (!done)
    tb_error($sformatf("no DD with lock %0d clocks after the launch, %0d reacquisitions",
                       timed ? ACQ_DRAW_TIMED_POLL : ACQ_DRAW_FORCED_POLL, reacqs));
  else if (timed) expect_acq_target("", dd_mode, port_lock);
  if (cma_bound > 0 && (cma_clocks < 0 || cma_clocks > cma_bound))
    tb_error($sformatf("first CMA visit of %0d clocks, bound %0d", cma_clocks, cma_bound));
  expect_saturation_zero("at the end");
  test_checked = 1'b1;
endtask

// SATURATION THROUGH THE CD SCAN
// A scan hypothesis far from the link's CD leaves a nearly Gaussian signal at the equalizer, which
// still holds its reset spike. The draw has -1,600 ps/nm on the link, so the +2,048 ps/nm
// hypothesis leaves 3,648 ps/nm. The sequencer runs from reset as in acq_same_pol. Every
// saturation counter must read zero and the input must stay in range.
// +noise=N fixes the noise seed in place of the suite seed and +rms=R sets the input RMS.
// +hold=N holds the +2,048 ps/nm set for N clocks instead, with the CD register at +2,048 and
// the sequencer, scan, adaptation and timing loop off, so the equalizer keeps its spike and the
// loop stands still as it does in the scan.
localparam real SAT_SCAN_CD = -1600.0;
localparam real SAT_SCAN_FO_HZ = -2.5e9;
localparam real SAT_SCAN_PHASE = 0.3;
localparam real SAT_SCAN_RMS = 30.0;
localparam int SAT_SCAN_HOLD_CD = 2048;
localparam real SAT_SCAN_SOP1[2][2][2] = '{
    '{'{-0.019594, -0.854382}, '{-0.360291, 0.373950}},
    '{'{0.360291, 0.373950}, '{-0.019594, 0.854382}}
};
localparam real SAT_SCAN_SOP2[2][2][2] = '{
    '{'{-0.867445, -0.325637}, '{0.098761, 0.362968}},
    '{'{-0.098761, 0.362968}, '{-0.867445, 0.325637}}
};

// Per stage, the RMS and the largest component in the scan, over clean words. With the reset
// spike the MIMO symbol before its clamp is 8 times an even T/2 sample, so the test also counts
// the symbols that leave the square of SYM_CLAMP and those that leave the passing region.
typedef struct {
  real    power;
  longint samples;
  int     peak;
} scan_stage_t;

scan_stage_t scan_stages[3];
longint scan_square_out;
longint scan_region_out;
longint scan_symbols;
bit scan_watch;
bit scan_every_state;  // watch outside CD_SCAN as well

function automatic void scan_stage_add(int stage, int re, int im);
  int mag_re;
  int mag_im;
  mag_re = re < 0 ? -re : re;
  mag_im = im < 0 ? -im : im;
  scan_stages[stage].power += real'(re) * real'(re) + real'(im) * real'(im);
  scan_stages[stage].samples += 2;
  if (mag_re > scan_stages[stage].peak) scan_stages[stage].peak = mag_re;
  if (mag_im > scan_stages[stage].peak) scan_stages[stage].peak = mag_im;
endfunction

function automatic void scan_spike_add(int re, int im);
  int mag_re;
  int mag_im;
  mag_re = 8 * (re < 0 ? -re : re);
  mag_im = 8 * (im < 0 ? -im : im);
  scan_symbols++;
  if (mag_re > SYM_CLAMP || mag_im > SYM_CLAMP) begin
    scan_square_out++;
    if (mag_re > SYM_AXIS_LIMIT || mag_im > SYM_AXIS_LIMIT
        || mag_re + mag_im > SYM_DIAGONAL_LIMIT)
      scan_region_out++;
  end
endfunction

task automatic scan_monitor();
  foreach (scan_stages[stage]) scan_stages[stage] = '{power: 0.0, samples: 0, peak: 0};
  scan_square_out = 0;
  scan_region_out = 0;
  scan_symbols = 0;
  while (scan_watch) begin
    @(posedge clk);
    if (!scan_every_state && dut.ctrl_all_seq.state != SEQ_CD_SCAN) continue;
    for (int pol = 0; pol < NPOL; pol++) begin
      if (dut.cdcomp_timing_sb.valid && dut.cdcomp_timing_sb.clean)
        for (int index = 0; index < S; index++)
          scan_stage_add(0, int'(dut.cdcomp_timing_data[pol][index].re),
                         int'(dut.cdcomp_timing_data[pol][index].im));
      if (dut.timing_mimo_sb.valid && dut.timing_mimo_sb.clean)
        for (int index = 0; index < T2; index++) begin
          scan_stage_add(1, int'(dut.timing_mimo_data[pol][index].re),
                         int'(dut.timing_mimo_data[pol][index].im));
          if (index % 2 == 0)
            scan_spike_add(int'(dut.timing_mimo_data[pol][index].re),
                           int'(dut.timing_mimo_data[pol][index].im));
        end
      if (dut.mimo_foe_sb.valid && dut.mimo_foe_sb.clean)
        for (int index = 0; index < P; index++)
          scan_stage_add(2, int'(dut.mimo_foe_data[pol][index].re),
                         int'(dut.mimo_foe_data[pol][index].im));
    end
  end
endtask

task automatic show_scan_stages();
  string names[3] = '{"cdcomp", "timing", "mimo"};
  int limits[3] = '{511, 511, SYM_CLAMP};
  foreach (scan_stages[stage]) begin
    real rms;
    rms = scan_stages[stage].samples == 0 ? 0.0
        : $sqrt(scan_stages[stage].power / real'(scan_stages[stage].samples));
    $display("RESULT sat_scan_stage %s rms=%0.1f peak=%0d peak_over_rms=%0.2f limit_over_rms=%0.2f components=%0d",
             names[stage], rms, scan_stages[stage].peak,
             rms > 0.0 ? real'(scan_stages[stage].peak) / rms : 0.0,
             rms > 0.0 ? real'(limits[stage]) / rms : 0.0, scan_stages[stage].samples);
  end
  $display("RESULT sat_scan_spike symbols=%0d outside_square=%0d outside_region=%0d", scan_symbols,
           scan_square_out, scan_region_out);
endtask

task automatic test_sat_scan();
  logic [31:0] counts[8];
  logic [31:0] clips;
  longint release_clock;
  int hold;
  logic [31:0] hold_mode;
  real rms;
  real clip_rate;
  bit done;
  bit saturated;

  if (!$value$plusargs("hold=%d", hold)) hold = 0;
  void'($value$plusargs("noise=%d", seed));
  if (!$value$plusargs("rms=%f", rms)) rms = SAT_SCAN_RMS;
  mode_16qam = 1'b1;
  esn0_db = 16.0;
  cd_ps_nm = SAT_SCAN_CD;
  clock_phase = SAT_SCAN_PHASE;
  kd_model_set("adc_rms", rms);
  kd_model_set("fo_hz", SAT_SCAN_FO_HZ);
  set_jones_field(30.0, SAT_SCAN_SOP1, SAT_SCAN_SOP2);
  $display("scan saturation: 16QAM, %0.1f dB, CD %0.0f ps/nm, %0.1f GHz, DGD 30 ps, sampling phase %0.3f, %0.1f LSB RMS, seed %0d",
           esn0_db, cd_ps_nm, SAT_SCAN_FO_HZ / 1.0e9, clock_phase, rms, seed);
  configure_model();

  @(posedge clk);
  rst_n <= 1'b0;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  release_clock = cycle;
  while (cycle - release_clock < ACQ_SETUP_AT) @(posedge clk);
  reg_write(ADDR_IRQ_MASK, 32'(1) << IRQ_LOCK_GAINED_BIT);
  if (hold > 0) begin
    hold_mode = acq_mode(1'b0, 1'b0, 1'b0, 1'b0);
    hold_mode[3] = 1'b0;
    reg_write(ADDR_CD, 32'(SAT_SCAN_HOLD_CD) & 32'h0000_FFFF);
    acq_commit(hold_mode, ADAPT_RESET);
    repeat (LATENCY) @(posedge clk);
    scan_every_state = 1'b1;
    scan_watch = 1'b1;
    fork
      scan_monitor();
    join_none
    repeat (hold) @(posedge clk);
    scan_watch = 1'b0;
    done = 1'b0;
  end else begin
    reg_write(ADDR_CD, 32'h0);
    scan_every_state = 1'b0;
    scan_watch = 1'b1;
    fork
      scan_monitor();
    join_none
    seq_launch(32'h0000_0E7F, ADAPT_RESET);
    seq_poll(2 * ACQ_TARGET_CLOCKS, done);
    if (!done) acq_done = cycle - 1;
    scan_watch = 1'b0;
    show_seq_log();
  end
  show_scan_stages();

  saturated = 1'b0;
  for (int index = 0; index < 8; index++) begin
    reg_read(ADDR_SAT_INGEST + 16'(4 * index), counts[index]);
    if (counts[index] != 0) saturated = 1'b1;
  end
  reg_read(ADDR_CLIPS, clips);
  clip_rate = real'(clips) / (real'(cycle - release_clock) * real'(NLANE * S));
  $display(
      "RESULT sat_scan rms=%0.1f seed=%0d hold=%0d clip_rate=%0.2e acquired=%0b ingest %0d cdcomp %0d timing %0d mimo %0d adapt %0d foe %0d cpr %0d demap %0d",
      rms, seed, hold, clip_rate, done, counts[0], counts[1], counts[2], counts[3], counts[4], counts[5],
      counts[6], counts[7]);
  if (saturated)
    tb_error($sformatf(
             "saturation: ingest %0d cdcomp %0d timing %0d mimo %0d adapt %0d foe %0d cpr %0d demap %0d",
             counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6],
             counts[7]));
  if (clip_rate > SAT_CLIP_LIMIT)
    tb_error($sformatf("clip rate %0.2e, the input is outside the specified range", clip_rate));
  test_checked = 1'b1;
endtask

task automatic run_acq_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "adapt_blind": test_adapt_blind();
    "adapt_same_pol": test_adapt_same_pol();
    "adapt_align": test_adapt_align();
    "adapt_sop_track": test_adapt_sop_track();
    "adapt_cog": test_adapt_cog();
    "acq_time": test_acq_time();
    "acq_accuracy": test_acq_accuracy();
    "acq_wrong_cd": test_acq_wrong_cd();
    "acq_zero_input": test_acq_zero_input();
    "acq_lock_loss": test_acq_lock_loss();
    "timing_low_snr": test_timing_low_snr();
    "adapt_dgd": test_adapt_dgd();
    "acq_foe_load": test_acq_foe_load();
    "timing_step_low_snr": test_timing_step_low_snr();
    "acq_same_pol": test_acq_same_pol();
    "acq_draw": test_acq_draw();
    "sat_scan": test_sat_scan();
    "frame_zero_energy": test_frame_zero_energy();
    default: found = 1'b0;
  endcase
endtask

// Noise, then valid all-zero words while adaptation starts. Neither holds a training, so
// kd_frame must report no detection and kd_adapt no singularity. LOS stays low because COUNT
// is at its maximum.
task automatic test_frame_zero_energy();
  localparam int ZERO_CLOCKS = 300;
  logic [31:0] status;
  logic [31:0] position;
  longint reinits;
  longint reacqs;
  longint release_clock;
  longint zero_start;
  longint start_flags;
  longint locked_beats;
  bit watching;

  esn0_db = -60.0;  // 30 LSB RMS of noise and no signal to speak of
  kd_model_set("adc_rms", 30.0);
  configure_model();
  reset_dut(16);
  release_clock = cycle - RESET_SYNC_CLOCKS - 1;
  while (cycle < release_clock + 30) @(posedge clk);

  start_flags = 0;
  locked_beats = 0;
  watching = 1'b1;
  fork
    while (watching) begin
      @(posedge clk);
      if (m_axis_tvalid && m_axis_tuser[P-1:0] != '0) start_flags++;
      if (m_axis_tvalid && m_axis_tuser[LOCK_BIT]) locked_beats++;
    end
  join_none

  reg_write(ADDR_LOS, 32'hFFFF_0040);
  reg_write(ADDR_MODE, 32'h0000_0040);
  reg_write(ADDR_CMD, 32'h1);
  wait_commit_done();

  @(posedge clk);
  kd_model_set("blank", 1.0);
  zero_start = cycle + 1;
  while (cycle < zero_start + 10) @(posedge clk);
  reg_write(ADDR_MODE, 32'h0000_0050);
  reg_write(ADDR_CMD, 32'h1);
  wait_commit_done();
  repeat (ZERO_CLOCKS) @(posedge clk);
  watching = 1'b0;

  read_counter(ADDR_REINITS, reinits);
  read_counter(ADDR_REACQS, reacqs);
  reg_read(ADDR_STATUS, status);
  reg_read(ADDR_SF_POS, position);
  $display("RESULT frame_zero_energy reinits=%0d reacqs=%0d start_flags=%0d locked_beats=%0d status=0x%08h sf_pos=0x%08h zero_from=%0d end=%0d",
           reinits, reacqs, start_flags, locked_beats, status, position, zero_start, cycle);
  if (reinits != 0) tb_error($sformatf("REINITS is %0d on noise and all-zero input", reinits));
  if (reacqs != 0) tb_error($sformatf("REACQS is %0d with the sequencer off", reacqs));
  if (status[STATUS_LOS]) tb_error("STATUS.LOS set with COUNT at 65,535");
  if (status[STATUS_LOCKED]) tb_error("STATUS.LOCKED set without a training");
  if (position[16]) tb_error("SF_POS valid without a training");
  if (start_flags != 0) tb_error($sformatf("%0d beats with a superframe start flag", start_flags));
  if (locked_beats != 0) tb_error($sformatf("%0d beats with locked high", locked_beats));
  show_saturation("at the end");
  test_checked = 1'b1;
endtask
