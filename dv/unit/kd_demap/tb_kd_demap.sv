module tb_kd_demap;
  import kd_pkg::*;

  localparam int WORDS = 4000;
  localparam int RESET_AT = 2260;  // mid-traffic reset, three clocks long
  localparam int WATCHDOG = WORDS + 1000;
  localparam int TDATA_W = NPOL * P * LLR_PER_SYM * LLR_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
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

  kd_demap dut (.*);

  // REFERENCE
  // Max-log LLRs by exhaustive search over the levels of one dimension.
  typedef struct {
    logic               valid;
    logic [TDATA_W-1:0] tdata;
    logic [2*P+1:0]     tuser;
    logic               commit;
  } beat_t;

  beat_t expected[WORDS];

  function automatic int distance_metric(int value, bit mode_16qam, int slot);
    int count;
    longint best_zero;
    longint best_one;
    best_zero = 64'h7fff_ffff_ffff;
    best_one = 64'h7fff_ffff_ffff;
    count = mode_16qam ? 4 : 2;
    for (int code = 0; code < count; code++) begin
      int level;
      bit bit_value;
      if (mode_16qam) begin
        // code bit 0 is the sign bit, bit 1 the magnitude bit
        level = (1 - 2 * (code & 1)) * (1 + 2 * ((code >> 1) & 1)) * 256;
        bit_value = (slot < 2) ? code[0] : code[1];
      end else begin
        level = (1 - 2 * code) * 512;
        bit_value = code[0];
      end
      if (bit_value == 0) begin
        best_zero = ((longint'(value) - longint'(level)) ** 2 < best_zero) ? (longint'(value) - longint'(level)) ** 2 : best_zero;
      end else begin
        best_one = ((longint'(value) - longint'(level)) ** 2 < best_one) ? (longint'(value) - longint'(level)) ** 2 : best_one;
      end
    end
    if ((best_one - best_zero) % 1024 != 0) $fatal(1, "metric not a multiple of 1024");
    return int'((best_one - best_zero) / 1024);
  endfunction

  function automatic int reference_llr(int value, bit mode_16qam, int slot, int scale);
    int metric;
    longint size;
    if (!mode_16qam && slot >= 2) return 0;
    metric = distance_metric(value, mode_16qam, slot);
    size   = ((metric < 0 ? -longint'(metric) : longint'(metric)) * scale + 8192) / 16384;
    if (size > 31) size = 31;
    return metric < 0 ? -int'(size) : int'(size);
  endfunction

  // STIMULUS
  int cycle;
  int checked_llr;
  int nonzero_llr;
  int saturated_llr;
  int erased_words;
  int sf_flags;
  int known_flags;
  int commit_beats;
  int errors;
  bit model_16qam;
  bit model_auto;
  int model_scale;
  int sweep_value;

  localparam int SYM_RAIL = 2 ** (SYM_W - 1);

  function automatic int draw_value(int kind);
    case (kind)
      0: return $urandom_range(2 * SYM_RAIL - 1) - SYM_RAIL;
      1: return ($urandom_range(3) * 2 - 3) * 256 + $urandom_range(160) - 80;
      2: return ($urandom_range(1) * 2 - 1) * 512 + $urandom_range(300) - 150;
      default: return $urandom_range(1) != 0 ? SYM_RAIL - 1 : -SYM_RAIL;
    endcase
  endfunction

  task automatic drive_word(int index);
    kd_sb_t sideband;
    bit     commit;
    int     phase;

    phase  = index / 500;
    commit = (index % 500) == 20;

    // configuration changes only with a commit marker, as the pending set does
    if (commit) begin
      ctrl_all_cfg.mode_16qam     = phase[0];
      ctrl_all_cfg.llr_scale_auto = (phase % 4) == 3;
      case (phase % 3)
        0: ctrl_all_cfg.llr_scale = 16'h0100;
        1: ctrl_all_cfg.llr_scale = 16'(200 + $urandom_range(3000));
        default: ctrl_all_cfg.llr_scale = 16'hffff;
      endcase
      model_16qam = ctrl_all_cfg.mode_16qam;
      model_auto  = ctrl_all_cfg.llr_scale_auto;
      model_scale = int'(ctrl_all_cfg.llr_scale);
    end else if ($urandom_range(7) == 0) begin
      // pending-set fields that move without a marker must be ignored
      ctrl_all_cfg.mode_16qam = 1'($urandom_range(1));
      ctrl_all_cfg.llr_scale  = 16'($urandom);
    end

    sideband = SB_IDLE;
    sideband.valid = $urandom_range(15) != 0;
    sideband.clean = sideband.valid && ($urandom_range(9) != 0);
    sideband.tag = 1'($urandom_range(1));
    sideband.commit = commit;
    sideband.pos_valid = $urandom_range(7) != 0;
    case ($urandom_range(
        5
    ))
      0: sideband.pos = SF_POS_W'(SF_SYMBOLS - $urandom_range(P));
      1: sideband.pos = SF_POS_W'(TRAIN_LEN - $urandom_range(P));
      2: sideband.pos = SF_POS_W'($urandom_range(SF_WORDS - 1) * P);
      default: sideband.pos = SF_POS_W'($urandom);
    endcase
    cpr_demap_sb = sideband;

    frame_demap_swap = 1'($urandom_range(1));
    frame_demap_conj = 1'($urandom_range(1));
    frame_demap_locked = 1'($urandom_range(1));
    frame_demap_scale[0] = 16'($urandom_range(4000));
    frame_demap_scale[1] = 16'($urandom_range(1) != 0 ? 16'hffff : $urandom_range(600));

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        int re;
        int im;
        if (index < 300) begin
          // deterministic sweep over the whole input range
          re = sweep_value;
          im = -1 - sweep_value;
          sweep_value = (sweep_value + 7 > SYM_RAIL - 1) ? sweep_value + 7 - 2 * SYM_RAIL :
              sweep_value + 7;
        end else begin
          re = draw_value($urandom_range(3));
          im = draw_value($urandom_range(3));
        end
        cpr_demap_data[pol][lane].re = SYM_W'(re);
        cpr_demap_data[pol][lane].im = SYM_W'(im);
      end
    end

    // expected beat
    expected[index].valid  = sideband.valid;
    expected[index].commit = sideband.commit;
    expected[index].tdata  = '0;
    expected[index].tuser  = '0;
    for (int lane = 0; lane < P; lane++) begin
      int position;
      position = (int'(sideband.pos) + lane) % SF_SYMBOLS;
      expected[index].tuser[lane] = sideband.pos_valid && position == 0;
      expected[index].tuser[P+lane] = sideband.pos_valid
          && (position < TRAIN_LEN || (position % PILOT_SPACING) == 0);
    end
    expected[index].tuser[2*P]   = frame_demap_locked;
    expected[index].tuser[2*P+1] = sideband.tag;
    if (sideband.clean) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        int source;
        int scale;
        source = frame_demap_swap ? 1 - pol : pol;
        scale  = model_auto ? int'(frame_demap_scale[source]) : model_scale;
        for (int lane = 0; lane < P; lane++) begin
          int dims[2];
          dims[0] = int'(cpr_demap_data[source][lane].re);
          dims[1] = int'(cpr_demap_data[source][lane].im);
          if (frame_demap_conj) dims[1] = -dims[1];
          for (int slot = 0; slot < LLR_PER_SYM; slot++) begin
            int llr;
            llr = reference_llr(dims[slot%2], model_16qam, slot, scale);
            expected[index].tdata[((pol*P+lane)*LLR_PER_SYM+slot)*LLR_W+:LLR_W] = LLR_W'(llr);
          end
        end
      end
    end
  endtask

  task automatic check_beat(int index);
    if (demap_out_tvalid !== expected[index].valid) begin
      $error("word %0d: tvalid %b, expected %b", index, demap_out_tvalid, expected[index].valid);
      errors++;
    end
    if (demap_out_tuser !== expected[index].tuser) begin
      $error("word %0d: tuser %h, expected %h", index, demap_out_tuser, expected[index].tuser);
      errors++;
    end
    if (demap_ctrl_commit_done !== expected[index].commit) begin
      $error("word %0d: commit_done %b", index, demap_ctrl_commit_done);
      errors++;
    end
    for (int slot = 0; slot < TDATA_W / LLR_W; slot++) begin
      logic signed [LLR_W-1:0] got;
      logic signed [LLR_W-1:0] want;
      got  = demap_out_tdata[slot*LLR_W+:LLR_W];
      want = expected[index].tdata[slot*LLR_W+:LLR_W];
      if (got !== want) begin
        if (errors < 20) begin
          $error("word %0d llr %0d: got %0d, expected %0d", index, slot, got, want);
        end
        errors++;
      end
      if (got == -32) begin
        $error("word %0d llr %0d: -32 must never appear", index, slot);
        errors++;
      end
      checked_llr++;
      nonzero_llr += (want != 0);
      saturated_llr += (want == 31 || want == -31);
    end
    erased_words += expected[index].valid && expected[index].tdata == '0;
    sf_flags += $countones(expected[index].tuser[P-1:0]);
    known_flags += $countones(expected[index].tuser[2*P-1:P]);
    commit_beats += expected[index].commit;
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "watchdog expired");
      end
    join_none
  end

  initial begin
    ctrl_all_cfg = '0;
    ctrl_all_cfg.llr_scale = 16'h0100;
    model_16qam = 1'b0;
    model_auto = 1'b0;
    model_scale = 32'h0000_0100;
    sweep_value = -SYM_RAIL;
    cpr_demap_sb = SB_IDLE;
    cpr_demap_data = '0;
    frame_demap_swap = 1'b0;
    frame_demap_conj = 1'b0;
    frame_demap_scale = '0;
    frame_demap_locked = 1'b0;
    errors = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // words start in the first cycle after each reset
    for (cycle = 0; cycle < WORDS + DEMAP_DEPTH; cycle++) begin
      @(negedge clk);
      if (cycle >= DEMAP_DEPTH) check_beat(cycle - DEMAP_DEPTH);
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        model_16qam = 1'b0;
        model_auto = 1'b0;
        model_scale = 32'h0000_0100;
        for (int index = RESET_AT - DEMAP_DEPTH + 1; index < RESET_AT; index++) begin
          expected[index] = '{valid: 1'b0, tdata: '0, tuser: '0, commit: 1'b0};
        end
      end
      if (cycle == RESET_AT + 3) rst_n = 1'b1;
      if (cycle < WORDS) drive_word(cycle);
      else cpr_demap_sb = SB_IDLE;
      if (!rst_n) expected[cycle] = '{valid: 1'b0, tdata: '0, tuser: '0, commit: 1'b0};
    end

    $display("checked %0d LLRs, %0d nonzero, %0d at the rails, %0d erased words", checked_llr,
             nonzero_llr, saturated_llr, erased_words);
    $display("%0d sf_start flags, %0d known flags, %0d commits", sf_flags, known_flags,
             commit_beats);
    if (nonzero_llr < checked_llr / 4 || saturated_llr == 0 || erased_words == 0
        || sf_flags == 0 || known_flags == 0 || commit_beats < 4) begin
      $fatal(1, "stimulus did not reach every case");
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
