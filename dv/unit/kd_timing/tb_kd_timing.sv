module tb_kd_timing;
  import kd_pkg::*;
  import kd_timing_pkg::*;

  import "DPI-C" function void tbt_setup(
    input int  p,
    input int  seed,
    input real ppm,
    input real phase,
    input real dgd,
    input real sop_deg,
    input real noise
  );
  import "DPI-C" function void tbt_step(input int clkctl);
  import "DPI-C" function int tbt_data(
    input int pol,
    input int index,
    input int imag
  );
  import "DPI-C" function int tbt_bin(
    input int pol,
    input int index,
    input int imag
  );
  import "DPI-C" function void tbt_cyclic_config(
    input int lag,
    input int first,
    input int last,
    input int window,
    input int taper
  );
  import "DPI-C" function void tbt_cyclic_update(input int valid);
  import "DPI-C" function real tbt_cyclic(input int which);
  import "DPI-C" function void tbt_out_sample(
    input int pol,
    input int index,
    input int re,
    input int im
  );
  import "DPI-C" function real tbt_out_timing(
    input longint word,
    input int which
  );
  import "DPI-C" function real tbt_phase();
  import "DPI-C" function real tbt_drift();
  import "DPI-C" function void tbt_resamp_coef(
    input int phase,
    input int tap,
    input int value
  );
  import "DPI-C" function void tbt_farrow_reset();
  import "DPI-C" function void tbt_farrow_push();
  import "DPI-C" function real tbt_farrow_expect(
    input int pol,
    input longint word,
    input int index,
    input int imag,
    input int mu
  );
  import "DPI-C" function int tbt_farrow_peak(
    input int pol,
    input longint word,
    input int index,
    input int mu
  );

  // SETTINGS
  localparam int UPSTREAM = 26;  // clocks from the synthesizer to the bins, as in kd_top
  localparam int METRIC_DEPTH = 22;
  localparam int ERROR_DEPTH = 22;
  localparam int WINDOW = 256 / P;
  localparam int RING = 64;
  localparam int P_INDEX = $clog2(P / 16);
  localparam int LAG = TED_LAG[P_INDEX];
  localparam int FIRST = TED_FIRST[P_INDEX];
  localparam int LAST = TED_LAST[P_INDEX];
  localparam int TAPER = TED_TAPER[P_INDEX];
  localparam real PPM = 20.0e-6;
  localparam real DGD_SYMBOLS = 30.0e-12 * 49.152e9;
  localparam int WATCHDOG = 80000;

  // Mask, the P = 128 frequencies over the input sample rate of 61.44 GS/s
  localparam real PASS_EDGE = 24.6 / 61.44;
  localparam real STOP_EDGE = 36.8 / 61.44;
  localparam real PASS_TOL_DB = 0.1;
  localparam real STOP_DB = -40.0;

  // Godard fading case
  localparam real DET_MIN_RATIO = 0.5;
  localparam real TRACE_MAX_RATIO = 0.25;

  // Tones
  localparam int WORDS = 20;
  localparam int M = WORDS * T2;
  localparam real AMPLITUDE = 400.0;

  // Static bias, outputs wanted this far behind the TED lock point
  localparam real TARGET = 0.2;

  // Closed loop
  localparam int LOCK_BOUND = 512;
  localparam real LOW_SNR_DB = 9.0;
  localparam int LOW_SNR_SYMBOLS = 2 ** 20;  // per polarization after the lock bound
  localparam int LOW_SNR_CLOCKS = LOCK_BOUND + LOW_SNR_SYMBOLS / P > 12000
      ? LOCK_BOUND + LOW_SNR_SYMBOLS / P : 12000;

  // Loss of lock, the synthesizer held off the loop word with a slip of 0.01 T/2 per clock from
  // LOSS_AT. The indicator must fall within two lengths of the locked filter, plus the detector
  // depth and the 50 clocks in which the slip first takes the error to half a T/2 sample.
  localparam int LOSS_AT = 1200;
  localparam int LOSS_SLIP_WORD = 83886 / P;
  localparam int LOSS_FILTER = 4096 / P;
  localparam int LOSS_BOUND = 2 * LOSS_FILTER + 72;

  // Control-word clamp, a slip of 0.1 T/2 per clock with the synthesizer held
  localparam real CLAMP_PPM = 3000.0e-6 * 16 / P;
  localparam int CLAMP_CLOCKS = 1000;
  localparam int CLAMP_HOLD = 500;
  localparam int P_NORM = $clog2(128 / P);
  localparam int CLAMP_KP_SHIFT = 3 + P_NORM;
  localparam int CLAMP_KI_SHIFT = 5 + P_NORM;
  localparam int CLKCTL_MAX = 2 ** (CLKCTL_W - 1) - 1;
  localparam int CLKCTL_MIN = -(2 ** (CLKCTL_W - 1));

  // Interpolator at fixed fine phases, set through the COG with an all-zero detector input
  localparam int FINE_PHASES = 6;
  localparam int FINE_PHASE[FINE_PHASES] = '{-448, -160, 0, 96, 320, 500};
  localparam int FARROW_WORDS = 48;
  // Worst-case sum of |weight error| in 2**-10 from the roundings of t2, t3 and the sixths
  localparam real WEIGHT_ERROR_SUM = 5.1;

  // DUT
  logic                               clk;
  logic                               rst_n;
  kd_smp_t     [    NPOL-1:0][ S-1:0] cdcomp_timing_data;
  kd_sb_t                             cdcomp_timing_sb;
  kd_bin_t     [    NPOL-1:0][ N-1:0] cdcomp_timing_bins;
  kd_sb_t                             cdcomp_timing_bins_sb;
  logic                               cdcomp_timing_bins_new;
  kd_cfg_t                            ctrl_all_cfg;
  kd_seq_t                            ctrl_all_seq;
  logic signed [   COG_W-1:0]         adapt_timing_cog;
  kd_smp_t     [    NPOL-1:0][T2-1:0] timing_mimo_data;
  kd_sb_t                             timing_mimo_sb;
  logic        [METRIC_W-1:0]         timing_cdcomp_metric;
  logic                               timing_cdcomp_metric_valid;
  logic signed [CLKCTL_W-1:0]         timing_synth_clkctl;
  logic                               timing_ctrl_locked;
  logic                               timing_ctrl_sat;

  kd_timing u_dut (.*);


  // CLOCK AND WATCHDOG
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1.3 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // STIMULUS RING
  // Words are made at the synthesizer and reach the unit UPSTREAM clocks later.
  kd_smp_t [NPOL-1:0][S-1:0] ring_data                     [RING];
  kd_bin_t [NPOL-1:0][N-1:0] ring_bins                     [RING];
  real                       ring_det                      [RING];
  real                       ring_angle                    [RING];
  real                       ring_trace_re                 [RING];
  real                       ring_trace_im                 [RING];
  longint                    word_made;
  int                        errors;
  bit                        trace;
  // Six bin pairs leave the P = 16 detector noisy, and its settings trade speed for damping.
  int                        kp_shift = 6;
  int                        ki_shift = (P == 16) ? 9 : 8;

  task automatic make_word(input bit hold_synth = 1'b0, input int held_word = 0);
    int slot = int'(word_made % RING);
    tbt_step(hold_synth ? held_word : int'(timing_synth_clkctl));
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int i = 0; i < S; i++) begin
        ring_data[slot][pol][i].re = SMP_W'(tbt_data(pol, i, 0));
        ring_data[slot][pol][i].im = SMP_W'(tbt_data(pol, i, 1));
      end
      for (int k = 0; k < N; k++) begin
        ring_bins[slot][pol][k].re = BIN_W'(tbt_bin(pol, k, 0));
        ring_bins[slot][pol][k].im = BIN_W'(tbt_bin(pol, k, 1));
      end
    end
    tbt_cyclic_update(1);
    ring_det[slot]      = tbt_cyclic(0);
    ring_angle[slot]    = tbt_cyclic(1);
    ring_trace_re[slot] = tbt_cyclic(2);
    ring_trace_im[slot] = tbt_cyclic(3);
    word_made++;
  endtask

  // Drives the word made UPSTREAM words ago, or an invalid word while the pipe fills.
  task automatic drive_word(input bit commit, input bit drop = 1'b0);
    longint word = word_made - 1 - UPSTREAM;
    cdcomp_timing_sb        = SB_IDLE;
    cdcomp_timing_sb.commit = commit;
    if (word >= 0 && !drop) begin
      cdcomp_timing_data     = ring_data[int'(word%RING)];
      cdcomp_timing_bins     = ring_bins[int'(word%RING)];
      cdcomp_timing_sb.valid = 1'b1;
      cdcomp_timing_sb.clean = 1'b1;
      cdcomp_timing_sb.tag   = word[0];
    end else begin
      cdcomp_timing_data = '0;
      cdcomp_timing_bins = '0;
    end
    cdcomp_timing_bins_sb = cdcomp_timing_sb;
  endtask

  task automatic reset_dut();
    rst_n                 = 1'b0;
    cdcomp_timing_data    = '0;
    cdcomp_timing_bins    = '0;
    cdcomp_timing_sb      = SB_IDLE;
    cdcomp_timing_bins_sb = SB_IDLE;
    cdcomp_timing_bins_new = 1'b0;
    ctrl_all_seq          = '0;
    ctrl_all_seq.timing_track = 1'b1;
    adapt_timing_cog      = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic set_config(input bit timing_enable);
    ctrl_all_cfg                 = '0;
    ctrl_all_cfg.timing_enable   = timing_enable;
    ctrl_all_cfg.timing_kp_shift = 4'(kp_shift);
    ctrl_all_cfg.timing_ki_shift = 4'(ki_shift);
  endtask

  function automatic real wrap(input real value);
    return value - $floor(value + 0.5);
  endfunction

  function automatic real absr(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real db(input real value);
    return 20.0 * $log10(value);
  endfunction

  // RESAMPLER MASK
  // A complex tone on X and its mirror on Y, with the loop off so the fine phase stays at zero.
  task automatic test_resampler();
    int fails = 0;
    real worst_pass = 0.0, worst_stop = -200.0;

    $display("resampler mask: pass |f| <= %0.4f, stop from %0.4f of the input rate", PASS_EDGE,
             STOP_EDGE);
    reset_dut();
    set_config(1'b0);
    for (int r = -200; r <= 200; r += 8) begin
      real f_in = 1.6 * r / M;
      real acc_re[NPOL][8], acc_im[NPOL][8];
      longint n = 0;
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int k = 0; k < 8; k++) begin
          acc_re[pol][k] = 0.0;
          acc_im[pol][k] = 0.0;
        end
      end
      for (int clock = 0; clock < WORDS + TIMING_DEPTH + 4; clock++) begin
        cdcomp_timing_sb        = SB_IDLE;
        cdcomp_timing_sb.valid  = 1'b1;
        cdcomp_timing_sb.clean  = 1'b1;
        cdcomp_timing_sb.commit = (r == -200 && clock == 0);
        cdcomp_timing_bins_sb   = SB_IDLE;
        cdcomp_timing_bins      = '0;
        for (int i = 0; i < S; i++) begin
          real arg = 2.0 * 3.14159265358979 * f_in * real'(n + i);
          cdcomp_timing_data[0][i].re = SMP_W'($rtoi($floor(AMPLITUDE * $cos(arg) + 0.5)));
          cdcomp_timing_data[0][i].im = SMP_W'($rtoi($floor(AMPLITUDE * $sin(arg) + 0.5)));
          cdcomp_timing_data[1][i].re = cdcomp_timing_data[0][i].re;
          cdcomp_timing_data[1][i].im = -cdcomp_timing_data[0][i].im;
        end
        n += S;
        if (clock >= TIMING_DEPTH + 4) begin
          int word = clock - TIMING_DEPTH - 4;
          for (int pol = 0; pol < NPOL; pol++) begin
            for (int q = 0; q < T2; q++) begin
              int index = word * T2 + q;
              for (int k = 0; k < 8; k++) begin
                // output bin of prototype image k, the Y tone sits at the mirrored bins
                real f_out = (pol == 0 ? 1.0 : -1.0) * (f_in + real'(k)) / 1.6;
                real arg = -2.0 * 3.14159265358979 * f_out * real'(index);
                real y_re = real'(timing_mimo_data[pol][q].re);
                real y_im = real'(timing_mimo_data[pol][q].im);
                acc_re[pol][k] += y_re * $cos(arg) - y_im * $sin(arg);
                acc_im[pol][k] += y_re * $sin(arg) + y_im * $cos(arg);
              end
            end
          end
        end
        @(negedge clk);
      end
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int k = 0; k < 8; k++) begin
          real image = (k < 4) ? f_in + real'(k) : f_in + real'(k) - 8.0;
          real gain_db = db(
              $sqrt(acc_re[pol][k] ** 2 + acc_im[pol][k] ** 2) / (M * AMPLITUDE) + 1.0e-9
          );
          if (k == 0 && absr(f_in) <= PASS_EDGE) begin
            if (absr(gain_db) > worst_pass) worst_pass = absr(gain_db);
            if (absr(gain_db) > PASS_TOL_DB) begin
              $display("ERROR: pol %0d tone %0.4f: passband gain %0.3f dB", pol, f_in, gain_db);
              fails++;
            end
          end
          if (k != 0 && absr(image) >= STOP_EDGE) begin
            if (gain_db > worst_stop) worst_stop = gain_db;
            if (gain_db > STOP_DB) begin
              $display("ERROR: pol %0d tone %0.4f: image at %0.4f is %0.1f dB", pol, f_in, image,
                       gain_db);
              fails++;
            end
          end
        end
      end
    end
    $display("resampler mask: worst passband deviation %0.3f dB, worst stopband %0.1f dB",
             worst_pass, worst_stop);
    if (timing_ctrl_sat) begin
      $display("ERROR: saturation event on an in-range tone");
      fails++;
    end
    errors += fails;
  endtask

  // TED AGAINST THE DOUBLE-PRECISION CYCLIC CORRELATION
  // Per block the metric and the error must match the reference, then the average
  // magnitudes at zero DGD and at 30 ps with a 45 degree SOP are compared.
  task automatic run_open_loop(input real dgd, input real sop_deg, input int blocks,
                               output real mean_metric, output real mean_trace);
    int count = 0;
    int fails = 0;
    real sum_metric = 0.0, sum_trace_re = 0.0, sum_trace_im = 0.0;
    real worst_rel = 0.0, worst_angle = 0.0;

    reset_dut();
    set_config(1'b0);
    tbt_setup(P, 7, 0.0, 0.3, dgd, sop_deg, 0.0);
    tbt_cyclic_config(LAG, FIRST, LAST, WINDOW, TAPER);
    word_made = 0;
    for (int clock = 0; clock < blocks + UPSTREAM + METRIC_DEPTH + 4; clock++) begin
      make_word();
      drive_word(clock == 0);
      if (u_dut.u_ted.ted_loop_valid) begin
        longint word = word_made - 1 - UPSTREAM - ERROR_DEPTH;
        int slot = int'(word % RING);
        real expect_error = wrap(ring_angle[slot] - real'(TED_BIAS[P_INDEX]) / 1048576.0) * 65536.0;
        real diff = absr(
            wrap((real'(u_dut.u_ted.ted_loop_error) - expect_error) / 65536.0)
        ) * 65536.0;
        if (diff > worst_angle) worst_angle = diff;
        if (diff > 64.0) begin
          $display("ERROR: block %0d: TED error %0d, reference %0.1f", word,
                   u_dut.u_ted.ted_loop_error, expect_error);
          fails++;
        end
      end
      if (timing_cdcomp_metric_valid) begin
        longint word = word_made - 1 - UPSTREAM - METRIC_DEPTH;
        int slot = int'(word % RING);
        real expect_metric = ring_det[slot] / 65536.0 / real'(WINDOW * WINDOW);
        real rel = absr(real'(timing_cdcomp_metric) - expect_metric) / (expect_metric + 64.0);
        if (rel > worst_rel) worst_rel = rel;
        if (rel > 0.01) begin
          $display("ERROR: block %0d: metric %0d, reference %0.1f", word, timing_cdcomp_metric,
                   expect_metric);
          fails++;
        end
        sum_metric += real'(timing_cdcomp_metric);
        sum_trace_re += ring_trace_re[slot];
        sum_trace_im += ring_trace_im[slot];
        count++;
      end
      @(negedge clk);
    end
    if (count < blocks - WINDOW - 8) begin
      $display("ERROR: only %0d metric words", count);
      fails++;
    end
    mean_metric = sum_metric / count;
    mean_trace  = $sqrt(sum_trace_re ** 2 + sum_trace_im ** 2) / count;
    $display(
        "open loop dgd %0.3f T sop %0.0f: %0d blocks, metric %0.1f, Godard sum %0.1f, worst metric error %0.4f, worst angle error %0.1f LSB",
        dgd, sop_deg, count, mean_metric, mean_trace, worst_rel, worst_angle);
    errors += fails;
  endtask

  task automatic test_ted();
    real metric_plain, trace_plain, metric_dgd, trace_dgd;
    run_open_loop(0.0, 0.0, 200, metric_plain, trace_plain);
    run_open_loop(DGD_SYMBOLS, 45.0, 200, metric_dgd, trace_dgd);
    $display("Godard case: determinant keeps %0.3f, plain Godard sum keeps %0.3f",
             metric_dgd / metric_plain, trace_dgd / trace_plain);
    if (metric_dgd / metric_plain < DET_MIN_RATIO) begin
      $display("ERROR: determinant magnitude fell to %0.3f at 30 ps DGD",
               metric_dgd / metric_plain);
      errors++;
    end
    if (trace_dgd / trace_plain > TRACE_MAX_RATIO) begin
      $display("ERROR: plain Godard sum did not fade (%0.3f)", trace_dgd / trace_plain);
      errors++;
    end
  endtask

  // CLOSED LOOP
  // The synthesizer model follows the interface contract, +20 ppm and 0.3 sample at start.
  // With cog_gain > 0 the testbench closes the equalizer centre-of-gravity loop as well: the
  // measured output phase against cog_target is integrated into adapt_timing_cog.
  task automatic run_closed_loop(input real ppm, input real phase, input int clocks,
                                 input real cog_target, input real cog_gain,
                                 input bit disturb, output int lock_clock, output real mean_clkctl,
                                 output real mean_out_phase, output real mean_fine,
                                 output real mean_cog, output real cog_drift);
    int sat_count = 0;
    int unlock_after = 0;
    real sum_clkctl = 0.0, sum_phase = 0.0, sum_fine = 0.0, sum_cog = 0.0;
    int n_clkctl = 0, n_phase = 0, n_fine = 0;
    real cog_state = 0.0;
    real cog_early = 0.0;
    int  n_early = 0;
    int  tail = 1000;

    reset_dut();
    set_config(1'b1);
    tbt_setup(P, 11, ppm, phase, 0.0, 0.0, 2.0);
    tbt_cyclic_config(LAG, FIRST, LAST, WINDOW, TAPER);
    word_made  = 0;
    lock_clock = -1;
    for (int clock = 0; clock < clocks; clock++) begin
      make_word();
      // One invalid word, then a freeze, both after lock and well ahead of the measured tail.
      drive_word(clock == 0, disturb && clock == 700);
      ctrl_all_seq.freeze = disturb && clock >= 760 && clock < 800;
      adapt_timing_cog = COG_W'($rtoi(cog_state));
      if (trace && clock % 16 == 0) begin
        $display("clock %0d phase %0.3f clkctl %0d ted %0d turns %0d err %0d fine %0d locked %0d",
                 clock, tbt_phase(), timing_synth_clkctl, u_dut.u_ted.ted_loop_error,
                 u_dut.u_loop.loop_turns, u_dut.u_loop.loop_error_l1, u_dut.u_loop.loop_phase,
                 timing_ctrl_locked, " metric %0d weak %0d", timing_cdcomp_metric,
                 u_dut.u_ted.ted_weak_b22);
      end
      if (timing_ctrl_locked && lock_clock < 0) lock_clock = clock;
      if (lock_clock >= 0 && !timing_ctrl_locked) unlock_after++;
      if (timing_ctrl_sat) sat_count++;
      if (timing_mimo_sb.clean && clock % 8 == 0) begin
        longint word = word_made - 1 - UPSTREAM - TIMING_DEPTH;
        real out_phase;
        for (int pol = 0; pol < NPOL; pol++) begin
          for (int q = 0; q < T2; q++) begin
            tbt_out_sample(pol, q, int'(timing_mimo_data[pol][q].re),
                           int'(timing_mimo_data[pol][q].im));
          end
        end
        out_phase = tbt_out_timing(word, 0);
        if (cog_gain > 0.0 && clock > clocks / 8) begin
          cog_state += cog_gain * wrap(out_phase - cog_target) * 65536.0;
        end
        if (clock >= clocks - tail) begin
          sum_phase += out_phase;
          n_phase++;
        end
      end
      if (clock >= clocks - tail) begin
        sum_clkctl += real'(u_dut.u_loop.loop_acc) / 4194304.0;
        sum_fine += real'(u_dut.u_loop.loop_phase);
        sum_cog += cog_state;
        n_clkctl++;
        n_fine++;
      end
      if (clock >= clocks - 2 * tail && clock < clocks - tail) begin
        cog_early += cog_state;
        n_early++;
      end
      @(negedge clk);
    end
    mean_clkctl = sum_clkctl / n_clkctl;
    mean_out_phase = sum_phase / n_phase;
    mean_fine = sum_fine / n_fine / 1024.0;
    mean_cog = sum_cog / n_clkctl / 65536.0;
    cog_drift = mean_cog - cog_early / n_early / 65536.0;
    if (sat_count != 0) begin
      $display("ERROR: %0d saturation events in the closed loop", sat_count);
      errors++;
    end
    if (lock_clock >= 0 && unlock_after != 0) begin
      $display("ERROR: lock dropped for %0d clocks after it was first reached", unlock_after);
      errors++;
    end
  endtask

  task automatic test_closed_loop(input real ppm, input real phase);
    int lock_clock;
    real mean_clkctl, mean_phase, mean_fine, mean_cog, cog_drift;
    run_closed_loop(ppm, phase, 2000, 0.0, 0.0, 1'b1, lock_clock, mean_clkctl, mean_phase,
                    mean_fine, mean_cog, cog_drift);
    $display(
        "closed loop %0.1f ppm, phase %0.2f: lock at clock %0d, integral %0.1f (expect %0.1f), output phase %0.4f T/2, fine phase %0.4f T/2, COG %0.4f T/2 (drift %0.4f)",
        ppm * 1.0e6, phase, lock_clock, mean_clkctl, ppm * 16777216.0, mean_phase, mean_fine,
        mean_cog, cog_drift);
    if (lock_clock < 0 || lock_clock > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks (lock at %0d)", LOCK_BOUND, lock_clock);
      errors++;
    end
    if (absr(mean_clkctl - ppm * 16777216.0) > 0.2 * absr(ppm * 16777216.0)) begin
      $display("ERROR: loop integral settled at %0.1f", mean_clkctl);
      errors++;
    end
    if (absr(mean_phase) > 0.05) begin
      $display("ERROR: output T/2 samples sit %0.4f T/2 off the symbol grid", mean_phase);
      errors++;
    end
  endtask

  // LOW SNR
  // QPSK at 9 dB Es/N0 from +20 ppm. After the first lock the loop must hold lock and stay on its
  // lock point, so the sampling phase may not move by half a T/2 sample or more.
  task automatic run_low_snr(input int seed, input real esn0_db, input int clocks);
    int  lock_clock = -1;
    int  losses = 0;
    int  worst_clock = 0;
    bit  was_locked = 1'b0;
    real noise;
    real drift_at_lock = 0.0;
    real worst = 0.0;
    int  peak_level = 0;

    // Es/N0 = 64^2 / (2 noise^2 x 0.8) for unit-energy pulses at 5/4 samples per symbol
    noise = $sqrt(64.0 * 64.0 / (1.6 * $pow(10.0, esn0_db / 10.0)));
    reset_dut();
    set_config(1'b1);
    tbt_setup(P, seed, PPM, 0.3, 0.0, 0.0, noise);
    tbt_cyclic_config(LAG, FIRST, LAST, WINDOW, TAPER);
    word_made = 0;
    for (int clock = 0; clock < clocks; clock++) begin
      make_word();
      drive_word(clock == 0);
      if (timing_ctrl_locked && lock_clock < 0) begin
        lock_clock    = clock;
        drift_at_lock = tbt_drift();
      end
      if (was_locked && !timing_ctrl_locked) losses++;
      was_locked = timing_ctrl_locked;
      if (timing_ctrl_locked && int'(u_dut.u_loop.loop_lock_level) > peak_level)
        peak_level = int'(u_dut.u_loop.loop_lock_level);
      if (lock_clock >= 0 && absr(tbt_drift() - drift_at_lock) > worst) begin
        worst       = absr(tbt_drift() - drift_at_lock);
        worst_clock = clock;
      end
      if (trace && clock % 256 == 0) begin
        $display("clock %0d drift %0.3f clkctl %0d err %0d level %0d locked %0d", clock,
                 tbt_drift(), timing_synth_clkctl, u_dut.u_loop.loop_error_l1,
                 u_dut.u_loop.loop_lock_level, timing_ctrl_locked);
      end
      @(negedge clk);
    end
    $display(
        "low SNR %0.2f dB seed %0d: lock at clock %0d, %0d losses, phase moved by up to %0.3f T/2 (clock %0d), highest lock level while locked %0.3f T/2",
        esn0_db, seed, lock_clock, losses, worst, worst_clock, real'(peak_level) / 65536.0);
    if (lock_clock < 0 || lock_clock > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks at %0.2f dB", LOCK_BOUND, esn0_db);
      errors++;
    end
    if (losses != 0) begin
      $display("ERROR: lock lost %0d times at %0.2f dB", losses, esn0_db);
      errors++;
    end
    if (worst >= 0.5) begin
      $display("ERROR: the loop left its lock point at %0.2f dB", esn0_db);
      errors++;
    end
  endtask

  task automatic test_low_snr();
    int seed;
    int clocks;
    real esn0_db;
    if (!$value$plusargs("snr_seed=%d", seed)) seed = 21;
    if (!$value$plusargs("snr_clocks=%d", clocks)) clocks = LOW_SNR_CLOCKS;
    if (!$value$plusargs("snr_db=%f", esn0_db)) esn0_db = LOW_SNR_DB;
    run_low_snr(seed, esn0_db, clocks);
  endtask

  // STATIC TED BIAS
  // The equalizer model wants the outputs 0.2 T/2 later than the TED lock point; the COG term
  // must absorb the offset while the fine phase returns to the middle of its range.
  task automatic test_static_bias();
    int lock_clock;
    real mean_clkctl, mean_phase, mean_fine, mean_cog, cog_drift;
    run_closed_loop(PPM, 0.3, 5000, TARGET, 1.0 / 32.0, 1'b0, lock_clock, mean_clkctl,
                    mean_phase, mean_fine, mean_cog, cog_drift);
    $display(
        "static bias %0.2f T/2: lock at clock %0d, output phase %0.4f, COG %0.4f T/2 (drift %0.4f), fine phase %0.4f T/2, clkctl %0.1f",
        TARGET, lock_clock, mean_phase, mean_cog, cog_drift, mean_fine, mean_clkctl);
    if (absr(mean_phase - TARGET) > 0.05) begin
      $display("ERROR: output phase %0.4f did not reach the COG target", mean_phase);
      errors++;
    end
    if (absr(mean_cog + TARGET) > 0.08 || absr(cog_drift) > 0.01) begin
      $display("ERROR: COG term did not settle (%0.4f, drift %0.4f)", mean_cog, cog_drift);
      errors++;
    end
    if (absr(mean_fine) > 0.05) begin
      $display("ERROR: fine phase pinned at %0.4f T/2", mean_fine);
      errors++;
    end
  endtask

  // LOSS OF LOCK
  // The loop locks from +20 ppm at 9 dB, then the synthesizer stops following the control word and
  // slips steadily, so the detector error sweeps the whole T/2 sample.
  task automatic test_loss();
    int lock_clock = -1;
    int fall_clock = -1;
    int early_drop = 0;
    int held_word = 0;
    real noise = $sqrt(64.0 * 64.0 / (1.6 * $pow(10.0, LOW_SNR_DB / 10.0)));

    reset_dut();
    set_config(1'b1);
    tbt_setup(P, 29, PPM, 0.3, 0.0, 0.0, noise);
    tbt_cyclic_config(LAG, FIRST, LAST, WINDOW, TAPER);
    word_made = 0;
    for (int clock = 0; clock < LOSS_AT + 4 * LOSS_BOUND; clock++) begin
      if (timing_ctrl_locked && lock_clock < 0) lock_clock = clock;
      if (lock_clock >= 0 && clock <= LOSS_AT && !timing_ctrl_locked) early_drop++;
      if (clock > LOSS_AT && !timing_ctrl_locked && fall_clock < 0) fall_clock = clock;
      if (clock == LOSS_AT) held_word = int'(timing_synth_clkctl) + LOSS_SLIP_WORD;
      if (trace && clock % 16 == 0) begin
        $display("clock %0d phase %0.3f err %0d level %0d locked %0d", clock, tbt_phase(),
                 u_dut.u_loop.loop_error_l1, u_dut.u_loop.loop_lock_level, timing_ctrl_locked);
      end
      make_word(clock >= LOSS_AT, held_word);
      drive_word(clock == 0);
      @(negedge clk);
    end
    $display("loss of lock: lock at clock %0d, synthesizer held from %0d, lock indicator low at %0d (%0d clocks, bound %0d)",
             lock_clock, LOSS_AT, fall_clock, fall_clock - LOSS_AT, LOSS_BOUND);
    if (lock_clock < 0 || lock_clock > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks (lock at %0d)", LOCK_BOUND, lock_clock);
      errors++;
    end
    if (early_drop != 0) begin
      $display("ERROR: lock dropped for %0d clocks before the synthesizer was held", early_drop);
      errors++;
    end
    if (fall_clock < 0 || fall_clock - LOSS_AT > LOSS_BOUND) begin
      $display("ERROR: lock indicator not low within %0d clocks of the loss", LOSS_BOUND);
      errors++;
    end
  endtask

  // CONTROL-WORD CLAMP
  // The synthesizer model is held at word 0, as one at the end of its range would be, so the
  // samples keep slipping and the loop error stays one-sided once the unwrap count is at its
  // limit. A closed synthesizer cannot do this at large P, where anything beyond the pull range
  // slips more than the detector can follow. The gains give the same word ramp at every P and
  // hold the clamp after about 300 clocks.
  task automatic run_clamp(input real ppm);
    int expect_word = ppm > 0.0 ? CLKCTL_MAX : CLKCTL_MIN;
    int previous = 0;
    int held_from = 0;
    int fails = 0;
    int off_limit = 0, no_event = 0, worst_step = 0;
    int first_limit = -1, first_event = -1;
    int kp_saved = kp_shift, ki_saved = ki_shift;

    reset_dut();
    kp_shift = CLAMP_KP_SHIFT;
    ki_shift = CLAMP_KI_SHIFT;
    set_config(1'b1);
    kp_shift = kp_saved;
    ki_shift = ki_saved;
    tbt_setup(P, 13, ppm, 0.3, 0.0, 0.0, 2.0);
    tbt_cyclic_config(LAG, FIRST, LAST, WINDOW, TAPER);
    word_made = 0;
    for (int clock = 0; clock < CLAMP_CLOCKS; clock++) begin
      int word = int'(timing_synth_clkctl);
      int step = word - previous;

      if (step < 0) step = -step;
      if (step > worst_step) worst_step = step;
      if (step > CLKCTL_MAX) begin
        $display("ERROR: clock %0d: control word jumped from %0d to %0d", clock, previous, word);
        fails++;
      end
      if (word != expect_word) held_from = clock + 1;
      if (word == expect_word && first_limit < 0) first_limit = clock;
      if (timing_ctrl_sat && first_event < 0) first_event = clock;
      if (clock >= CLAMP_CLOCKS - CLAMP_HOLD) begin
        if (word != expect_word) off_limit++;
        if (!timing_ctrl_sat) no_event++;
      end
      previous = word;

      make_word(1'b1);
      drive_word(clock == 0);
      @(negedge clk);
    end
    $display(
        "clamp %0.0f ppm: control word %0d, held at the limit from clock %0d, largest step %0d",
        ppm * 1.0e6, timing_synth_clkctl, held_from, worst_step);
    if (off_limit != 0) begin
      $display("ERROR: control word off %0d on %0d of the last %0d clocks", expect_word, off_limit,
               CLAMP_HOLD);
      fails++;
    end
    if (no_event != 0) begin
      $display("ERROR: no saturation event on %0d clamped clocks", no_event);
      fails++;
    end

    // The loop registers its event, so it follows the first clamped word by one clock.
    $display("clamp %0.0f ppm: word first at the limit in clock %0d, first saturation event in %0d",
             ppm * 1.0e6, first_limit, first_event);
    if (first_limit < 0 || first_event != first_limit + 1) begin
      $display("ERROR: first saturation event is not one clock after the first clamped word");
      fails++;
    end
    errors += fails;
  endtask

  task automatic test_clamp();
    run_clamp(CLAMP_PPM);
    run_clamp(-CLAMP_PPM);
  endtask

  // INTERPOLATOR AT NON-ZERO FINE PHASE
  // With all-zero bins the detector error is exactly zero, so the loop error equals the COG and
  // the smoothed fine phase settles at a value we can model from the note.
  function automatic int fine_phase(input int cog, output int updates);
    int smooth = 0, next;
    int mu;
    updates = 0;
    forever begin
      next = smooth - (smooth >>> 5) + cog;
      if (next == smooth) break;
      smooth = next;
      updates++;
    end
    mu = -((smooth >>> 5) >>> 6);
    if (mu > 512) mu = 512;
    if (mu < -512) mu = -512;
    return mu;
  endfunction

  task automatic run_farrow(input int mu_wanted);
    int  cog = -64 * mu_wanted;
    int  updates;
    int  mu = fine_phase(cog, updates);
    int  settle = updates + WINDOW + ERROR_DEPTH + 64;
    int  fails = 0;
    real worst = 0.0;

    if (mu != mu_wanted) $fatal(1, "fine phase %0d cannot be set through the COG", mu_wanted);
    reset_dut();
    set_config(1'b1);
    tbt_setup(P, 17, 0.0, 0.3, 0.0, 0.0, 2.0);
    tbt_farrow_reset();
    adapt_timing_cog = COG_W'(cog);
    for (int clock = 0; clock < settle + FARROW_WORDS + TIMING_DEPTH; clock++) begin
      longint word = clock - TIMING_DEPTH;

      if (word >= settle) begin
        for (int pol = 0; pol < NPOL; pol++) begin
          for (int q = 0; q < T2; q++) begin
            real bound = 0.5 + WEIGHT_ERROR_SUM * tbt_farrow_peak(pol, word, q, mu) / 1024.0;
            for (int imag = 0; imag < 2; imag++) begin
              real expect_value = tbt_farrow_expect(pol, word, q, imag, mu);
              real seen = real'(imag ? timing_mimo_data[pol][q].im : timing_mimo_data[pol][q].re);
              real diff = absr(seen - expect_value);
              if (diff > worst) worst = diff;
              if (diff > bound) begin
                if (fails < 8) begin
                  $display("ERROR: mu %0d word %0d pol %0d sample %0d %s: %0.0f, reference %0.2f",
                           mu, word, pol, q, imag ? "im" : "re", seen, expect_value);
                end
                fails++;
              end
            end
          end
        end
      end

      tbt_step(0);
      cdcomp_timing_sb        = SB_IDLE;
      cdcomp_timing_sb.valid  = 1'b1;
      cdcomp_timing_sb.clean  = 1'b1;
      cdcomp_timing_sb.commit = (clock == 0);
      cdcomp_timing_bins_sb   = cdcomp_timing_sb;
      cdcomp_timing_bins      = '0;
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int i = 0; i < S; i++) begin
          cdcomp_timing_data[pol][i].re = SMP_W'(tbt_data(pol, i, 0));
          cdcomp_timing_data[pol][i].im = SMP_W'(tbt_data(pol, i, 1));
        end
      end
      tbt_farrow_push();
      @(negedge clk);
    end
    $display("interpolator mu %0d (COG %0d): worst error %0.3f LSB, %0d over the bound", mu, cog,
             worst, fails);
    errors += fails;
  endtask

  task automatic test_farrow();
    for (int phase = 0; phase < 8; phase++) begin
      for (int tap = 0; tap < RESAMP_TAPS; tap++) begin
        tbt_resamp_coef(phase, tap, int'(RESAMP_COEF[phase][tap]));
      end
    end
    foreach (FINE_PHASE[k]) run_farrow(FINE_PHASE[k]);
  endtask

  // OUTPUT SIDEBAND
  // Inputs are taken at the rising edge, where they are stable, and the output is compared at the
  // falling edge. A reset at any edge on the way drops the word, and a word right after a reset
  // is not clean because the word before it was lost. The tests enter reset at a falling edge,
  // so the comparison skips the clocks in reset to avoid racing the asynchronous clear.
  kd_sb_t sb_entered     [RING];
  bit     sb_reset       [RING];
  longint sb_edges;
  longint sb_valid_checked;
  longint sb_unclean_checked;

  always @(posedge clk) begin
    sb_entered[int'(sb_edges%RING)] = cdcomp_timing_sb;
    sb_reset[int'(sb_edges%RING)]   = !rst_n;
    sb_edges++;
  end

  always @(negedge clk) begin
    if (rst_n && sb_edges > TIMING_DEPTH + 1) begin
      longint entered;
      bit dropped;
      kd_sb_t expected;
      entered = sb_edges - TIMING_DEPTH;
      dropped = 1'b0;
      for (longint edge_index = entered; edge_index < sb_edges; edge_index++) begin
        if (sb_reset[int'(edge_index%RING)]) dropped = 1'b1;
      end
      expected = dropped ? SB_IDLE : sb_entered[int'(entered%RING)];
      expected.clean = expected.clean && sb_entered[int'((entered-1)%RING)].clean
          && !sb_reset[int'((entered-1)%RING)];
      if (timing_mimo_sb !== expected) begin
        errors++;
        if (errors <= 20) begin
          $display("ERROR: cycle %0d: output sideband %h, expected %h", cycle, timing_mimo_sb,
                   expected);
        end
      end
      if (expected.valid) sb_valid_checked++;
      if (expected.valid && !expected.clean) sb_unclean_checked++;
    end
  end

  // RESTART
  // A new CD set while unlocked and a reacquire pulse each restart the loop, and a new set while
  // locked leaves it alone. The restart clock follows the flag by 20 + WINDOW clocks.
  int restart_clock_now;
  int restart_events;
  int restart_first;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_loop.loop_restart) begin
      restart_events++;
      if (restart_first < 0) restart_first = restart_clock_now;
    end
  end

  task automatic test_restart();
    localparam int NEW_SET_DELAY = 20 + WINDOW;
    int unlocked_pulse = 150;
    int locked_pulse = 1200;
    int reacquire_pulse = 1500;
    int clocks = 2200;
    int expected_restart = unlocked_pulse + NEW_SET_DELAY;
    int lock_clock = -1;
    int relock_clock = -1;
    int locked_drop = 0;

    reset_dut();
    set_config(1'b1);
    tbt_setup(P, 23, PPM, 0.3, 0.0, 0.0, 2.0);
    tbt_cyclic_config(LAG, FIRST, LAST, WINDOW, TAPER);
    word_made = 0;
    restart_events = 0;
    restart_first = -1;
    for (int clock = 0; clock < clocks; clock++) begin
      // Registers as they are in this clock
      if (trace && clock % 16 == 0) begin
        $display("clock %0d clkctl %0d locked %0d err %0d valid %0d", clock, timing_synth_clkctl,
                 timing_ctrl_locked, u_dut.u_ted.ted_loop_error, u_dut.u_ted.ted_loop_valid);
      end
      if (clock == expected_restart && timing_ctrl_locked) begin
        $display("ERROR: loop locked at clock %0d, the restart case needs it unlocked", clock);
        errors++;
      end
      if ((clock == expected_restart + 2 || clock == reacquire_pulse + 2)
          && timing_synth_clkctl != 0) begin
        $display("ERROR: control word %0d two clocks after a restart", timing_synth_clkctl);
        errors++;
      end
      if (clock == reacquire_pulse + 1 && timing_ctrl_locked) begin
        $display("ERROR: still locked after reacquire");
        errors++;
      end
      if (clock > expected_restart && clock <= reacquire_pulse && timing_ctrl_locked
          && lock_clock < 0) begin
        lock_clock = clock;
      end
      if (lock_clock >= 0 && clock > lock_clock && clock <= reacquire_pulse && !timing_ctrl_locked)
        locked_drop++;
      if (clock == locked_pulse + NEW_SET_DELAY && !timing_ctrl_locked) begin
        $display("ERROR: loop not locked when the second new set arrived");
        errors++;
      end
      if (clock > reacquire_pulse + 1 && timing_ctrl_locked && relock_clock < 0)
        relock_clock = clock;

      make_word();
      drive_word(clock == 0);
      cdcomp_timing_bins_new = (clock == unlocked_pulse) || (clock == locked_pulse);
      ctrl_all_seq.reacquire = (clock == reacquire_pulse);
      restart_clock_now = clock;
      @(negedge clk);
    end
    cdcomp_timing_bins_new = 1'b0;
    ctrl_all_seq.reacquire = 1'b0;
    $display(
        "restart: new set at %0d, first restart at %0d, lock at %0d, new set at %0d while locked, reacquire at %0d, relock at %0d, %0d restart clocks",
        unlocked_pulse, restart_first, lock_clock, locked_pulse, reacquire_pulse, relock_clock,
        restart_events);
    if (restart_first != expected_restart) begin
      $display("ERROR: first restart at clock %0d, expected %0d", restart_first, expected_restart);
      errors++;
    end
    if (restart_events != 2) begin
      $display("ERROR: %0d restart clocks, expected 2", restart_events);
      errors++;
    end
    if (lock_clock < 0 || lock_clock - expected_restart > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks of the restart", LOCK_BOUND);
      errors++;
    end
    if (locked_drop != 0) begin
      $display("ERROR: lock dropped for %0d clocks before the reacquire", locked_drop);
      errors++;
    end
    if (relock_clock < 0 || relock_clock - reacquire_pulse > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks of the reacquire", LOCK_BOUND);
      errors++;
    end
  endtask

  // RUN CONDITION
  // The loop runs only while TIMING_ENABLE and timing_track are both set. It stands still from
  // reset with timing_track low, as through CD_SCAN, and then locks once the track opens. Locked,
  // it is stopped first by timing_track and then by a committed TIMING_ENABLE of 0. Each stop
  // must drop the lock and hold the control word, and the loop must lock again afterwards.
  task automatic test_run();
    int scan_end = 300;
    int track_stop = 1000;
    int enable_stop = 1500;
    int stop_clocks = 150;
    int clocks = enable_stop + stop_clocks + LOCK_BOUND + 100;
    int lock_clock = -1;
    int track_relock = -1;
    int enable_relock = -1;
    int scan_moved = 0;
    int scan_locked = 0;
    int word_moved = 0;
    int stop_locked = 0;
    int held_word = 0;
    int first_stopped;
    int last_stopped;
    bit enable_window;

    reset_dut();
    set_config(1'b1);
    ctrl_all_seq.timing_track = 1'b0;
    tbt_setup(P, 37, PPM, 0.3, 0.0, 0.0, 2.0);
    tbt_cyclic_config(LAG, FIRST, LAST, WINDOW, TAPER);
    word_made = 0;
    for (int clock = 0; clock < clocks; clock++) begin
      // Registers as they are in this clock
      if (trace && clock % 16 == 0) begin
        $display("clock %0d clkctl %0d locked %0d run %0d", clock, timing_synth_clkctl,
                 timing_ctrl_locked, u_dut.timing_loop_run);
      end
      if (clock <= scan_end) begin
        if (timing_synth_clkctl != 0) scan_moved++;
        if (timing_ctrl_locked) scan_locked++;
      end
      if (clock > scan_end && clock < track_stop && timing_ctrl_locked && lock_clock < 0)
        lock_clock = clock;
      if ((clock == track_stop || clock == enable_stop) && !timing_ctrl_locked) begin
        $display("ERROR: loop not locked at clock %0d, where the stop case needs it locked", clock);
        errors++;
      end

      // The register stop acts one clock later than the track stop, because the commit first
      // loads the active copy.
      enable_window = clock > enable_stop && clock <= enable_stop + stop_clocks + 1;
      first_stopped = enable_window ? enable_stop + 2 : track_stop + 1;
      last_stopped  = enable_window ? enable_stop + stop_clocks + 1 : track_stop + stop_clocks;
      if (clock == first_stopped) held_word = int'(timing_synth_clkctl);
      if (clock >= first_stopped && clock <= last_stopped) begin
        if (int'(timing_synth_clkctl) != held_word) word_moved++;
        if (timing_ctrl_locked) stop_locked++;
      end
      if (clock > track_stop + stop_clocks && clock < enable_stop && timing_ctrl_locked
          && track_relock < 0) begin
        track_relock = clock;
      end
      if (clock > enable_stop + stop_clocks + 1 && timing_ctrl_locked && enable_relock < 0)
        enable_relock = clock;

      make_word();
      if (clock == enable_stop) set_config(1'b0);
      if (clock == enable_stop + stop_clocks) set_config(1'b1);
      drive_word(clock == 0 || clock == enable_stop || clock == enable_stop + stop_clocks);
      ctrl_all_seq.timing_track = (clock >= scan_end)
          && !(clock >= track_stop && clock < track_stop + stop_clocks);
      @(negedge clk);
    end
    ctrl_all_seq.timing_track = 1'b1;
    $display(
        "run: track from %0d, lock at %0d, track stop %0d to %0d, relock at %0d, enable stop %0d to %0d, relock at %0d",
        scan_end, lock_clock, track_stop, track_stop + stop_clocks, track_relock, enable_stop,
        enable_stop + stop_clocks, enable_relock);
    if (scan_moved != 0 || scan_locked != 0) begin
      $display("ERROR: stopped loop moved its word on %0d clocks and was locked on %0d",
               scan_moved, scan_locked);
      errors++;
    end
    if (lock_clock < 0 || lock_clock - scan_end > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks of the track opening", LOCK_BOUND);
      errors++;
    end
    if (word_moved != 0 || stop_locked != 0) begin
      $display("ERROR: across the stops the word moved on %0d clocks and lock stayed on %0d",
               word_moved, stop_locked);
      errors++;
    end
    if (track_relock < 0 || track_relock - (track_stop + stop_clocks) > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks of the track returning", LOCK_BOUND);
      errors++;
    end
    if (enable_relock < 0 || enable_relock - (enable_stop + stop_clocks) > LOCK_BOUND) begin
      $display("ERROR: no lock within %0d clocks of TIMING_ENABLE returning", LOCK_BOUND);
      errors++;
    end
  endtask

  // MAIN
  initial begin
    string which;
    errors = 0;
    trace  = $test$plusargs("trace");
    void'($value$plusargs("kp=%d", kp_shift));
    void'($value$plusargs("ki=%d", ki_shift));
    if (!$value$plusargs("test=%s", which)) which = "all";
    set_config(1'b1);
    reset_dut();
    if (which == "all" || which == "resampler") test_resampler();
    if (which == "all" || which == "ted") test_ted();
    if (which == "all" || which == "loop") begin
      test_closed_loop(PPM, 0.3);
      test_closed_loop(-PPM, -0.3);
    end
    if (which == "all" || which == "bias") test_static_bias();
    if (which == "all" || which == "clamp") test_clamp();
    if (which == "all" || which == "farrow") test_farrow();
    if (which == "all" || which == "restart") test_restart();
    if (which == "all" || which == "loss") test_loss();
    if (which == "all" || which == "run") test_run();
    if (which == "low_snr") test_low_snr();
    if (!(which inside {"all", "resampler", "ted", "loop", "bias", "clamp", "farrow", "restart",
                        "loss", "run", "low_snr"})) begin
      $fatal(1, "unknown test %s", which);
    end
    $display("output sideband: %0d valid words checked, %0d of them not clean", sb_valid_checked,
             sb_unclean_checked);
    if (sb_valid_checked == 0 || sb_unclean_checked == 0) begin
      $display("ERROR: no valid output sideband or none that was not clean was checked");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
