module tb_bx_foe;
  import kd_pkg::*;

  `include "kd_bx_back.svh"

  localparam int WORDS = 6000;
  localparam int HISTORY = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // UNIT UNDER TEST
  kd_sym_t     [ NPOL-1:0][P-1:0] mimo_foe_data;
  kd_sb_t                         mimo_foe_sb;
  kd_cfg_t                        ctrl_all_cfg;
  kd_seq_t                        ctrl_all_seq;
  logic signed [NCO_W-1:0]        frame_foe_coarse_inc;
  logic                           frame_foe_coarse_valid;
  kd_sym_t     [ NPOL-1:0][P-1:0] foe_cpr_data;
  kd_sb_t                         foe_cpr_sb;
  logic        [NCO_W-1:0]        foe_adapt_phase;
  logic signed [NCO_W-1:0]        foe_adapt_inc;
  logic signed [NCO_W-1:0]        foe_ctrl_inc;
  logic                           foe_ctrl_sat;

  kd_foe u_foe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mimo_foe_data         (mimo_foe_data),
      .mimo_foe_sb           (mimo_foe_sb),
      .ctrl_all_cfg          (ctrl_all_cfg),
      .ctrl_all_seq          (ctrl_all_seq),
      .frame_foe_coarse_inc  (frame_foe_coarse_inc),
      .frame_foe_coarse_valid(frame_foe_coarse_valid),
      .foe_cpr_data          (foe_cpr_data),
      .foe_cpr_sb            (foe_cpr_sb),
      .foe_adapt_phase       (foe_adapt_phase),
      .foe_adapt_inc         (foe_adapt_inc),
      .foe_ctrl_inc          (foe_ctrl_inc),
      .foe_ctrl_sat          (foe_ctrl_sat)
  );

  // STIMULUS STATE
  typedef struct {
    kd_sym_t [NPOL-1:0][P-1:0] data;
    kd_sb_t                    sb;
    logic signed [NCO_W-1:0]   pending_inc;
    logic                      pending_track;
    logic [3:0]                pending_kp;
    logic [3:0]                pending_ki;
  } stimulus_t;

  stimulus_t history[HISTORY];
  int handle;
  int cycle = 0;
  int words_compared = 0;
  longint symbols_compared = 0;
  int saturated_words = 0;
  int commits_seen = 0;
  int increments_used = 0;

  logic stream_16qam = 1'b1;
  real sigma = 20.0;
  int rail_percent = 0;
  int pos_next = 0;
  logic signed [NCO_W-1:0] pending_inc = '0;
  logic pending_track = 1'b0;
  logic [3:0] pending_kp = 4'd14;
  logic [3:0] pending_ki = 4'd12;
  logic track_on = 1'b1;
  int tracking_clocks = 0;
  int coarse_loads = 0;

  function automatic logic signed [NCO_W-1:0] pick_increment();
    case ($urandom_range(
        7, 0
    ))
      0: return '0;
      1: return NCO_W'($urandom);
      2: return NCO_W'(int'($urandom_range(1800000, 0)) - 900000);  // +/-0.34 rad per symbol
      3: return NCO_W'(int'($urandom_range(2000, 0)) - 1000);
      4: return 24'h7FFFFF;
      5: return 24'h800000;
      6: return 24'h200000;  // 45 degrees per symbol
      default: return NCO_W'(1 << $urandom_range(23, 0));
    endcase
  endfunction

  task automatic drive_word(int index);
    stimulus_t word;

    if (bx_chance(1)) stream_16qam = ~stream_16qam;
    if (bx_chance(2)) sigma = 60.0 * bx_uniform();
    if (bx_chance(2)) rail_percent = bx_chance(30) ? 50 : 0;

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        word.data[pol][lane].re = SYM_W'(bx_component(stream_16qam, sigma, rail_percent));
        word.data[pol][lane].im = SYM_W'(bx_component(stream_16qam, sigma, rail_percent));
      end
    end

    word.sb = SB_IDLE;
    word.sb.valid = bx_chance(93);
    word.sb.clean = word.sb.valid && bx_chance(92);
    word.sb.tag = bx_chance(20);
    word.sb.commit = bx_chance(3) || index == 5;
    word.sb.pos_valid = bx_chance(80);
    if (bx_chance(2)) pos_next = int'($urandom_range(SF_SYMBOLS - 1, 0));
    word.sb.pos = SF_POS_W'(pos_next);
    pos_next = (pos_next + P) % SF_SYMBOLS;

    // The pending set changes away from markers too, so an early load would show.
    if (bx_chance(20)) pending_inc = pick_increment();
    if (bx_chance(3)) pending_track = bx_chance(70);
    if (bx_chance(3)) pending_kp = 4'($urandom_range(15, 4));
    if (bx_chance(3)) pending_ki = 4'($urandom_range(15, 6));
    word.pending_inc = pending_inc;
    word.pending_track = pending_track;
    word.pending_kp = pending_kp;
    word.pending_ki = pending_ki;

    history[index%HISTORY] = word;

    mimo_foe_data = word.data;
    mimo_foe_sb = word.sb;
    ctrl_all_cfg = kd_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    ctrl_all_cfg.foe_inc = word.pending_inc;
    ctrl_all_cfg.foe_track_enable = word.pending_track;
    ctrl_all_cfg.foe_kp_shift = word.pending_kp;
    ctrl_all_cfg.foe_ki_shift = word.pending_ki;

    // Sequencer bits are random apart from the ones the loop uses, which are mostly quiet so
    // that the loop runs long stretches between loads.
    if (bx_chance(2)) track_on = ~track_on;
    ctrl_all_seq = kd_seq_t'($urandom);
    ctrl_all_seq.foe_track = track_on || bx_chance(5);
    ctrl_all_seq.freeze = bx_chance(4);
    ctrl_all_seq.reacquire = $urandom_range(499, 0) == 0;
    frame_foe_coarse_inc = bx_chance(50) ? pick_increment() : NCO_W'($urandom);
    frame_foe_coarse_valid = $urandom_range(299, 0) == 0;
    if (frame_foe_coarse_valid) coarse_loads++;

    for (int pol = 0; pol < NPOL; pol++)
      for (int lane = 0; lane < P; lane++)
        kd_bx_foe_set_symbol(handle, pol, lane, int'(word.data[pol][lane]));
    kd_bx_foe_set_sideband(handle, int'(word.sb));
    kd_bx_foe_set_config(handle, int'(word.pending_inc));
    kd_bx_foe_set_loop(handle, int'(word.pending_track), int'(word.pending_kp),
                       int'(word.pending_ki));
    kd_bx_foe_set_control(handle, int'(ctrl_all_seq.foe_track), int'(ctrl_all_seq.freeze),
                          int'(ctrl_all_seq.reacquire), int'(frame_foe_coarse_inc),
                          int'(frame_foe_coarse_valid));
  endtask

  function automatic string describe_input(int index, int pol, int lane);
    stimulus_t word = history[index%HISTORY];
    kd_sym_t symbol = word.data[pol][lane];
    int re = int'(symbol.re);
    int im = int'(symbol.im);
    return $sformatf(
        "input word %0d: symbol[%0d][%0d] = (%0d, %0d), sb valid %0b commit %0b",
        index,
        pol,
        lane,
        re,
        im,
        word.sb.valid,
        word.sb.commit
    );
  endfunction

  // COMPARISON
  task automatic compare_word(int index);
    int source_index = index - FOE_DEPTH;
    bit reset_word = kd_bx_foe_reset_word(handle) != 0;
    bit word_ok = 1'b1;
    kd_sb_t expected_sb = kd_sb_t'(kd_bx_foe_sideband(handle));
    int phase = kd_bx_foe_phase(handle);
    int inc = kd_bx_foe_inc(handle);

    if (foe_cpr_sb !== expected_sb) begin
      bx_mismatch($sformatf(
                  "clock %0d sideband expected {%s} seen {%s}",
                  index,
                  bx_sideband(
                      expected_sb
                  ),
                  bx_sideband(
                      foe_cpr_sb
                  )
                  ));
      word_ok = 1'b0;
    end
    if (foe_ctrl_sat !== 1'(kd_bx_foe_sat(handle))) begin
      bx_mismatch($sformatf(
                  "clock %0d sat expected %0d seen %b", index, kd_bx_foe_sat(handle), foe_ctrl_sat
                  ));
      word_ok = 1'b0;
    end

    if (!reset_word) begin
      if (foe_adapt_phase !== NCO_W'(phase) || foe_adapt_inc !== NCO_W'(inc) ||
          foe_ctrl_inc !== NCO_W'(inc)) begin
        bx_mismatch($sformatf(
                    "clock %0d phase/inc expected %0h/%0d seen adapt %0h/%0d ctrl %0d (input word %0d)",
                    index,
                    phase,
                    inc,
                    foe_adapt_phase,
                    foe_adapt_inc,
                    foe_ctrl_inc,
                    source_index
                    ));
        word_ok = 1'b0;
      end
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int lane = 0; lane < P; lane++) begin
          kd_sym_t expected = kd_sym_t'(kd_bx_foe_symbol(handle, pol, lane));
          kd_sym_t seen = foe_cpr_data[pol][lane];
          if (seen !== expected) begin
            bx_mismatch($sformatf(
                        "clock %0d pol %0d lane %0d expected (%0d, %0d) seen (%0d, %0d), phase %0h inc %0d (%s)",
                        index,
                        pol,
                        lane,
                        int'(expected.re),
                        int'(expected.im),
                        int'(seen.re),
                        int'(seen.im),
                        phase,
                        inc,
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
      if (kd_bx_foe_sat(handle) != 0) saturated_words++;
      if (expected_sb.commit) commits_seen++;
      if (inc != 0) increments_used++;
      if (kd_bx_foe_freq(handle) != longint'(inc) * 65536) tracking_clocks++;
    end
    if (!word_ok && bx_mismatches >= BX_REPORT_LIMIT)
      $fatal(1, "kd_foe differs from the bit-exact model");
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int reset_points[2];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    handle = kd_bx_foe_open(P);
    reset_points[0] = 2500 + int'($urandom_range(200, 0));
    reset_points[1] = 4700 + int'($urandom_range(200, 0));

    mimo_foe_data = '0;
    mimo_foe_sb = SB_IDLE;
    ctrl_all_cfg = '0;
    ctrl_all_seq = '0;
    frame_foe_coarse_inc = '0;
    frame_foe_coarse_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < WORDS; cycle++) begin
      if (cycle == reset_points[0] || cycle == reset_points[1]) begin
        // mid-traffic reset of three clocks, phi0 and the increment restart at 0
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        kd_bx_foe_reset(handle);
      end
      drive_word(cycle);
      kd_bx_foe_clock(handle);
      compare_word(cycle);
      @(posedge clk);
      #1;
    end

    if (bx_mismatches != 0)
      $fatal(1, "kd_foe: %0d mismatches against the bit-exact model", bx_mismatches);
    if (words_compared < WORDS - 100 || saturated_words < 20 || commits_seen < 50 ||
        increments_used < WORDS / 2 || tracking_clocks < WORDS / 4 || coarse_loads < 5)
      $fatal(
          1,
          "kd_foe: stimulus too thin (%0d words, %0d saturated, %0d commits)",
          words_compared,
          saturated_words,
          commits_seen
      );
    $display(
        "RESULT kd_foe words %0d symbols %0d saturated_words %0d commits %0d coarse_loads %0d loop_moving %0d",
        words_compared, symbols_compared, saturated_words, commits_seen, coarse_loads,
        tracking_clocks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * (WORDS + 200) * 10);
    $fatal(1, "kd_foe: watchdog");
  end

endmodule
