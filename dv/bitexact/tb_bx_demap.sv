module tb_bx_demap;
  import kd_pkg::*;

  `include "kd_bx_back.svh"

  localparam int WORDS = 6000;
  localparam int TDATA_W = NPOL * P * LLR_PER_SYM * LLR_W;
  localparam int HISTORY = 8;
  localparam int KD_BX_DEPTH = DEMAP_DEPTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // UNIT UNDER TEST
  kd_sym_t [   NPOL-1:0][      P-1:0] cpr_demap_data;
  kd_sb_t                             cpr_demap_sb;
  kd_cfg_t                            ctrl_all_cfg;
  logic                               frame_demap_swap;
  logic                               frame_demap_conj;
  logic    [   NPOL-1:0][SCALE_W-1:0] frame_demap_scale;
  logic                               frame_demap_locked;
  logic                               demap_out_tvalid;
  logic    [TDATA_W-1:0]              demap_out_tdata;
  logic    [    2*P+1:0]              demap_out_tuser;
  logic                               demap_ctrl_commit_done;

  kd_demap u_demap (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cpr_demap_data        (cpr_demap_data),
      .cpr_demap_sb          (cpr_demap_sb),
      .ctrl_all_cfg          (ctrl_all_cfg),
      .frame_demap_swap      (frame_demap_swap),
      .frame_demap_conj      (frame_demap_conj),
      .frame_demap_scale     (frame_demap_scale),
      .frame_demap_locked    (frame_demap_locked),
      .demap_out_tvalid      (demap_out_tvalid),
      .demap_out_tdata       (demap_out_tdata),
      .demap_out_tuser       (demap_out_tuser),
      .demap_ctrl_commit_done(demap_ctrl_commit_done)
  );

  // STIMULUS STATE
  typedef struct {
    kd_sym_t [NPOL-1:0][P-1:0]    data;
    kd_sb_t                       sb;
    logic                         mode_16qam;
    logic                         scale_auto;
    logic [SCALE_W-1:0]           scale;
    logic                         swap;
    logic                         conj;
    logic [NPOL-1:0][SCALE_W-1:0] frame_scale;
    logic                         locked;
  } stimulus_t;

  stimulus_t history[HISTORY];
  int handle;
  int cycle = 0;
  int words_compared = 0;
  longint llrs_compared = 0;
  int erasure_words = 0;
  int commits_seen = 0;

  logic stream_16qam = 1'b0;
  real sigma = 40.0;
  int pos_next = 0;
  logic pos_on = 1'b1;

  function automatic logic [SCALE_W-1:0] pick_scale();
    case ($urandom_range(
        5, 0
    ))
      0: return 16'h0100;
      1: return 16'hFFFF;
      2: return 16'h0000;
      3: return SCALE_W'($urandom_range(1023, 1));
      default: return SCALE_W'($urandom);
    endcase
  endfunction

  task automatic drive_word(int index);
    stimulus_t word;
    int rail_percent;

    if (bx_chance(1)) stream_16qam = ~stream_16qam;
    if (bx_chance(2)) sigma = 2.0 + 120.0 * bx_uniform();
    rail_percent = (index % 1000 < 100) ? 40 : 3;

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        if (index < 256) begin
          // sweep of every 12-bit value on both components
          word.data[pol][lane].re = SYM_W'((index * 2 * P + pol * P + lane) * 2);
          word.data[pol][lane].im = SYM_W'((index * 2 * P + pol * P + lane) * 2 + 1);
        end else begin
          word.data[pol][lane].re = SYM_W'(bx_component(stream_16qam, sigma, rail_percent));
          word.data[pol][lane].im = SYM_W'(bx_component(stream_16qam, sigma, rail_percent));
        end
      end
    end

    // sideband
    word.sb = SB_IDLE;
    word.sb.valid = bx_chance(92);
    word.sb.clean = word.sb.valid && bx_chance(90);
    if (bx_chance(2)) word.sb.clean = 1'b1;
    word.sb.tag = bx_chance(20);
    word.sb.commit = bx_chance(4);
    if (bx_chance(1)) pos_on = ~pos_on;
    if (bx_chance(2)) begin
      case ($urandom_range(
          3, 0
      ))
        0: pos_next = SF_SYMBOLS - int'($urandom_range(P - 1, 0));
        1: pos_next = TRAIN_LEN - int'($urandom_range(P - 1, 0));
        2: pos_next = int'($urandom_range(SF_SYMBOLS - 1, 0));
        default: pos_next = PILOT_SPACING * int'($urandom_range(255, 4)) - 5;
      endcase
    end
    word.sb.pos_valid = pos_on;
    word.sb.pos = SF_POS_W'(pos_next);
    pos_next = (pos_next + P) % SF_SYMBOLS;

    // pending set, changed at random so that loads away from a marker would show
    if (word.sb.commit || bx_chance(30)) begin
      word.mode_16qam = bx_chance(50);
      word.scale_auto = bx_chance(40);
      word.scale = pick_scale();
    end else begin
      word.mode_16qam = history[(index+HISTORY-1)%HISTORY].mode_16qam;
      word.scale_auto = history[(index+HISTORY-1)%HISTORY].scale_auto;
      word.scale = history[(index+HISTORY-1)%HISTORY].scale;
    end
    if (index == 0) begin
      word.mode_16qam = 1'b1;
      word.scale_auto = 1'b0;
      word.scale = 16'h0100;
    end

    // frame outputs, held for stretches and sometimes changed every word
    if (index == 0 || bx_chance(10)) begin
      word.swap = bx_chance(50);
      word.conj = bx_chance(50);
      word.frame_scale[0] = pick_scale();
      word.frame_scale[1] = pick_scale();
      word.locked = bx_chance(60);
    end else begin
      word.swap = history[(index+HISTORY-1)%HISTORY].swap;
      word.conj = history[(index+HISTORY-1)%HISTORY].conj;
      word.frame_scale = history[(index+HISTORY-1)%HISTORY].frame_scale;
      word.locked = history[(index+HISTORY-1)%HISTORY].locked;
    end

    history[index%HISTORY] = word;

    cpr_demap_data = word.data;
    cpr_demap_sb = word.sb;
    ctrl_all_cfg = kd_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    ctrl_all_cfg.mode_16qam = word.mode_16qam;
    ctrl_all_cfg.llr_scale_auto = word.scale_auto;
    ctrl_all_cfg.llr_scale = word.scale;
    frame_demap_swap = word.swap;
    frame_demap_conj = word.conj;
    frame_demap_scale = word.frame_scale;
    frame_demap_locked = word.locked;

    for (int pol = 0; pol < NPOL; pol++)
      for (int lane = 0; lane < P; lane++)
        kd_bx_demap_set_symbol(handle, pol, lane, int'(word.data[pol][lane]));
    kd_bx_demap_set_sideband(handle, int'(word.sb));
    kd_bx_demap_set_config(handle, int'(word.mode_16qam), int'(word.scale_auto), int'(word.scale));
    kd_bx_demap_set_frame(handle, int'(word.swap), int'(word.conj), int'(word.frame_scale[0]),
                          int'(word.frame_scale[1]), int'(word.locked));
  endtask

  function automatic string describe_input(int index, int pol, int lane);
    stimulus_t word = history[index%HISTORY];
    int source = word.swap ? 1 - pol : pol;
    kd_sym_t symbol = word.data[source][lane];
    int re = int'(symbol.re);
    int im = int'(symbol.im);
    return $sformatf(
        "input word %0d: symbol[%0d][%0d] = (%0d, %0d), sb valid %0b clean %0b commit %0b pos_valid %0b pos %0d, swap %0b conj %0b, frame scales %0h %0h, locked %0b, pending mode_16qam %0b auto %0b scale %0h",
        index,
        source,
        lane,
        re,
        im,
        word.sb.valid,
        word.sb.clean,
        word.sb.commit,
        word.sb.pos_valid,
        word.sb.pos,
        word.swap,
        word.conj,
        word.frame_scale[0],
        word.frame_scale[1],
        word.locked,
        word.mode_16qam,
        word.scale_auto,
        word.scale
    );
  endfunction

  // COMPARISON
  // The model returns the beat for this clock, and the unit has shown it since the last edge.
  task automatic compare_word(int index);
    int source_index = index - KD_BX_DEPTH;
    bit reset_word = kd_bx_demap_reset_word(handle) != 0;
    bit word_ok = 1'b1;

    if (demap_out_tvalid !== 1'(kd_bx_demap_tvalid(handle))) begin
      bx_mismatch($sformatf(
                  "clock %0d tvalid expected %0d seen %b",
                  index,
                  kd_bx_demap_tvalid(
                      handle
                  ),
                  demap_out_tvalid
                  ));
      word_ok = 1'b0;
    end
    if (demap_ctrl_commit_done !== 1'(kd_bx_demap_commit_done(handle))) begin
      bx_mismatch($sformatf(
                  "clock %0d commit_done expected %0d seen %b",
                  index,
                  kd_bx_demap_commit_done(
                      handle
                  ),
                  demap_ctrl_commit_done
                  ));
      word_ok = 1'b0;
    end

    for (int bit_index = 0; bit_index < 2 * P + 2; bit_index++) begin
      // The locked flag of a word that was in the pipeline at reset is not specified.
      if (reset_word && bit_index == 2 * P) continue;
      if (demap_out_tuser[bit_index] !== 1'(kd_bx_demap_tuser(handle, bit_index))) begin
        bx_mismatch($sformatf(
                    "clock %0d tuser[%0d] expected %0d seen %b (%s)",
                    index,
                    bit_index,
                    kd_bx_demap_tuser(
                        handle, bit_index
                    ),
                    demap_out_tuser[bit_index],
                    reset_word ? "word from reset" : describe_input(
                        source_index, 0, bit_index % P
                    )
                    ));
        word_ok = 1'b0;
      end
    end

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        for (int slot = 0; slot < LLR_PER_SYM; slot++) begin
          logic [LLR_W-1:0] seen = demap_out_tdata[24*(pol*P+lane)+6*slot+:6];
          int expected = reset_word ? 0 : kd_bx_demap_llr(handle, pol, lane, slot);
          if (seen !== LLR_W'(expected)) begin
            bx_mismatch($sformatf(
                        "clock %0d llr pol %0d lane %0d slot %0d expected %0d seen %0d (%s)",
                        index,
                        pol,
                        lane,
                        slot,
                        expected,
                        $signed(
                            seen
                        ),
                        reset_word ? "word from reset, erasure expected" : describe_input(
                            source_index, pol, lane
                        )
                        ));
            word_ok = 1'b0;
          end
          llrs_compared++;
        end
      end
    end

    if (!reset_word) begin
      words_compared++;
      if (kd_bx_demap_tvalid(handle) != 0 && history[source_index%HISTORY].sb.clean == 1'b0)
        erasure_words++;
      if (kd_bx_demap_commit_done(handle) != 0) commits_seen++;
    end
    if (!word_ok && bx_mismatches >= BX_REPORT_LIMIT)
      $fatal(1, "kd_demap differs from the bit-exact model");
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int reset_points[2];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    handle = kd_bx_demap_open(P);
    reset_points[0] = 2500 + int'($urandom_range(200, 0));
    reset_points[1] = 4700 + int'($urandom_range(200, 0));

    cpr_demap_data = '0;
    cpr_demap_sb = SB_IDLE;
    ctrl_all_cfg = '0;
    frame_demap_swap = 1'b0;
    frame_demap_conj = 1'b0;
    frame_demap_scale = '0;
    frame_demap_locked = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < WORDS; cycle++) begin
      if (cycle == reset_points[0] || cycle == reset_points[1]) begin
        // mid-traffic reset of three clocks, the model restarts with it
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        kd_bx_demap_reset(handle);
      end
      drive_word(cycle);
      kd_bx_demap_clock(handle);
      compare_word(cycle);
      @(posedge clk);
      #1;
    end

    if (bx_mismatches != 0)
      $fatal(1, "kd_demap: %0d mismatches against the bit-exact model", bx_mismatches);
    if (words_compared < WORDS - 100 || erasure_words < 50 || commits_seen < 50)
      $fatal(
          1,
          "kd_demap: stimulus too thin (%0d words, %0d erasures, %0d commits)",
          words_compared,
          erasure_words,
          commits_seen
      );
    $display("RESULT kd_demap words %0d llrs %0d erasure_words %0d commits %0d", words_compared,
             llrs_compared, erasure_words, commits_seen);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * (WORDS + 200) * 10);
    $fatal(1, "kd_demap: watchdog");
  end

endmodule
