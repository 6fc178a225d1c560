// Bit-exact comparison of kd_cdcomp against the front-end C model.
module tb_bx_cdcomp;
  import kd_pkg::*;

  import "DPI-C" function void bx_front_seed(input int seed);
  import "DPI-C" function real bx_front_gauss();
  import "DPI-C" function int bx_front_uniform(input int range);
  import "DPI-C" function void bx_cdcomp_reset(input int p);
  import "DPI-C" function void bx_cdcomp_step(
    input int data[NPOL*S*2],
    input int sb_bits,
    input int cd_pending,
    output int out[NPOL*S*2],
    output int bin_values[NPOL*N*2],
    output int ctrl[7]
  );

  localparam int WORDS = 12000;
  localparam int MIN_COMMIT_GAP = 32;
  localparam int HISTORY = 32;
  localparam int MAX_REPORTS = 5;

  // DUT PORTS
  logic                              clk;
  logic                              rst_n;
  kd_smp_t     [    NPOL-1:0][S-1:0] ingest_cdcomp_data;
  kd_sb_t                            ingest_cdcomp_sb;
  kd_cfg_t                           ctrl_all_cfg;
  kd_seq_t                           ctrl_all_seq;
  logic        [METRIC_W-1:0]        timing_cdcomp_metric;
  logic                              timing_cdcomp_metric_valid;
  kd_smp_t     [    NPOL-1:0][S-1:0] cdcomp_timing_data;
  kd_sb_t                            cdcomp_timing_sb;
  kd_bin_t     [    NPOL-1:0][N-1:0] cdcomp_timing_bins;
  kd_sb_t                            cdcomp_timing_bins_sb;
  logic signed [    CD_W-1:0]        cdcomp_ctrl_cd_in_use;
  logic signed [    CD_W-1:0]        cdcomp_ctrl_scan_result;
  logic                              cdcomp_ctrl_scan_busy;
  logic                              cdcomp_ctrl_scan_done;
  logic                              cdcomp_ctrl_sat;

  kd_cdcomp u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingest_cdcomp_data        (ingest_cdcomp_data),
      .ingest_cdcomp_sb          (ingest_cdcomp_sb),
      .ctrl_all_cfg              (ctrl_all_cfg),
      .ctrl_all_seq              (ctrl_all_seq),
      .timing_cdcomp_metric      (timing_cdcomp_metric),
      .timing_cdcomp_metric_valid(timing_cdcomp_metric_valid),
      .cdcomp_timing_data        (cdcomp_timing_data),
      .cdcomp_timing_sb          (cdcomp_timing_sb),
      .cdcomp_timing_bins        (cdcomp_timing_bins),
      .cdcomp_timing_bins_new    (),
      .cdcomp_timing_bins_sb     (cdcomp_timing_bins_sb),
      .cdcomp_ctrl_cd_in_use     (cdcomp_ctrl_cd_in_use),
      .cdcomp_ctrl_scan_result   (cdcomp_ctrl_scan_result),
      .cdcomp_ctrl_scan_busy     (cdcomp_ctrl_scan_busy),
      .cdcomp_ctrl_scan_done     (cdcomp_ctrl_scan_done),
      .cdcomp_ctrl_sat           (cdcomp_ctrl_sat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS STATE
  typedef enum int {
    SIG_NORMAL,
    SIG_HOT,
    SIG_FULL_SCALE,
    SIG_CORNER,
    SIG_IMPULSE,
    SIG_ZERO
  } signal_e;

  signal_e signal_kind;
  real     rms;
  int      invalid_percent;
  int      commit_gap;
  int      cycle;
  int      debug_clocks;

  int      data_word             [NPOL*S*2];
  int      expect_out            [NPOL*S*2];
  int      expect_bins           [NPOL*N*2];
  int      expect_ctrl           [       7];

  int      hist_data             [ HISTORY] [NPOL*S*2];
  int      hist_sb               [ HISTORY];
  int      hist_cd               [ HISTORY];
  int      active_cd;

  longint  words_compared;
  longint  bin_words_compared;
  longint  valid_words;
  longint  sat_clocks;
  longint  overflow_clocks;
  longint  commits;
  int      mismatches;
  int      first_mismatch_clock;
  longint  words_before_mismatch;

  function automatic int clip10(real value);
    int v;
    v = $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
    if (v > 511) v = 511;
    if (v < -512) v = -512;
    return v;
  endfunction

  function automatic int pick_cd();
    int r;
    r = bx_front_uniform(12);
    case (r)
      0: return 0;
      1: return 1600;
      2: return -1600 & 32'h0000_FFFF;
      3: return 8000;
      4: return -8000 & 32'h0000_FFFF;
      5: return 32767;
      6: return 32'h0000_8000;
      7: return bx_front_uniform(3201) - 1600 & 32'h0000_FFFF;
      default: return bx_front_uniform(65536);
    endcase
  endfunction

  task automatic choose_signal();
    int r;
    r = bx_front_uniform(16);
    if (r < 9) signal_kind = SIG_NORMAL;
    else if (r < 11) signal_kind = SIG_HOT;
    else if (r < 12) signal_kind = SIG_FULL_SCALE;
    else if (r < 13) signal_kind = SIG_CORNER;
    else if (r < 15) signal_kind = SIG_IMPULSE;
    else signal_kind = SIG_ZERO;
    rms = signal_kind == SIG_HOT ? 150.0 : 48.0 + 32.0 * bx_front_uniform(100) / 100.0;
    invalid_percent = bx_front_uniform(10);
  endtask

  task automatic make_word();
    int corner;
    corner = bx_front_uniform(6);
    for (int i = 0; i < NPOL * S * 2; i++) begin
      case (signal_kind)
        SIG_FULL_SCALE: data_word[i] = bx_front_uniform(1024) - 512;
        SIG_CORNER: begin
          // constant and alternating full-scale patterns, the worst cases for the FFT range
          case (corner)
            0: data_word[i] = -512;
            1: data_word[i] = 511;
            2: data_word[i] = (i / 2) % 2 == 0 ? 511 : -512;
            3: data_word[i] = i % 2 == 0 ? 511 : -512;
            4: data_word[i] = bx_front_uniform(2) != 0 ? 511 : -512;
            default: data_word[i] = (i / 4) % 2 == 0 ? -512 : 511;
          endcase
        end
        SIG_IMPULSE: data_word[i] = bx_front_uniform(24) == 0 ? bx_front_uniform(1024) - 512 : 0;
        SIG_ZERO: data_word[i] = 0;
        default: data_word[i] = clip10(bx_front_gauss() * rms);
      endcase
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int n = 0; n < S; n++) begin
        ingest_cdcomp_data[pol][n].re = SMP_W'(data_word[2*(pol*S+n)]);
        ingest_cdcomp_data[pol][n].im = SMP_W'(data_word[2*(pol*S+n)+1]);
      end
    end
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
    if (mismatches > MAX_REPORTS) return;
    slot = (cycle - age) % HISTORY;
    $display("MISMATCH %0s index %0d in clock %0d (input clock %0d): expected %0d seen %0d", what,
             index, cycle, cycle - age, expected, seen);
    $display("  input sb %05h, CD in use %0d", hist_sb[slot], hist_cd[slot]);
    $write("  X of the word (re, im):");
    for (int n = 0; n < S; n++) $write(" %0d,%0d", hist_data[slot][2*n], hist_data[slot][2*n+1]);
    $write("\n  X of the word before:");
    for (int n = 0; n < S; n++)
      $write(
          " %0d,%0d",
          hist_data[(slot+HISTORY-1)%HISTORY][2*n],
          hist_data[(slot+HISTORY-1)%HISTORY][2*n+1]
      );
    $write("\n");
  endtask

  task automatic compare_outputs();
    if (int'(cdcomp_timing_sb) != expect_ctrl[0])
      report("sideband", CDCOMP_DEPTH, 0, expect_ctrl[0], int'(cdcomp_timing_sb));
    if (int'(cdcomp_timing_bins_sb) != expect_ctrl[2])
      report("bins sideband", 15, 0, expect_ctrl[2], int'(cdcomp_timing_bins_sb));
    if (int'(cdcomp_ctrl_cd_in_use) != expect_ctrl[4])
      report("cd_in_use", 0, 0, expect_ctrl[4], int'(cdcomp_ctrl_cd_in_use));
    if (int'(cdcomp_ctrl_sat) != expect_ctrl[5])
      report("sat", 0, 0, expect_ctrl[5], int'(cdcomp_ctrl_sat));
    if (cdcomp_ctrl_scan_busy || cdcomp_ctrl_scan_done || cdcomp_ctrl_scan_result != '0)
      report("scan outputs", 0, 0, 0, int'({
             cdcomp_ctrl_scan_busy, cdcomp_ctrl_scan_done, cdcomp_ctrl_scan_result}));
    if (expect_ctrl[6] != 0) overflow_clocks++;
    if (cdcomp_ctrl_sat) sat_clocks++;

    if (expect_ctrl[1] != 0) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int n = 0; n < S; n++) begin
          int re;
          int im;
          re = int'(cdcomp_timing_data[pol][n].re);
          im = int'(cdcomp_timing_data[pol][n].im);
          if (re != expect_out[2*(pol*S+n)])
            report(pol == 0 ? "out X re" : "out Y re", CDCOMP_DEPTH, n, expect_out[2*(pol*S+n)],
                   re);
          if (im != expect_out[2*(pol*S+n)+1])
            report(pol == 0 ? "out X im" : "out Y im", CDCOMP_DEPTH, n, expect_out[2*(pol*S+n)+1],
                   im);
        end
      end
      words_compared++;
      if (cdcomp_timing_sb.valid) valid_words++;
    end

    if (expect_ctrl[3] != 0) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int k = 0; k < N; k++) begin
          int re;
          int im;
          re = int'(cdcomp_timing_bins[pol][k].re);
          im = int'(cdcomp_timing_bins[pol][k].im);
          if (re != expect_bins[2*(pol*N+k)])
            report(pol == 0 ? "bin X re" : "bin Y re", 15, k, expect_bins[2*(pol*N+k)], re);
          if (im != expect_bins[2*(pol*N+k)+1])
            report(pol == 0 ? "bin X im" : "bin Y im", 15, k, expect_bins[2*(pol*N+k)+1], im);
        end
      end
      bin_words_compared++;
    end

    if (cycle < debug_clocks)
      $display(
          "clock %0d sb %05h/%05h expected %05h/%05h cd %0d sat %0d/%0d",
          cycle,
          int'(cdcomp_timing_sb),
          int'(cdcomp_timing_bins_sb),
          expect_ctrl[0],
          expect_ctrl[2],
          int'(cdcomp_ctrl_cd_in_use),
          cdcomp_ctrl_sat,
          expect_ctrl[5]
      );
  endtask

  // ONE CLOCK
  task automatic drive_and_check(input bit commit);
    kd_sb_t sb;
    int slot;
    make_word();
    sb               = SB_IDLE;
    sb.valid         = bx_front_uniform(100) >= invalid_percent;
    sb.clean         = sb.valid && bx_front_uniform(50) != 0;
    sb.tag           = bx_front_uniform(5) == 0;
    sb.commit        = commit;
    sb.pos_valid     = 1'(bx_front_uniform(2));
    sb.pos           = SF_POS_W'(bx_front_uniform(1 << SF_POS_W));
    ingest_cdcomp_sb = sb;

    // Nothing here may reach the data path. The pending set moves, and the scan is never started
    // because this model leaves it out (the kd_cdcomp unit test covers it).
    if (!commit && bx_front_uniform(8) == 0) ctrl_all_cfg.cd_value = CD_W'(pick_cd());
    ctrl_all_seq.scan_start = 1'b0;
    ctrl_all_seq.freeze = bx_front_uniform(16) == 0;
    timing_cdcomp_metric = METRIC_W'(bx_front_uniform(1 << 30));
    timing_cdcomp_metric_valid = bx_front_uniform(16) == 0;

    if (commit) begin
      active_cd = int'(ctrl_all_cfg.cd_value);
      commits++;
    end
    slot = cycle % HISTORY;
    hist_data[slot] = data_word;
    hist_sb[slot] = int'(sb);
    hist_cd[slot] = active_cd;

    bx_cdcomp_step(data_word, int'(sb), int'(ctrl_all_cfg.cd_value), expect_out, expect_bins,
                   expect_ctrl);
    compare_outputs();
    cycle++;
  endtask

  task automatic reset_unit(input int clocks);
    rst_n = 1'b0;
    ingest_cdcomp_sb = SB_IDLE;
    repeat (clocks) @(negedge clk);
    bx_cdcomp_reset(P);
    cycle = 0;
    active_cd = 0;
    rst_n = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("debug=%d", debug_clocks)) debug_clocks = 0;
    bx_front_seed(seed);

    rst_n = 1'b0;
    ctrl_all_cfg = '0;
    ctrl_all_seq = '0;
    ingest_cdcomp_sb = SB_IDLE;
    timing_cdcomp_metric = '0;
    timing_cdcomp_metric_valid = 1'b0;
    words_compared = 0;
    bin_words_compared = 0;
    valid_words = 0;
    sat_clocks = 0;
    overflow_clocks = 0;
    commits = 0;
    mismatches = 0;

    repeat (3) @(negedge clk);
    reset_unit(2);

    // Reset set, then commits of new CD values at least MIN_COMMIT_GAP clocks apart
    signal_kind = SIG_NORMAL;
    rms = 64.0;
    invalid_percent = 0;
    commit_gap = 200;
    total = 0;
    while (total < WORDS) begin
      bit commit;
      if (total > 300 && bx_front_uniform(150) == 0) choose_signal();
      commit = 1'b0;
      if (commit_gap > 0) begin
        commit_gap--;
      end else if (bx_front_uniform(60) == 0) begin
        ctrl_all_cfg.cd_value = CD_W'(pick_cd());
        commit = 1'b1;
        commit_gap = MIN_COMMIT_GAP + bx_front_uniform(100);
      end
      drive_and_check(commit);
      total++;
      @(negedge clk);
      if (total == WORDS / 2) begin
        reset_unit(3);
        commit_gap = MIN_COMMIT_GAP;
      end
    end
    repeat (CDCOMP_DEPTH + 2) begin
      drive_and_check(1'b0);
      @(negedge clk);
    end

    $display(
        "RESULT bx_cdcomp words %0d bin_words %0d valid %0d commits %0d sat_clocks %0d mismatches %0d",
        words_compared, bin_words_compared, valid_words, commits, sat_clocks, mismatches);
    if (overflow_clocks != 0)
      $display(
          "RESULT bx_cdcomp model saw an internal value beyond DATA_W in %0d clocks",
          overflow_clocks
      );
    if (mismatches != 0)
      $display(
          "RESULT bx_cdcomp first mismatch in clock %0d after %0d matching words",
          first_mismatch_clock,
          words_before_mismatch
      );
    if (mismatches != 0)
      $fatal(1, "kd_cdcomp differs from the bit-exact model in %0d places", mismatches);
    if (words_compared < longint'(WORDS) - 100 || valid_words < longint'(WORDS) / 2 || commits < 20)
      $fatal(1, "too little compared (%0d words, %0d commits)", words_compared, commits);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(20 * (WORDS + 1000));
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
