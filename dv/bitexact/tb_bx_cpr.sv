module tb_bx_cpr;
  import kd_pkg::*;

  `include "kd_bx_back.svh"

  localparam int WORDS = 8000;
  localparam int HISTORY = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // UNIT UNDER TEST
  kd_sym_t   [  NPOL-1:0][     P-1:0] foe_cpr_data;
  kd_sb_t                             foe_cpr_sb;
  kd_cfg_t                            ctrl_all_cfg;
  kd_seq_t                            ctrl_all_seq;
  logic      [       1:0]             frame_cpr_ref_map;
  logic      [  NPOL-1:0][       1:0] frame_cpr_quadrant;
  logic                               frame_cpr_quadrant_valid;
  kd_sym_t   [  NPOL-1:0][     P-1:0] cpr_demap_data;
  kd_sb_t                             cpr_demap_sb;
  kd_phase_t [  NPOL-1:0][NBLOCK-1:0] cpr_adapt_phase;
  logic      [NBLOCK-1:0]             cpr_adapt_phase_valid;
  logic      [  NPOL-1:0][kd_cpr_pkg::NENTRY-1:0] cpr_lock_checked;
  logic      [  NPOL-1:0][kd_cpr_pkg::NENTRY-1:0] cpr_lock_wrong;
  logic      [  NPOL-1:0]             cpr_lock_corrected;
  logic      [       7:0]             cpr_ctrl_slips;
  logic                               cpr_ctrl_sat;

  kd_cpr u_cpr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .foe_cpr_data            (foe_cpr_data),
      .foe_cpr_sb              (foe_cpr_sb),
      .ctrl_all_cfg            (ctrl_all_cfg),
      .ctrl_all_seq            (ctrl_all_seq),
      .frame_cpr_ref_map       (frame_cpr_ref_map),
      .frame_cpr_quadrant      (frame_cpr_quadrant),
      .frame_cpr_quadrant_valid(frame_cpr_quadrant_valid),
      .cpr_demap_data          (cpr_demap_data),
      .cpr_demap_sb            (cpr_demap_sb),
      .cpr_adapt_phase         (cpr_adapt_phase),
      .cpr_adapt_phase_valid   (cpr_adapt_phase_valid),
      .cpr_lock_checked        (cpr_lock_checked),
      .cpr_lock_wrong          (cpr_lock_wrong),
      .cpr_lock_corrected      (cpr_lock_corrected),
      .cpr_ctrl_slips          (cpr_ctrl_slips),
      .cpr_ctrl_sat            (cpr_ctrl_sat)
  );

  // STIMULUS STATE
  typedef struct {
    kd_sym_t [NPOL-1:0][P-1:0] data;
    kd_sb_t                    sb;
    logic                      pending_16qam;
    logic                      pending_enable;
    logic                      freeze;
    logic                      quadrant_valid;
    int                        scenario;
  } stimulus_t;

  // Scenarios: 0 constant phase, 1 slow ramp, 2 fast ramp, 3 steps, 4 noise only (loss of
  // signal), 5 random full-scale symbols, 6 steps of exactly a multiple of pi/8.
  localparam int SCENARIOS = 7;

  stimulus_t history[HISTORY];
  int handle;
  int cycle = 0;
  int words_compared = 0;
  longint symbols_compared = 0;
  int saturated_words = 0;
  int commits_seen = 0;
  int quadrant_pulses = 0;
  int frozen_clocks = 0;
  int early_compared = 0;
  int slips_seen = 0;
  int armed_clocks = 0;
  int reacquires = 0;
  int pos_next = 0;
  int scenario_words[SCENARIOS];

  int scenario = 0;
  logic stream_16qam = 1'b0;
  real sigma = 30.0;
  real phase[NPOL] = '{0.0, 0.0};
  real rate[NPOL] = '{0.0, 0.0};
  logic pending_16qam = 1'b0;
  logic pending_enable = 1'b1;
  logic freeze_on = 1'b0;

  // Scenarios follow in turn from a random start, so every one runs in every test.
  task automatic new_scenario();
    scenario = (scenario + 1) % SCENARIOS;
    if (bx_chance(30)) stream_16qam = ~stream_16qam;
    sigma = stream_16qam ? 8.0 + 40.0 * bx_uniform() : 10.0 + 90.0 * bx_uniform();
    for (int pol = 0; pol < NPOL; pol++) begin
      phase[pol] = 2.0 * BX_PI * bx_uniform();
      case (scenario)
        1: rate[pol] = (bx_uniform() - 0.5) * 2.0e-3;
        2: rate[pol] = (bx_uniform() - 0.5) * 2.0e-2;
        default: rate[pol] = 0.0;
      endcase
    end
  endtask

  task automatic drive_word(int index);
    stimulus_t word;

    if (index % 250 == 0) new_scenario();
    scenario_words[scenario]++;

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        int re, im;
        real ideal_re, ideal_im;
        int  eighths = int'($urandom_range(4, 0)) - 2;
        real step = (bx_uniform() - 0.5) * 1.1;
        if (scenario == 3 && bx_chance(1)) phase[pol] = phase[pol] + step;
        if (scenario == 6 && (lane == 0 || lane == 8) && bx_chance(10))
          phase[pol] = phase[pol] + BX_PI / 8.0 * real'(eighths);
        phase[pol] = phase[pol] + rate[pol];
        case (scenario)
          4: begin
            re = bx_clip(int'($floor(300.0 * bx_gauss() + 0.5)), -2048, 2047);
            im = bx_clip(int'($floor(300.0 * bx_gauss() + 0.5)), -2048, 2047);
          end
          5: begin
            re = bx_component(stream_16qam, sigma, 60);
            im = bx_component(stream_16qam, sigma, 60);
          end
          default: begin
            ideal_re = real'(bx_level(stream_16qam));
            ideal_im = real'(bx_level(stream_16qam));
            re = bx_clip(
                int'($floor(
                    ideal_re * $cos(
                        phase[pol]
                    ) - ideal_im * $sin(
                        phase[pol]
                    ) + sigma * bx_gauss() + 0.5
                )),
                -2048,
                2047
            );
            im = bx_clip(
                int'($floor(
                    ideal_re * $sin(
                        phase[pol]
                    ) + ideal_im * $cos(
                        phase[pol]
                    ) + sigma * bx_gauss() + 0.5
                )),
                -2048,
                2047
            );
          end
        endcase
        word.data[pol][lane].re = SYM_W'(re);
        word.data[pol][lane].im = SYM_W'(im);
      end
    end

    word.sb = SB_IDLE;
    word.sb.valid = bx_chance(95);
    word.sb.clean = word.sb.valid && bx_chance(95);
    word.sb.tag = bx_chance(20);
    word.sb.commit = bx_chance(2);
    word.sb.pos_valid = bx_chance(90);
    if (bx_chance(1)) pos_next = int'($urandom_range(SF_SYMBOLS - 1, 0));
    word.sb.pos = SF_POS_W'(pos_next);
    pos_next = (pos_next + P) % SF_SYMBOLS;

    // The pending set changes away from markers too, so an early load would show.
    if (word.sb.commit && bx_chance(60)) pending_16qam = stream_16qam;
    else if (bx_chance(3)) pending_16qam = bx_chance(50);
    if (bx_chance(3)) pending_enable = bx_chance(85);
    word.pending_16qam  = pending_16qam;
    word.pending_enable = pending_enable;

    if (bx_chance(1)) freeze_on = ~freeze_on;
    if (freeze_on && bx_chance(10)) freeze_on = 1'b0;
    word.freeze = freeze_on || bx_chance(1) || scenario == 4;
    word.quadrant_valid = $urandom_range(199, 0) == 0;
    word.scenario = scenario;

    history[index%HISTORY] = word;

    foe_cpr_data = word.data;
    foe_cpr_sb = word.sb;
    ctrl_all_cfg = kd_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    ctrl_all_cfg.mode_16qam = word.pending_16qam;
    ctrl_all_cfg.cpr_enable = word.pending_enable;
    ctrl_all_seq = kd_seq_t'($urandom);
    ctrl_all_seq.freeze = word.freeze;
    ctrl_all_seq.reacquire = $urandom_range(599, 0) == 0;
    if (ctrl_all_seq.reacquire) reacquires++;
    frame_cpr_ref_map = 2'($urandom);
    frame_cpr_quadrant = 4'($urandom);
    frame_cpr_quadrant_valid = word.quadrant_valid;

    for (int pol = 0; pol < NPOL; pol++)
      for (int lane = 0; lane < P; lane++)
        kd_bx_cpr_set_symbol(handle, pol, lane, int'(word.data[pol][lane]));
    kd_bx_cpr_set_sideband(handle, int'(word.sb));
    kd_bx_cpr_set_config(handle, int'(word.pending_16qam), int'(word.pending_enable));
    kd_bx_cpr_set_control(handle, int'(word.freeze), int'(frame_cpr_ref_map),
                          int'(frame_cpr_quadrant[0]), int'(frame_cpr_quadrant[1]),
                          int'(word.quadrant_valid));
    kd_bx_cpr_set_reacquire(handle, int'(ctrl_all_seq.reacquire));
    if (word.freeze) frozen_clocks++;
    if (word.quadrant_valid) quadrant_pulses++;
  endtask

  function automatic string describe_input(int index, int pol, int lane);
    stimulus_t word = history[index%HISTORY];
    kd_sym_t symbol = word.data[pol][lane];
    int re = int'(symbol.re);
    int im = int'(symbol.im);
    return $sformatf(
        "input word %0d: symbol[%0d][%0d] = (%0d, %0d), sb valid %0b clean %0b commit %0b, scenario %0d",
        index,
        pol,
        lane,
        re,
        im,
        word.sb.valid,
        word.sb.clean,
        word.sb.commit,
        word.scenario
    );
  endfunction

  // COMPARISON
  task automatic compare_word(int index);
    int source_index = index - CPR_DEPTH;
    bit reset_word = kd_bx_cpr_reset_word(handle) != 0;
    bit word_ok = 1'b1;
    kd_sb_t expected_sb = kd_sb_t'(kd_bx_cpr_sideband(handle));

    if (cpr_demap_sb !== expected_sb) begin
      bx_mismatch($sformatf(
                  "clock %0d sideband expected {%s} seen {%s}",
                  index,
                  bx_sideband(
                      expected_sb
                  ),
                  bx_sideband(
                      cpr_demap_sb
                  )
                  ));
      word_ok = 1'b0;
    end
    if (kd_bx_cpr_sat_known(handle) != 0 && cpr_ctrl_sat !== 1'(kd_bx_cpr_sat(handle))) begin
      bx_mismatch($sformatf(
                  "clock %0d sat expected %0d seen %b", index, kd_bx_cpr_sat(handle), cpr_ctrl_sat
                  ));
      word_ok = 1'b0;
    end
    if (cpr_ctrl_slips !== 8'(kd_bx_cpr_slips(handle))) begin
      bx_mismatch(
          $sformatf(
          "clock %0d slips expected %0d seen %0d", index, kd_bx_cpr_slips(handle), cpr_ctrl_slips));
      word_ok = 1'b0;
    end

    // The pilot flags are checked against their model in the unit testbench. Here the
    // corrections of the lock indication must add up to the slip count, and only a measured
    // pilot can be wrong.
    if (int'(cpr_lock_corrected[0]) + int'(cpr_lock_corrected[1]) != int'(cpr_ctrl_slips) ||
        (cpr_lock_corrected & ~{|cpr_lock_wrong[1], |cpr_lock_wrong[0]}) != '0 ||
        (cpr_lock_wrong & ~cpr_lock_checked) != '0) begin
      bx_mismatch($sformatf("clock %0d corrections %b against slips %0d and wrong pilots %b %b",
                            index, cpr_lock_corrected, cpr_ctrl_slips, cpr_lock_wrong[1],
                            cpr_lock_wrong[0]));
      word_ok = 1'b0;
    end

    slips_seen += int'(cpr_ctrl_slips);
    armed_clocks += kd_bx_cpr_armed(handle);

    // early estimates belong to the word that entered 16 clocks ago
    for (int block = 0; block < NBLOCK; block++) begin
      if (cpr_adapt_phase_valid[block] !== 1'(kd_bx_cpr_early_valid(handle, block))) begin
        bx_mismatch($sformatf(
                    "clock %0d early valid[%0d] expected %0d seen %b",
                    index,
                    block,
                    kd_bx_cpr_early_valid(
                        handle, block
                    ),
                    cpr_adapt_phase_valid[block]
                    ));
        word_ok = 1'b0;
      end
      for (int pol = 0; pol < NPOL; pol++) begin
        if (kd_bx_cpr_early_known(handle) == 0) continue;
        if (cpr_adapt_phase[pol][block] !== PHASE_W'(kd_bx_cpr_early_phase(
                handle, pol, block
            ))) begin
          bx_mismatch($sformatf(
                      "clock %0d early phase[%0d][%0d] expected %0d seen %0d",
                      index,
                      pol,
                      block,
                      kd_bx_cpr_early_phase(
                          handle, pol, block
                      ),
                      cpr_adapt_phase[pol][block]
                      ));
          word_ok = 1'b0;
        end
        early_compared++;
      end
    end

    if (!reset_word) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int lane = 0; lane < P; lane++) begin
          kd_sym_t expected = kd_sym_t'(kd_bx_cpr_symbol(handle, pol, lane));
          kd_sym_t seen = cpr_demap_data[pol][lane];
          if (kd_bx_cpr_symbol_known(handle, pol, lane) == 0) continue;
          if (seen !== expected) begin
            bx_mismatch($sformatf(
                        "clock %0d pol %0d lane %0d expected (%0d, %0d) seen (%0d, %0d) (%s)",
                        index,
                        pol,
                        lane,
                        int'(expected.re),
                        int'(expected.im),
                        int'(seen.re),
                        int'(seen.im),
                        describe_input(
                            source_index, pol, lane
                        )
                        ));
            word_ok = 1'b0;
          end
          symbols_compared++;
        end
      end
      words_compared++;
      if (kd_bx_cpr_sat(handle) != 0) saturated_words++;
      if (expected_sb.commit) commits_seen++;
    end
    if (!word_ok && bx_mismatches >= BX_REPORT_LIMIT)
      $fatal(1, "kd_cpr differs from the bit-exact model");
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int reset_points[2];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    handle   = kd_bx_cpr_open(P);
    scenario = int'($urandom_range(SCENARIOS - 1, 0));
    for (int index = 0; index < SCENARIOS; index++) scenario_words[index] = 0;
    reset_points[0] = 3000 + int'($urandom_range(300, 0));
    reset_points[1] = 6000 + int'($urandom_range(300, 0));

    foe_cpr_data = '0;
    foe_cpr_sb = SB_IDLE;
    ctrl_all_cfg = '0;
    ctrl_all_seq = '0;
    frame_cpr_ref_map = '0;
    frame_cpr_quadrant = '0;
    frame_cpr_quadrant_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < WORDS; cycle++) begin
      if (cycle == reset_points[0] || cycle == reset_points[1]) begin
        // mid-traffic reset of three clocks, unwrap state and configuration restart
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        kd_bx_cpr_reset(handle);
      end
      drive_word(cycle);
      kd_bx_cpr_clock(handle);
      compare_word(cycle);
      @(posedge clk);
      #1;
    end

    if (bx_mismatches != 0)
      $fatal(1, "kd_cpr: %0d mismatches against the bit-exact model", bx_mismatches);
    if (words_compared < WORDS - 100 || saturated_words < 20 || commits_seen < 50 ||
        quadrant_pulses < 20 || slips_seen < 20 || armed_clocks < WORDS / 2 || reacquires < 4)
      $fatal(
          1,
          "kd_cpr: stimulus too thin (%0d words, %0d saturated, %0d commits)",
          words_compared,
          saturated_words,
          commits_seen
      );
    $display(
        "RESULT kd_cpr words %0d symbols %0d saturated_words %0d commits %0d quadrant_pulses %0d frozen %0d early %0d slips %0d armed %0d reacquires %0d",
        words_compared, symbols_compared, saturated_words, commits_seen, quadrant_pulses,
        frozen_clocks, early_compared, slips_seen, armed_clocks, reacquires);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * (WORDS + 200) * 10);
    $fatal(1, "kd_cpr: watchdog");
  end

endmodule
