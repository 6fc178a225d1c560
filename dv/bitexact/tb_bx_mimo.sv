module tb_bx_mimo;
  import kd_pkg::*;

  `include "kd_bx_back.svh"

  localparam int WORDS = 5000;
  localparam int HISTORY = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // UNIT UNDER TEST
  kd_smp_t [    NPOL-1:0][  T2-1:0]           timing_mimo_data;
  kd_sb_t                                     timing_mimo_sb;
  kd_cfg_t                                    ctrl_all_cfg;
  kd_tap_t [    NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_mimo_taps;
  logic                                       adapt_mimo_taps_load;
  logic    [SF_POS_W-1:0]                     frame_mimo_pos;
  logic                                       frame_mimo_pos_valid;
  logic    [    NPOL-1:0][     2:0]           frame_mimo_align;
  kd_sym_t [    NPOL-1:0][   P-1:0]           mimo_foe_data;
  kd_sb_t                                     mimo_foe_sb;
  logic                                       mimo_ctrl_sat;

  kd_mimo u_mimo (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timing_mimo_data    (timing_mimo_data),
      .timing_mimo_sb      (timing_mimo_sb),
      .ctrl_all_cfg        (ctrl_all_cfg),
      .adapt_mimo_taps     (adapt_mimo_taps),
      .adapt_mimo_taps_load(adapt_mimo_taps_load),
      .frame_mimo_pos      (frame_mimo_pos),
      .frame_mimo_pos_valid(frame_mimo_pos_valid),
      .frame_mimo_align    (frame_mimo_align),
      .mimo_foe_data       (mimo_foe_data),
      .mimo_foe_sb         (mimo_foe_sb),
      .mimo_ctrl_sat       (mimo_ctrl_sat)
  );

  // STIMULUS STATE
  typedef struct {
    kd_smp_t [NPOL-1:0][T2-1:0] data;
    kd_sb_t                     sb;
    logic                       taps_load;
    logic [NPOL-1:0][2:0]       align;
  } stimulus_t;

  stimulus_t history[HISTORY];
  int handle;
  int cycle = 0;
  int words_compared = 0;
  longint symbols_compared = 0;
  int saturated_words = 0;
  int tap_loads = 0;
  int unclean_words = 0;

  // Stimulus regimes: 0 realistic taps and data, 1 random taps, 2 extreme corners, 3 small
  // random taps.
  int regime = 0;
  real data_rms = 64.0;
  bit corner_word = 1'b0;
  int pos_next = 0;
  logic [NPOL-1:0][2:0] align_setting = '0;

  function automatic int sample_component();
    case (regime)
      2: return bx_chance(50) ? -512 : 511;
      default: begin
        if (corner_word && bx_chance(3)) return bx_chance(50) ? -512 : 511;
        if (corner_word && bx_chance(5)) return int'($urandom_range(1023, 0)) - 512;
        return bx_clip(int'($floor(data_rms * bx_gauss() + 0.5)), -512, 511);
      end
    endcase
  endfunction

  function automatic kd_tap_t pick_tap(int out_pol, int in_pol, int tap);
    kd_tap_t value;
    int re, im;
    case (regime)
      1: begin
        re = int'($urandom_range(4095, 0)) - 2048;
        im = int'($urandom_range(4095, 0)) - 2048;
      end
      3: begin
        re = int'($urandom_range(600, 0)) - 300;
        im = int'($urandom_range(600, 0)) - 300;
      end
      2: begin
        re = bx_chance(50) ? -2048 : 2047;
        im = bx_chance(50) ? -2048 : 2047;
      end
      default: begin
        // a main tap near 1.0 on the own polarization and small leakage elsewhere
        real scale = (tap == 7 && out_pol == in_pol) ? 1.0 : 0.08;
        re = bx_clip(
            int'($floor(
                1024.0 * scale * (1.0 + 0.2 * bx_gauss()) * (tap == 7 && out_pol == in_pol ? 1.0 : bx_gauss()) + 0.5
            )),
            -2048,
            2047
        );
        im = bx_clip(int'($floor(80.0 * bx_gauss() + 0.5)), -2048, 2047);
      end
    endcase
    value.re = TAP_W'(re);
    value.im = TAP_W'(im);
    return value;
  endfunction

  task automatic drive_word(int index);
    stimulus_t word;

    // regime changes, mostly realistic
    if (bx_chance(1)) begin
      case ($urandom_range(
          9, 0
      ))
        0: regime = 1;
        1, 2: regime = 3;
        3: regime = 2;
        default: regime = 0;
      endcase
    end
    if (bx_chance(2)) data_rms = 16.0 + 64.0 * bx_uniform();
    corner_word = bx_chance(5);

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int index_t2 = 0; index_t2 < T2; index_t2++) begin
        word.data[pol][index_t2].re = SMP_W'(sample_component());
        word.data[pol][index_t2].im = SMP_W'(sample_component());
      end
    end

    word.sb = SB_IDLE;
    word.sb.valid = bx_chance(93);
    word.sb.clean = word.sb.valid && bx_chance(93);
    word.sb.tag = bx_chance(20);
    word.sb.commit = bx_chance(3);
    word.sb.pos_valid = bx_chance(50);
    word.sb.pos = SF_POS_W'($urandom);

    // taps, loaded at random and sometimes back to back
    word.taps_load = bx_chance(4) ||
        (index > 0 && history[(index-1)%HISTORY].taps_load && bx_chance(30));
    for (int out_pol = 0; out_pol < NPOL; out_pol++)
      for (int in_pol = 0; in_pol < NPOL; in_pol++)
        for (int tap = 0; tap < NTAP; tap++)
          adapt_mimo_taps[out_pol][in_pol][tap] = pick_tap(out_pol, in_pol, tap);

    // aligner: every pair in turn early on, then random settings including clamped codes
    if (index < 25 * 40) begin
      if (index % 40 == 0) begin
        align_setting[0] = 3'((index / 40) % 5 - 2);
        align_setting[1] = 3'((index / 40) / 5 - 2);
      end
    end else if (bx_chance(3)) begin
      align_setting[0] = 3'($urandom);
      align_setting[1] = bx_chance(70) ? 3'($urandom) : align_setting[0];
    end
    word.align = align_setting;

    history[index%HISTORY] = word;

    timing_mimo_data = word.data;
    timing_mimo_sb = word.sb;
    ctrl_all_cfg = kd_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    adapt_mimo_taps_load = word.taps_load;
    frame_mimo_align = word.align;
    if (bx_chance(3)) pos_next = int'($urandom_range(SF_SYMBOLS - 1, 0));
    frame_mimo_pos = SF_POS_W'(pos_next);
    frame_mimo_pos_valid = bx_chance(85);
    pos_next = (pos_next + P) % SF_SYMBOLS;

    for (int pol = 0; pol < NPOL; pol++)
      for (int index_t2 = 0; index_t2 < T2; index_t2++)
        kd_bx_mimo_set_sample(handle, pol, index_t2, int'(word.data[pol][index_t2]));
    for (int out_pol = 0; out_pol < NPOL; out_pol++)
      for (int in_pol = 0; in_pol < NPOL; in_pol++)
        for (int tap = 0; tap < NTAP; tap++)
          kd_bx_mimo_set_tap(handle, out_pol, in_pol, tap,
                             int'(adapt_mimo_taps[out_pol][in_pol][tap]));
    kd_bx_mimo_set_sideband(handle, int'(word.sb));
    kd_bx_mimo_set_control(handle, int'(word.taps_load), int'(word.align[0]), int'(word.align[1]),
                           int'(frame_mimo_pos), int'(frame_mimo_pos_valid));
  endtask

  function automatic string describe_input(int index);
    stimulus_t word = history[index%HISTORY];
    return $sformatf(
        "input word %0d: sb valid %0b clean %0b, taps_load %0b, align presented 5 clocks later %0d/%0d",
        index,
        word.sb.valid,
        word.sb.clean,
        word.taps_load,
        $signed(
            history[(index+5)%HISTORY].align[0]
        ),
        $signed(
            history[(index+5)%HISTORY].align[1]
        )
    );
  endfunction

  // COMPARISON
  task automatic compare_word(int index);
    int source_index = index - MIMO_DEPTH;
    bit reset_word = kd_bx_mimo_reset_word(handle) != 0;
    bit word_ok = 1'b1;
    kd_sb_t expected_sb = kd_sb_t'(kd_bx_mimo_sideband(handle));

    if (mimo_foe_sb !== expected_sb) begin
      bx_mismatch($sformatf(
                  "clock %0d sideband expected {%s} seen {%s} (%s)",
                  index,
                  bx_sideband(
                      expected_sb
                  ),
                  bx_sideband(
                      mimo_foe_sb
                  ),
                  reset_word ? "word from reset" : describe_input(
                      source_index
                  )
                  ));
      word_ok = 1'b0;
    end
    if (mimo_ctrl_sat !== 1'(kd_bx_mimo_sat(handle))) begin
      bx_mismatch($sformatf(
                  "clock %0d sat expected %0d seen %b (%s)",
                  index,
                  kd_bx_mimo_sat(
                      handle
                  ),
                  mimo_ctrl_sat,
                  reset_word ? "word from reset" : describe_input(
                      source_index
                  )
                  ));
      word_ok = 1'b0;
    end

    if (!reset_word) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int lane = 0; lane < P; lane++) begin
          kd_sym_t expected = kd_sym_t'(kd_bx_mimo_symbol(handle, pol, lane));
          kd_sym_t seen = mimo_foe_data[pol][lane];
          if (kd_bx_mimo_symbol_known(handle, pol, lane) == 0) continue;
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
                            source_index
                        )
                        ));
            word_ok = 1'b0;
          end
          symbols_compared++;
        end
      end
      words_compared++;
      if (kd_bx_mimo_sat(handle) != 0) saturated_words++;
      if (!expected_sb.clean) unclean_words++;
    end
    if (!word_ok && bx_mismatches >= BX_REPORT_LIMIT)
      $fatal(1, "kd_mimo differs from the bit-exact model");
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int reset_points[2];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    handle = kd_bx_mimo_open(P);
    reset_points[0] = 2500 + int'($urandom_range(200, 0));
    reset_points[1] = 4000 + int'($urandom_range(200, 0));

    timing_mimo_data = '0;
    timing_mimo_sb = SB_IDLE;
    ctrl_all_cfg = '0;
    adapt_mimo_taps = '0;
    adapt_mimo_taps_load = 1'b0;
    frame_mimo_pos = '0;
    frame_mimo_pos_valid = 1'b0;
    frame_mimo_align = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < WORDS; cycle++) begin
      if (cycle == reset_points[0] || cycle == reset_points[1]) begin
        // mid-traffic reset of three clocks, back to the centre spike and aligner 0
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        kd_bx_mimo_reset(handle);
      end
      drive_word(cycle);
      if (history[cycle%HISTORY].taps_load) tap_loads++;
      kd_bx_mimo_clock(handle);
      compare_word(cycle);
      @(posedge clk);
      #1;
    end

    if (bx_mismatches != 0)
      $fatal(1, "kd_mimo: %0d mismatches against the bit-exact model", bx_mismatches);
    if (words_compared < WORDS - 100 || saturated_words < 20 || tap_loads < 100 ||
        unclean_words < 50)
      $fatal(
          1,
          "kd_mimo: stimulus too thin (%0d words, %0d saturated, %0d loads)",
          words_compared,
          saturated_words,
          tap_loads
      );
    $display("RESULT kd_mimo words %0d symbols %0d saturated_words %0d tap_loads %0d unclean %0d",
             words_compared, symbols_compared, saturated_words, tap_loads, unclean_words);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * (WORDS + 200) * 10);
    $fatal(1, "kd_mimo: watchdog");
  end

endmodule
