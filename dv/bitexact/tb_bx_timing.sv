// Bit-exact comparison of kd_timing against the front-end C model.
module tb_bx_timing;
  import kd_pkg::*;

  import "DPI-C" function void bx_front_seed(input int seed);
  import "DPI-C" function real bx_front_gauss();
  import "DPI-C" function int bx_front_uniform(input int range);
  import "DPI-C" function void bx_timing_reset(input int p);
  import "DPI-C" function longint bx_timing_state(input int which);
  import "DPI-C" function int bx_timing_bias_check();
  import "DPI-C" function void bx_timing_step(
    input int data[NPOL*S*2],
    input int sb_bits,
    input int bin_values[NPOL*N*2],
    input int bins_sb_bits,
    input int cfg[3],
    input int seq[4],
    input int cog,
    output int out[NPOL*T2*2],
    output int ctrl[9]
  );

  localparam int WORDS = 16000;
  localparam int HISTORY = 32;
  int max_reports;
  localparam real PI = 3.14159265358979;

  // Detector pairing of the unit note
  localparam int LAG = P == 16 ? 26 : P == 32 ? 51 : P == 64 ? 102 : 205;
  localparam int FIRST = P == 16 ? 10 : P == 32 ? 20 : P == 64 ? 40 : 81;
  localparam int LAST = P == 16 ? 15 : P == 32 ? 31 : P == 64 ? 62 : 124;
  localparam real BIAS_TURNS = (P == 16 ? 747110.0 : P == 128 ? 734822.0 : 730726.0) / 1048576.0;

  // DUT PORTS
  logic                               clk;
  logic                               rst_n;
  kd_smp_t     [    NPOL-1:0][ S-1:0] cdcomp_timing_data;
  kd_sb_t                             cdcomp_timing_sb;
  kd_bin_t     [    NPOL-1:0][ N-1:0] cdcomp_timing_bins;
  kd_sb_t                             cdcomp_timing_bins_sb;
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
  logic                               cdcomp_timing_bins_new;

  kd_timing u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cdcomp_timing_data        (cdcomp_timing_data),
      .cdcomp_timing_sb          (cdcomp_timing_sb),
      .cdcomp_timing_bins        (cdcomp_timing_bins),
      .cdcomp_timing_bins_sb     (cdcomp_timing_bins_sb),
      .cdcomp_timing_bins_new    (cdcomp_timing_bins_new),
      .ctrl_all_cfg              (ctrl_all_cfg),
      .ctrl_all_seq              (ctrl_all_seq),
      .adapt_timing_cog          (adapt_timing_cog),
      .timing_mimo_data          (timing_mimo_data),
      .timing_mimo_sb            (timing_mimo_sb),
      .timing_cdcomp_metric      (timing_cdcomp_metric),
      .timing_cdcomp_metric_valid(timing_cdcomp_metric_valid),
      .timing_synth_clkctl       (timing_synth_clkctl),
      .timing_ctrl_locked        (timing_ctrl_locked),
      .timing_ctrl_sat           (timing_ctrl_sat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS STATE
  typedef enum int {
    BINS_LOCKED,  // steady determinant angle at the lock point
    BINS_RAMP,  // angle turning, so the unwrap counts
    BINS_NOISE,  // no cyclic correlation
    BINS_FULL_SCALE,
    BINS_FADE,  // magnitude dips, so the confidence test withholds
    BINS_ZERO
  } bins_e;

  bins_e  bins_kind;
  real    angle;  // determinant angle target, turns
  real    ramp;  // turns per clock
  real    bins_rms;
  real    data_rms;
  int     data_corner;
  int     invalid_percent;
  int     commit_gap;
  int     freeze_left;
  int     cog;
  int     cycle;
  int     debug_clocks;

  int     data_word                                 [ NPOL*S*2];
  int     bins_word                                 [ NPOL*N*2];
  int     cfg_word                                  [        3];
  int     seq_word                                  [        4];
  int     expect_out                                [NPOL*T2*2];
  int     expect_ctrl                               [        9];

  int     hist_sb                                   [  HISTORY];
  int     hist_bins_sb                              [  HISTORY];
  int     hist_seq                                  [  HISTORY];
  int     hist_cog                                  [  HISTORY];

  longint words_compared;
  longint valid_words;
  longint metric_compared;
  longint commits;
  longint locked_clocks;
  longint sat_clocks;
  longint clkctl_moves;
  int     last_clkctl;
  int     mismatches;
  int     first_mismatch_clock;
  longint words_before_mismatch;

  function automatic int clip(real value, int low, int high);
    int v;
    v = $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
    if (v > high) v = high;
    if (v < low) v = low;
    return v;
  endfunction

  // BINS
  // X[k'] and Y[k'] follow X[k] and Y[k] turned by -angle/2, which puts the determinant at
  // +angle on top of the lock bias.
  task automatic make_bins();
    real phi;
    real gain;
    phi  = -2.0 * PI * (angle + BIAS_TURNS) / 2.0;
    gain = bins_kind == BINS_FADE && bx_front_uniform(4) == 0 ? 0.02 : 1.0;
    for (int i = 0; i < NPOL * N * 2; i++) begin
      case (bins_kind)
        BINS_FULL_SCALE:
        bins_word[i] = bx_front_uniform(4) == 0 ? (bx_front_uniform(2) != 0 ? 2047 : -2048) :
            bx_front_uniform(4096) - 2048;
        BINS_ZERO: bins_word[i] = 0;
        default: bins_word[i] = clip(bx_front_gauss() * bins_rms * gain, -2048, 2047);
      endcase
    end
    if (bins_kind == BINS_LOCKED || bins_kind == BINS_RAMP || bins_kind == BINS_FADE) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int k = 0; k < N; k++) begin
          int  paired;
          real re;
          real im;
          paired = (k - LAG + 2 * N) % N;
          if (k < FIRST || k > LAST) continue;
          re = bins_word[2*(pol*N+k)];
          im = bins_word[2*(pol*N+k)+1];
          bins_word[2*(pol*N+paired)] = clip(
              0.8 * (re * $cos(
                  phi
              ) - im * $sin(
                  phi
              )) + 0.2 * bx_front_gauss() * bins_rms * gain,
              -2048,
              2047
          );
          bins_word[2*(pol*N+paired)+1] = clip(
              0.8 * (re * $sin(
                  phi
              ) + im * $cos(
                  phi
              )) + 0.2 * bx_front_gauss() * bins_rms * gain,
              -2048,
              2047
          );
        end
      end
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int k = 0; k < N; k++) begin
        cdcomp_timing_bins[pol][k].re = BIN_W'(bins_word[2*(pol*N+k)]);
        cdcomp_timing_bins[pol][k].im = BIN_W'(bins_word[2*(pol*N+k)+1]);
      end
    end
  endtask

  task automatic make_data();
    for (int i = 0; i < NPOL * S * 2; i++) begin
      case (data_corner)
        1: data_word[i] = bx_front_uniform(1024) - 512;
        2: data_word[i] = bx_front_uniform(2) != 0 ? 511 : -512;
        3: data_word[i] = -512;
        default: data_word[i] = clip(bx_front_gauss() * data_rms, -512, 511);
      endcase
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int n = 0; n < S; n++) begin
        cdcomp_timing_data[pol][n].re = SMP_W'(data_word[2*(pol*S+n)]);
        cdcomp_timing_data[pol][n].im = SMP_W'(data_word[2*(pol*S+n)+1]);
      end
    end
  endtask

  task automatic choose_scene(input bit realistic);
    int r;
    r = realistic ? 0 : bx_front_uniform(12);
    if (r < 4) bins_kind = BINS_LOCKED;
    else if (r < 7) bins_kind = BINS_RAMP;
    else if (r < 8) bins_kind = BINS_NOISE;
    else if (r < 9) bins_kind = BINS_FULL_SCALE;
    else if (r < 11) bins_kind = BINS_FADE;
    else bins_kind = BINS_ZERO;
    ramp = (bx_front_uniform(2) != 0 ? 1.0 : -1.0) * (0.001 + 0.02 * bx_front_uniform(100) / 100.0);
    bins_rms = 60.0 + 200.0 * bx_front_uniform(100) / 100.0;
    r = realistic ? 0 : bx_front_uniform(10);
    data_corner = r < 7 ? 0 : r - 6;
    data_rms = 64.0;
    invalid_percent = realistic ? 1 : bx_front_uniform(10);
  endtask

  // COMPARISON
  task automatic report(input string what, input int age, input int index, input int expected,
                        input int seen);
    int slot;
    mismatches++;
    if (mismatches == 1) begin
      first_mismatch_clock  = cycle;
      words_before_mismatch = words_compared;
    end
    if (mismatches > max_reports) return;
    slot = (cycle - age + HISTORY) % HISTORY;
    $display("MISMATCH %0s index %0d in clock %0d (input clock %0d): expected %0d seen %0d", what,
             index, cycle, cycle - age, expected, seen);
    $display("  at that input: sb %05h bins sb %05h new/reacquire/track/freeze %04b cog %0d",
             hist_sb[slot], hist_bins_sb[slot], hist_seq[slot][3:0], hist_cog[slot]);
    $display("  bins scene %s angle %f, model fine phase %0d, turns %0d, lock run %0d",
             bins_kind.name(), angle, expect_ctrl[8], bx_timing_state(0), bx_timing_state(3), hist_seq[cycle%HISTORY][2:0]);
  endtask

  task automatic compare_outputs();
    if (int'(timing_mimo_sb) != expect_ctrl[0])
      report("sideband", TIMING_DEPTH, 0, expect_ctrl[0], int'(timing_mimo_sb));
    if (int'(timing_cdcomp_metric_valid) != expect_ctrl[4])
      report("metric_valid", 22, 0, expect_ctrl[4], int'(timing_cdcomp_metric_valid));
    if (expect_ctrl[4] != 0) begin
      if (timing_cdcomp_metric != {expect_ctrl[3][15:0], expect_ctrl[2][15:0]})
        report("metric", 22, 0, {expect_ctrl[3][15:0], expect_ctrl[2][15:0]},
               int'(timing_cdcomp_metric));
      metric_compared++;
    end
    if (int'(timing_synth_clkctl) != expect_ctrl[5])
      report("clkctl", 25, 0, expect_ctrl[5], int'(timing_synth_clkctl));
    if (int'(timing_ctrl_locked) != expect_ctrl[6])
      report("locked", 25, 0, expect_ctrl[6], int'(timing_ctrl_locked));
    if (int'(timing_ctrl_sat) != expect_ctrl[7])
      report("sat", 0, 0, expect_ctrl[7], int'(timing_ctrl_sat));

    if (expect_ctrl[1] != 0) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int i = 0; i < T2; i++) begin
          int re;
          int im;
          re = int'(timing_mimo_data[pol][i].re);
          im = int'(timing_mimo_data[pol][i].im);
          if (re != expect_out[2*(pol*T2+i)])
            report(pol == 0 ? "X re" : "Y re", TIMING_DEPTH, i, expect_out[2*(pol*T2+i)], re);
          if (im != expect_out[2*(pol*T2+i)+1])
            report(pol == 0 ? "X im" : "Y im", TIMING_DEPTH, i, expect_out[2*(pol*T2+i)+1], im);
        end
      end
      words_compared++;
      if (timing_mimo_sb.valid) valid_words++;
    end

    if (timing_ctrl_locked) locked_clocks++;
    if (timing_ctrl_sat) sat_clocks++;
    if (int'(timing_synth_clkctl) != last_clkctl) clkctl_moves++;
    last_clkctl = int'(timing_synth_clkctl);

    if (cycle < debug_clocks)
      $display(
          "clock %0d clkctl %0d/%0d locked %0d/%0d sat %0d/%0d metric %0d/%0d valid %0d/%0d mu %0d turns %0d lock filter %0d run %0d seq %03b",
          cycle,
          int'(timing_synth_clkctl),
          expect_ctrl[5],
          timing_ctrl_locked,
          expect_ctrl[6],
          timing_ctrl_sat,
          expect_ctrl[7],
          timing_cdcomp_metric,
          {
            expect_ctrl[3][15:0], expect_ctrl[2][15:0]
          },
          timing_cdcomp_metric_valid,
          expect_ctrl[4],
          expect_ctrl[8],
          bx_timing_state(
              0
          ),
          bx_timing_state(
              2
          ) >>> 5,
          bx_timing_state(
              3
          )
      ,
          hist_seq[cycle%HISTORY][2:0]);
  endtask

  // ONE CLOCK
  task automatic drive_and_check(input bit commit, input bit realistic);
    kd_sb_t sb;
    kd_sb_t bins_sb;
    int slot;

    make_data();
    sb               = SB_IDLE;
    sb.valid         = bx_front_uniform(100) >= invalid_percent;
    sb.clean         = sb.valid && bx_front_uniform(40) != 0;
    sb.tag           = bx_front_uniform(5) == 0;
    sb.commit        = commit;
    sb.pos_valid     = 1'(bx_front_uniform(2));
    sb.pos           = SF_POS_W'(bx_front_uniform(1 << SF_POS_W));
    cdcomp_timing_sb = sb;

    angle            = angle + (bins_kind == BINS_RAMP ? ramp : 0.0);
    angle            = angle - $floor(angle);
    make_bins();
    bins_sb               = SB_IDLE;
    bins_sb.valid         = bx_front_uniform(100) >= invalid_percent;
    bins_sb.clean         = bins_sb.valid && bx_front_uniform(60) != 0;
    bins_sb.tag           = bx_front_uniform(5) == 0;
    cdcomp_timing_bins_sb = bins_sb;

    // new coefficient sets, while locked as well as unlocked
    cdcomp_timing_bins_new = !realistic && bx_front_uniform(700) == 0;

    if (!realistic) begin
      if (freeze_left > 0) freeze_left--;
      else if (bx_front_uniform(300) == 0) freeze_left = 1 + bx_front_uniform(60);
      ctrl_all_seq.freeze = freeze_left > 0;
      if (bx_front_uniform(500) == 0) ctrl_all_seq.timing_track = ~ctrl_all_seq.timing_track;
      ctrl_all_seq.reacquire = bx_front_uniform(400) == 0;
      if (bx_front_uniform(50) == 0) cog = clip(bx_front_gauss() * 3000.0, -32768, 32767);
      if (bx_front_uniform(2000) == 0) cog = bx_front_uniform(2) != 0 ? 32767 : -32768;
    end
    adapt_timing_cog = COG_W'(cog);

    cfg_word[0] = int'(ctrl_all_cfg.timing_enable);
    cfg_word[1] = int'(ctrl_all_cfg.timing_kp_shift);
    cfg_word[2] = int'(ctrl_all_cfg.timing_ki_shift);
    seq_word[0] = int'(ctrl_all_seq.freeze);
    seq_word[1] = int'(ctrl_all_seq.timing_track);
    seq_word[2] = int'(ctrl_all_seq.reacquire);
    seq_word[3] = int'(cdcomp_timing_bins_new);

    slot = cycle % HISTORY;
    hist_sb[slot] = int'(sb);
    hist_bins_sb[slot] = int'(bins_sb);
    hist_seq[slot] = int'({seq_word[3][0], seq_word[2][0], seq_word[1][0], seq_word[0][0]});
    hist_cog[slot] = cog;

    bx_timing_step(data_word, int'(sb), bins_word, int'(bins_sb), cfg_word, seq_word, cog,
                   expect_out, expect_ctrl);
    compare_outputs();
    cycle++;
  endtask

  task automatic reset_unit(input int clocks);
    rst_n = 1'b0;
    cdcomp_timing_sb = SB_IDLE;
    cdcomp_timing_bins_sb = SB_IDLE;
    cdcomp_timing_bins_new = 1'b0;
    repeat (clocks) @(negedge clk);
    bx_timing_reset(P);
    rst_n = 1'b1;
  endtask

  task automatic randomize_pending(input bit wide);
    ctrl_all_cfg.timing_enable   = bx_front_uniform(4) != 0;
    ctrl_all_cfg.timing_kp_shift = 4'(wide ? bx_front_uniform(16) : 5 + bx_front_uniform(5));
    ctrl_all_cfg.timing_ki_shift = 4'(wide ? bx_front_uniform(16) : 8 + bx_front_uniform(5));
    ctrl_all_cfg.cd_value        = 16'(bx_front_uniform(65536));
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("debug=%d", debug_clocks)) debug_clocks = 0;
    if (!$value$plusargs("reports=%d", max_reports)) max_reports = 6;
    bx_front_seed(seed);

    rst_n = 1'b0;
    ctrl_all_cfg = '0;
    ctrl_all_cfg.timing_enable = 1'b1;
    ctrl_all_cfg.timing_kp_shift = 4'd7;
    ctrl_all_cfg.timing_ki_shift = 4'd10;
    ctrl_all_seq = '0;
    ctrl_all_seq.timing_track = 1'b1;
    cdcomp_timing_sb = SB_IDLE;
    cdcomp_timing_bins_sb = SB_IDLE;
    cdcomp_timing_bins_new = 1'b0;
    adapt_timing_cog = '0;
    cog = 0;
    angle = 0.1;
    freeze_left = 0;
    words_compared = 0;
    valid_words = 0;
    metric_compared = 0;
    commits = 0;
    locked_clocks = 0;
    sat_clocks = 0;
    clkctl_moves = 0;
    last_clkctl = 0;
    mismatches = 0;
    cycle = 0;

    repeat (3) @(negedge clk);
    reset_unit(2);
    if (bx_timing_bias_check() == 0) $fatal(1, "BIAS formula and table of the unit note differ");

    // Pull in from a tenth of a turn, hold at the lock point, then a slow turn
    choose_scene(1'b1);
    bins_kind = BINS_LOCKED;
    total = 0;
    repeat (1500) begin
      angle = angle * 0.998;
      drive_and_check(1'b0, 1'b1);
      total++;
      @(negedge clk);
    end
    bins_kind = BINS_RAMP;
    ramp = 0.004;
    repeat (1500) begin
      drive_and_check(1'b0, 1'b1);
      total++;
      @(negedge clk);
    end

    // Scenes, commits, freeze, track, reacquire, COG and corners
    commit_gap = 0;
    while (total < WORDS) begin
      bit commit;
      bit realistic;
      realistic = total < 6000;
      if (bx_front_uniform(250) == 0) choose_scene(realistic);
      commit = 1'b0;
      if (commit_gap > 0) begin
        commit_gap--;
      end else if (bx_front_uniform(150) == 0) begin
        randomize_pending(!realistic);
        commit = 1'b1;
        commits++;
        commit_gap = 32;
      end else if (bx_front_uniform(40) == 0) begin
        randomize_pending(1'b1);
      end
      drive_and_check(commit, realistic);
      total++;
      @(negedge clk);
      if (total == 11000) begin
        reset_unit(3);
        ctrl_all_seq = '0;
        ctrl_all_seq.timing_track = 1'b1;
        freeze_left  = 0;
      end
    end

    $display("RESULT bx_timing words %0d valid %0d metric %0d commits %0d mismatches %0d",
             words_compared, valid_words, metric_compared, commits, mismatches);
    $display("RESULT bx_timing clkctl moves %0d locked clocks %0d sat clocks %0d", clkctl_moves,
             locked_clocks, sat_clocks);
    if (mismatches != 0)
      $display(
          "RESULT bx_timing first mismatch in clock %0d after %0d matching words",
          first_mismatch_clock,
          words_before_mismatch
      );
    if (mismatches != 0)
      $fatal(1, "kd_timing differs from the bit-exact model in %0d places", mismatches);
    if (words_compared < longint'(WORDS) - 100 || metric_compared < longint'(WORDS) / 4 || clkctl_moves < 100 ||
        locked_clocks == 0)
      $fatal(
          1,
          "too little compared (%0d words, %0d metrics, %0d control word moves)",
          words_compared,
          metric_compared,
          clkctl_moves
      );
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(20 * (WORDS + 1000));
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
