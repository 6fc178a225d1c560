// Bit-exact comparison of kd_ingest against the front-end C model.
module tb_bx_ingest;
  import kd_pkg::*;

  import "DPI-C" function void bx_front_seed(input int seed);
  import "DPI-C" function real bx_front_gauss();
  import "DPI-C" function int bx_front_uniform(input int range);
  import "DPI-C" function void bx_ingest_reset(input int p);
  import "DPI-C" function void bx_ingest_step(
    input int adc[NLANE*S],
    input int sb_bits,
    input int cfg[15],
    input int freeze,
    output int data[NPOL*S*2],
    output int ctrl[6]
  );
  import "DPI-C" function longint bx_ingest_state(
    input int which,
    input int index
  );
  import "DPI-C" function longint bx_ingest_cover(input int item);

  localparam int WORDS = 24000;
  localparam int OFFSET_WORDS = 2500;
  localparam int HISTORY = 16;
  localparam int MAX_REPORTS = 5;

  // DUT PORTS
  logic                      clk;
  logic                      rst_n;
  kd_adc_t [   S-1:0]        adc_xi;
  kd_adc_t [   S-1:0]        adc_xq;
  kd_adc_t [   S-1:0]        adc_yi;
  kd_adc_t [   S-1:0]        adc_yq;
  kd_sb_t                    adc_ingest_sb;
  kd_cfg_t                   ctrl_all_cfg;
  kd_seq_t                   ctrl_all_seq;
  kd_smp_t [NPOL-1:0][S-1:0] ingest_cdcomp_data;
  kd_sb_t                    ingest_cdcomp_sb;
  logic                      ingest_ctrl_los;
  logic                      ingest_ctrl_low_power;
  logic    [    15:0]        ingest_ctrl_clips;
  logic                      ingest_ctrl_sat;

  kd_ingest u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .adc_ingest_xi        (adc_xi),
      .adc_ingest_xq        (adc_xq),
      .adc_ingest_yi        (adc_yi),
      .adc_ingest_yq        (adc_yq),
      .adc_ingest_sb        (adc_ingest_sb),
      .ctrl_all_cfg         (ctrl_all_cfg),
      .ctrl_all_seq         (ctrl_all_seq),
      .ingest_cdcomp_data   (ingest_cdcomp_data),
      .ingest_cdcomp_sb     (ingest_cdcomp_sb),
      .ingest_ctrl_los      (ingest_ctrl_los),
      .ingest_ctrl_low_power(ingest_ctrl_low_power),
      .ingest_ctrl_clips    (ingest_ctrl_clips),
      .ingest_ctrl_sat      (ingest_ctrl_sat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS STATE
  typedef enum int {
    SIG_NORMAL,
    SIG_HOT,
    SIG_FULL_SCALE,
    SIG_CLIP,
    SIG_LOW,
    SIG_ZERO,
    SIG_WEAK,
    SIG_OFFSET,
    SIG_ALIGNED,
    SIG_FLICKER
  } signal_e;

  signal_e signal_kind;
  real     rms;
  real     lane_dc               [   NLANE];
  real     iq_gain               [    NPOL];
  real     iq_phase              [    NPOL];
  int      invalid_percent;
  int      freeze_left;
  int      commit_wait;
  int      cycle;

  int      adc_word              [ NLANE*S];
  int      cfg_word              [      15];
  int      expect_data           [NPOL*S*2];
  int      expect_ctrl           [       6];

  // Input history for mismatch reports
  int      hist_adc              [ HISTORY] [NLANE*S];
  int      hist_sb               [ HISTORY];
  int      hist_cfg              [ HISTORY] [     15];
  int      active_cfg            [      15];

  longint  words_compared;
  longint  samples_compared;
  longint  valid_words;
  longint  sat_words;
  longint  los_changes;
  int      mismatches;
  int      first_mismatch_clock;
  longint  words_before_mismatch;
  int      debug_clocks;
  logic    last_los;

  function automatic int clip8(real value);
    int v;
    v = $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
    if (v > 127) v = 127;
    if (v < -128) v = -128;
    return v;
  endfunction

  // CONFIGURATION
  function automatic int pick_deskew();
    int r;
    r = bx_front_uniform(10);
    if (r == 0) return 8;
    if (r == 1) return -8 & 31;
    if (r == 2) return 0;
    if (r == 3) return bx_front_uniform(32);  // out-of-range values clamp
    return (bx_front_uniform(17) - 8) & 31;
  endfunction

  function automatic int pick_iq_skew();
    int r;
    r = bx_front_uniform(10);
    if (r == 0) return 32;
    if (r == 1) return -32 & 127;
    if (r == 2) return 0;
    if (r == 3) return bx_front_uniform(128);
    return (bx_front_uniform(65) - 32) & 127;
  endfunction

  task automatic randomize_pending(input bit wide);
    int r;
    for (int lane = 0; lane < NLANE; lane++) begin
      ctrl_all_cfg.deskew[lane]  = 5'(pick_deskew());
      ctrl_all_cfg.iq_skew[lane] = 7'(pick_iq_skew());
    end
    ctrl_all_cfg.dc_enable = bx_front_uniform(5) != 0;
    ctrl_all_cfg.agc_enable = bx_front_uniform(5) != 0;
    ctrl_all_cfg.iq_enable = bx_front_uniform(5) != 0;
    r = bx_front_uniform(8);
    ctrl_all_cfg.agc_target = r < 3 ? 16'd4096 : (r == 7 && wide ? 16'hFFFF :
                                                16'(1000 + bx_front_uniform(15000)));
    r = bx_front_uniform(8);
    ctrl_all_cfg.agc_shift = r < 4 ?
        4'd10 : (wide && r == 7 ? 4'(bx_front_uniform(16)) : 4'(7 + bx_front_uniform(6)));
    r = bx_front_uniform(8);
    ctrl_all_cfg.los_threshold = r < 4 ?
        16'd64 : (wide && r == 7 ? 16'hFFFF : 16'(bx_front_uniform(400)));
    r = bx_front_uniform(6);
    ctrl_all_cfg.los_count = r == 0 ? 16'd256 : 16'(bx_front_uniform(24));

    // unrelated fields move as well
    ctrl_all_cfg.cd_value = 16'(bx_front_uniform(65536));
    ctrl_all_cfg.timing_kp_shift = 4'(bx_front_uniform(16));
    ctrl_all_cfg.mode_16qam = 1'(bx_front_uniform(2));
  endtask

  task automatic set_reset_pending();
    ctrl_all_cfg.deskew = '0;
    ctrl_all_cfg.iq_skew = '0;
    ctrl_all_cfg.dc_enable = 1'b1;
    ctrl_all_cfg.agc_enable = 1'b1;
    ctrl_all_cfg.iq_enable = 1'b1;
    ctrl_all_cfg.agc_target = 16'd4096;
    ctrl_all_cfg.agc_shift = 4'd10;
    ctrl_all_cfg.los_threshold = 16'd64;
    ctrl_all_cfg.los_count = 16'd256;
  endtask

  function automatic void pack_cfg(output int cfg[15]);
    for (int lane = 0; lane < NLANE; lane++) begin
      cfg[lane]   = int'(ctrl_all_cfg.deskew[lane]);
      cfg[4+lane] = int'(ctrl_all_cfg.iq_skew[lane]);
    end
    cfg[8]  = int'(ctrl_all_cfg.dc_enable);
    cfg[9]  = int'(ctrl_all_cfg.agc_enable);
    cfg[10] = int'(ctrl_all_cfg.iq_enable);
    cfg[11] = int'(ctrl_all_cfg.agc_target);
    cfg[12] = int'(ctrl_all_cfg.agc_shift);
    cfg[13] = int'(ctrl_all_cfg.los_threshold);
    cfg[14] = int'(ctrl_all_cfg.los_count);
  endfunction

  // SIGNAL
  task automatic choose_signal(input bit realistic);
    int r;
    r = realistic ? 0 : bx_front_uniform(20);
    if (r < 7) signal_kind = SIG_NORMAL;
    else if (r < 9) signal_kind = SIG_HOT;
    else if (r < 10) signal_kind = SIG_FULL_SCALE;
    else if (r < 11) signal_kind = SIG_CLIP;
    else if (r < 13) signal_kind = SIG_LOW;
    else if (r < 14) signal_kind = SIG_WEAK;
    else if (r < 15) signal_kind = SIG_OFFSET;
    else if (r < 16) signal_kind = SIG_ALIGNED;
    else if (r < 18) signal_kind = SIG_FLICKER;
    else signal_kind = SIG_ZERO;
    if (signal_kind == SIG_ZERO) rms = 0.0;
    case (signal_kind)
      SIG_HOT:  rms = 45.0;
      SIG_LOW:  rms = 2.0 + 4.0 * bx_front_uniform(100) / 100.0;
      SIG_WEAK: rms = 9.0 + 4.0 * bx_front_uniform(100) / 100.0;
      default:  rms = 22.0 + 16.0 * bx_front_uniform(100) / 100.0;
    endcase
    invalid_percent = realistic ? 2 : bx_front_uniform(12);
  endtask

  task automatic make_word();
    bit silent;
    silent = signal_kind == SIG_FLICKER && bx_front_uniform(2) == 0;
    for (int n = 0; n < S; n++) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        real a;
        real b;
        real i_value;
        real q_value;
        a = bx_front_gauss() * rms;
        b = bx_front_gauss() * rms;
        i_value = a;
        q_value = iq_gain[pol] * (a * $sin(iq_phase[pol]) + b * $cos(iq_phase[pol]));
        case (signal_kind)
          SIG_FULL_SCALE: begin
            adc_word[(2*pol)*S+n]   = bx_front_uniform(256) - 128;
            adc_word[(2*pol+1)*S+n] = bx_front_uniform(256) - 128;
          end
          SIG_CLIP: begin
            adc_word[(2*pol)*S+n]   = bx_front_uniform(2) != 0 ? 127 : -128;
            adc_word[(2*pol+1)*S+n] = bx_front_uniform(3) == 0 ? 127 : -128;
          end
          SIG_ZERO, SIG_FLICKER: begin
            adc_word[(2*pol)*S+n]   = silent ? 0 : clip8(i_value);
            adc_word[(2*pol+1)*S+n] = silent ? 0 : clip8(q_value);
          end
          SIG_OFFSET: begin
            // DC beyond the removal range on every lane
            adc_word[(2*pol)*S+n]   = clip8(0.3 * i_value + (pol == 0 ? 90.0 : -95.0));
            adc_word[(2*pol+1)*S+n] = clip8(0.3 * b + (pol == 0 ? -80.0 : 85.0));
          end
          SIG_ALIGNED: begin
            // Q follows I, so the correlation estimate runs into its clamp
            adc_word[(2*pol)*S+n]   = clip8(i_value);
            adc_word[(2*pol+1)*S+n] = clip8((pol == 0 ? 1.0 : -1.0) * i_value + 0.05 * b);
          end
          default: begin
            adc_word[(2*pol)*S+n]   = clip8(i_value + lane_dc[2*pol]);
            adc_word[(2*pol+1)*S+n] = clip8(q_value + lane_dc[2*pol+1]);
          end
        endcase
      end
    end
    for (int n = 0; n < S; n++) begin
      adc_xi[n] = kd_adc_t'(adc_word[0*S+n]);
      adc_xq[n] = kd_adc_t'(adc_word[1*S+n]);
      adc_yi[n] = kd_adc_t'(adc_word[2*S+n]);
      adc_yq[n] = kd_adc_t'(adc_word[3*S+n]);
    end
  endtask

  // COMPARISON
  task automatic report(input string what, input int index, input int expected, input int seen);
    int age;
    int slot;
    mismatches++;
    if (mismatches == 1) begin
      first_mismatch_clock  = cycle;
      words_before_mismatch = words_compared;
    end
    if (mismatches > MAX_REPORTS) return;
    age  = INGEST_DEPTH;
    slot = (cycle - age) % HISTORY;
    $display("MISMATCH %0s index %0d in clock %0d (input clock %0d): expected %0d seen %0d", what,
             index, cycle, cycle - age, expected, seen);
    $display("  input sb %05h, active deskew %0d %0d %0d %0d iq_skew %0d %0d %0d %0d",
             hist_sb[slot], hist_cfg[slot][0], hist_cfg[slot][1], hist_cfg[slot][2],
             hist_cfg[slot][3], hist_cfg[slot][4], hist_cfg[slot][5], hist_cfg[slot][6],
             hist_cfg[slot][7]);
    $display("  enables dc %0d agc %0d iq %0d, target %0d shift %0d, los %0d/%0d",
             hist_cfg[slot][8], hist_cfg[slot][9], hist_cfg[slot][10], hist_cfg[slot][11],
             hist_cfg[slot][12], hist_cfg[slot][13], hist_cfg[slot][14]);
    $write("  XI of the word:");
    for (int n = 0; n < S; n++) $write(" %0d", hist_adc[slot][n]);
    $write("\n  XI of the word before:");
    for (int n = 0; n < S; n++) $write(" %0d", hist_adc[(slot+HISTORY-1)%HISTORY][n]);
    $write("\n");
    $display("  estimators: dc %0d gain %0d rho %0d qgain %0d", bx_ingest_state(0, 0),
             bx_ingest_state(1, 0), bx_ingest_state(2, 0), bx_ingest_state(3, 0));
  endtask

  task automatic compare_outputs();
    int known;
    known = expect_ctrl[1];
    if (int'(ingest_cdcomp_sb) != expect_ctrl[0])
      report("sideband", 0, expect_ctrl[0], int'(ingest_cdcomp_sb));
    if (int'(ingest_ctrl_los) != expect_ctrl[2])
      report("los", 0, expect_ctrl[2], int'(ingest_ctrl_los));
    if (known == 0) return;
    if (int'(ingest_ctrl_low_power) != expect_ctrl[3])
      report("low_power", 0, expect_ctrl[3], int'(ingest_ctrl_low_power));
    if (int'(ingest_ctrl_clips) != expect_ctrl[4])
      report("clips", 0, expect_ctrl[4], int'(ingest_ctrl_clips));
    if (int'(ingest_ctrl_sat) != expect_ctrl[5])
      report("sat", 0, expect_ctrl[5], int'(ingest_ctrl_sat));
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int n = 0; n < S; n++) begin
        int re;
        int im;
        re = int'(ingest_cdcomp_data[pol][n].re);
        im = int'(ingest_cdcomp_data[pol][n].im);
        if (re != expect_data[2*(pol*S+n)])
          report(pol == 0 ? "X re" : "Y re", n, expect_data[2*(pol*S+n)], re);
        if (im != expect_data[2*(pol*S+n)+1])
          report(pol == 0 ? "X im" : "Y im", n, expect_data[2*(pol*S+n)+1], im);
      end
    end
    if (cycle < debug_clocks) begin
      $write("clock %0d sb %05h:", cycle, expect_ctrl[0]);
      for (int lane = 0; lane < 4; lane++) begin
        int low;
        int high;
        low  = 999;
        high = -999;
        for (int n = 0; n < S; n++) begin
          int diff;
          diff = lane[0] ? int'(ingest_cdcomp_data[lane/2][n].im) - expect_data[2*((lane/2)*S+n)+1] :
                           int'(ingest_cdcomp_data[lane/2][n].re) - expect_data[2*((lane/2)*S+n)];
          if (diff < low) low = diff;
          if (diff > high) high = diff;
        end
        $write("  [%0d,%0d]", low, high);
      end
      $write("  dc %0d %0d %0d %0d gain %0d %0d %0d %0d rho %0d %0d q %0d %0d\n", bx_ingest_state(
             0, 0), bx_ingest_state(0, 1), bx_ingest_state(0, 2), bx_ingest_state(0, 3),
             bx_ingest_state(1, 0) >>> 14, bx_ingest_state(1, 1) >>> 14, bx_ingest_state(1, 2
             ) >>> 14, bx_ingest_state(1, 3) >>> 14, bx_ingest_state(2, 0), bx_ingest_state(2, 1),
             bx_ingest_state(3, 0), bx_ingest_state(3, 1));
    end
    words_compared++;
    samples_compared += NPOL * S * 2;
    if (ingest_cdcomp_sb.valid) valid_words++;
    if (ingest_ctrl_sat) sat_words++;
  endtask

  // ONE CLOCK
  // Outputs are read and inputs driven at the falling edge, and the model steps with the same
  // inputs, so it sees exactly what the next rising edge samples.
  task automatic drive_and_check(input bit commit);
    int slot;
    kd_sb_t sb;
    make_word();
    sb            = SB_IDLE;
    sb.valid      = bx_front_uniform(100) >= invalid_percent;
    sb.clean      = sb.valid;
    sb.tag        = bx_front_uniform(7) == 0;
    sb.commit     = commit;
    sb.pos_valid  = 1'(bx_front_uniform(2));
    sb.pos        = SF_POS_W'(bx_front_uniform(1 << SF_POS_W));
    adc_ingest_sb = sb;

    if (freeze_left > 0) freeze_left--;
    else if (bx_front_uniform(400) == 0) freeze_left = 1 + bx_front_uniform(40);
    ctrl_all_seq.freeze = freeze_left > 0;

    pack_cfg(cfg_word);
    if (commit) active_cfg = cfg_word;
    slot = cycle % HISTORY;
    hist_adc[slot] = adc_word;
    hist_sb[slot] = int'(sb);
    hist_cfg[slot] = active_cfg;

    bx_ingest_step(adc_word, int'(sb), cfg_word, int'(ctrl_all_seq.freeze), expect_data,
                   expect_ctrl);
    compare_outputs();
    if (ingest_ctrl_los != last_los) los_changes++;
    last_los = ingest_ctrl_los;
    cycle++;
  endtask

  task automatic reset_unit(input int clocks);
    rst_n = 1'b0;
    adc_ingest_sb = SB_IDLE;
    repeat (clocks) @(negedge clk);
    bx_ingest_reset(P);
    cycle = 0;
    for (int i = 0; i < 15; i++) active_cfg[i] = 0;
    active_cfg[8] = 1;
    active_cfg[9] = 1;
    active_cfg[10] = 1;
    active_cfg[11] = 4096;
    active_cfg[12] = 10;
    active_cfg[13] = 64;
    active_cfg[14] = 256;
    rst_n = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int total;
    bit realistic;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("debug=%d", debug_clocks)) debug_clocks = 0;
    bx_front_seed(seed);

    rst_n = 1'b0;
    ctrl_all_cfg = '0;
    set_reset_pending();
    ctrl_all_seq = '0;
    adc_ingest_sb = SB_IDLE;
    freeze_left = 0;
    words_compared = 0;
    samples_compared = 0;
    valid_words = 0;
    sat_words = 0;
    los_changes = 0;
    mismatches = 0;
    last_los = 1'b0;
    lane_dc = '{6.0, -4.0, 3.0, -7.0};
    iq_gain = '{1.12, 0.91};
    iq_phase = '{0.087, -0.26};

    repeat (3) @(negedge clk);
    reset_unit(2);

    // Realistic traffic with the reset configuration, so every loop settles and tracks
    total = 0;
    choose_signal(1'b1);
    repeat (3000) begin
      drive_and_check(1'b0);
      total++;
      @(negedge clk);
    end

    // Commits, corners, invalid words, low power and freeze
    commit_wait = 0;
    while (total < WORDS) begin
      bit commit;
      realistic = total < 9000;
      if (bx_front_uniform(300) == 0) choose_signal(realistic);
      commit = 1'b0;
      if (commit_wait > 0) begin
        commit_wait--;
      end else if (bx_front_uniform(200) == 0) begin
        randomize_pending(!realistic);
        commit = 1'b1;
        commit_wait = 30;
      end else if (bx_front_uniform(20) == 0) begin
        randomize_pending(!realistic);  // pending moves between markers
      end
      drive_and_check(commit);
      total++;
      @(negedge clk);
      if (total == 15000) begin
        reset_unit(3);
        choose_signal(1'b0);
      end
    end
    // Large offset under the reset configuration, long enough for the DC clamp
    set_reset_pending();
    signal_kind = SIG_OFFSET;
    rms = 30.0;
    invalid_percent = 1;
    freeze_left = 0;
    drive_and_check(1'b1);
    @(negedge clk);
    repeat (OFFSET_WORDS) begin
      drive_and_check(1'b0);
      @(negedge clk);
    end

    $display(
        "RESULT bx_ingest words %0d samples %0d valid %0d sat_words %0d los_changes %0d mismatches %0d",
        words_compared, samples_compared, valid_words, sat_words, los_changes, mismatches);
    $display("RESULT bx_ingest commits %0d frozen %0d clamps dc %0d gain %0d rho %0d qgain %0d",
             bx_ingest_cover(0), bx_ingest_cover(1), bx_ingest_cover(2), bx_ingest_cover(3),
             bx_ingest_cover(4), bx_ingest_cover(5));
    $display("RESULT bx_ingest los toggles %0d deskew ends %0d skew ends %0d dc updates %0d",
             bx_ingest_cover(6), bx_ingest_cover(7), bx_ingest_cover(8), bx_ingest_cover(9));
    if (mismatches != 0)
      $display(
          "RESULT bx_ingest first mismatch in clock %0d after %0d matching words",
          first_mismatch_clock,
          words_before_mismatch
      );
    if (mismatches != 0)
      $fatal(1, "kd_ingest differs from the bit-exact model in %0d places", mismatches);
    if (words_compared < 20000 || valid_words < 15000)
      $fatal(1, "too few words compared (%0d)", words_compared);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(20 * (WORDS + OFFSET_WORDS + 1000));
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
