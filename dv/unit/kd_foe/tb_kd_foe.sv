module tb_kd_foe;
  import kd_pkg::*;
  import kd_regs_pkg::*;

  localparam int WORDS = 3600;
  localparam int LOOP_WORDS = 150000;
  localparam int WALK_WORDS = 2 * 60000;
  localparam int WATCHDOG = WORDS + LOOP_WORDS + WALK_WORDS + 1000;
  localparam int RESET_AT = 2400;
  localparam real PI = 3.14159265358979323846;
  localparam real NCO_TURN = 16777216.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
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

  kd_foe dut (.*);

  // REFERENCE
  typedef struct {
    kd_sb_t                    sb;
    kd_sym_t [NPOL-1:0][P-1:0] data;
    logic                      sat;
    int                        phase;
    int                        inc;
    bit                        ramp;               // ideal derotated values below apply
    bit                        lost;               // in flight or driven during reset
    real                       ideal_re[NPOL][P];
    real                       ideal_im[NPOL][P];
  } word_t;

  word_t expected[WORDS];

  int cosine_table[256];
  int sine_table[256];

  localparam int SYM_RAIL = 2 ** (SYM_W - 1);

  function automatic int saturate(longint value, ref logic sat);
    if (value > longint'(SYM_RAIL) - 1) begin
      sat = 1'b1;
      return SYM_RAIL - 1;
    end
    if (value < -longint'(SYM_RAIL)) begin
      sat = 1'b1;
      return -SYM_RAIL;
    end
    return int'(value);
  endfunction

  // z * exp(-j * 2*pi * phase / 2**24) in the fixed-point steps of the unit
  task automatic derotate(input int re, input int im, input int phase, output int out_re,
                          output int out_im, ref logic sat);
    int index;
    int quadrant;
    int entry;
    longint rotated_re;
    longint rotated_im;
    longint quarter_re;
    longint quarter_im;
    index = ((phase + 8192) & 32'h00FF_FFFF) >> 14;
    quadrant = index >> 8;
    entry = index & 255;
    rotated_re = longint'(re) * cosine_table[entry] + longint'(im) * sine_table[entry];
    rotated_im = longint'(im) * cosine_table[entry] - longint'(re) * sine_table[entry];
    case (quadrant)
      0: begin
        quarter_re = rotated_re;
        quarter_im = rotated_im;
      end
      1: begin
        quarter_re = rotated_im;
        quarter_im = -rotated_re;
      end
      2: begin
        quarter_re = -rotated_re;
        quarter_im = -rotated_im;
      end
      default: begin
        quarter_re = -rotated_im;
        quarter_im = rotated_re;
      end
    endcase
    out_re = saturate((quarter_re + 1024) >>> 11, sat);
    out_im = saturate((quarter_im + 1024) >>> 11, sat);
  endtask

  // STIMULUS
  int  model_phase;
  int  model_inc;
  int  ramp_start;
  real ramp_omega;
  real ramp_offset;
  int  errors;
  int  exact_words;
  int  ramp_words;
  int  sat_words;
  int  invalid_words;
  real worst_ramp_error;

  function automatic int increment_for(real radians_per_symbol);
    return int'(radians_per_symbol / (2.0 * PI) * NCO_TURN);
  endfunction

  task automatic drive_word(int index);
    kd_sb_t sideband;
    int     segment;
    bit     commit;
    logic   sat;

    commit = 1'b0;
    sideband = SB_IDLE;
    sideband.valid = $urandom_range(9) != 0;
    sideband.clean = sideband.valid;
    sideband.tag = 1'($urandom_range(1));
    sideband.pos_valid = 1'b1;
    sideband.pos = SF_POS_W'(index * P);

    // segments: pass-through, slow ramp, fast negative ramp, saturation, and after reset
    segment = (index < 400) ? 0 : (index < 1400) ? 1 : (index < 2200) ? 2 : (index < RESET_AT) ? 3
            : (index < 3000) ? 0 : 1;
    if (index == 400 || index == 1400 || index == 2200 || index == 3000) begin
      commit = 1'b1;
      case (segment)
        1: ctrl_all_cfg.foe_inc = NCO_W'(increment_for(0.1));
        2: ctrl_all_cfg.foe_inc = NCO_W'(increment_for(-0.32));
        default: ctrl_all_cfg.foe_inc = NCO_W'(2 ** 21);  // 45 degrees per symbol
      endcase
      model_inc   = int'(signed'(ctrl_all_cfg.foe_inc));
      ramp_start  = index;
      ramp_omega  = 2.0 * PI * model_inc / NCO_TURN;
      ramp_offset = 2.0 * PI * $urandom_range(1000) / 1000.0;
    end else if ($urandom_range(3) == 0) begin
      ctrl_all_cfg.foe_inc = NCO_W'($urandom);
    end
    sideband.commit = commit;
    mimo_foe_sb = sideband;

    expected[index].lost  = 1'b0;
    expected[index].sb    = sideband;
    expected[index].phase = model_phase;
    expected[index].inc   = model_inc;
    expected[index].ramp  = segment == 1 || segment == 2;
    sat = 1'b0;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        int re;
        int im;
        int out_re;
        int out_im;
        int lane_phase;
        lane_phase = (model_phase + lane * model_inc) & 32'h00FF_FFFF;
        if (segment == 0) begin
          re = $urandom_range(2 * SYM_RAIL - 1) - SYM_RAIL;
          im = $urandom_range(2 * SYM_RAIL - 1) - SYM_RAIL;
        end else if (segment == 3) begin
          re = $urandom_range(1) != 0 ? SYM_RAIL - 1 : -SYM_RAIL;
          im = $urandom_range(1) != 0 ? SYM_RAIL - 1 : -SYM_RAIL;
        end else begin
          // 16QAM point turned by the carrier ramp since the marker word
          real point_re;
          real point_im;
          real angle;
          point_re = real'(int'($urandom_range(3)) * 2 - 3) * 256.0;
          point_im = real'(int'($urandom_range(3)) * 2 - 3) * 256.0;
          angle = ramp_offset + ramp_omega * real'((index - ramp_start) * P + lane);
          re = int'($floor(point_re * $cos(angle) - point_im * $sin(angle) + 0.5));
          im = int'($floor(point_re * $sin(angle) + point_im * $cos(angle) + 0.5));
          angle = ramp_offset - 2.0 * PI * real'(expected[ramp_start].phase) / NCO_TURN;
          expected[index].ideal_re[pol][lane] = point_re * $cos(angle) - point_im * $sin(angle);
          expected[index].ideal_im[pol][lane] = point_re * $sin(angle) + point_im * $cos(angle);
        end
        mimo_foe_data[pol][lane].re = SYM_W'(re);
        mimo_foe_data[pol][lane].im = SYM_W'(im);
        derotate(re, im, lane_phase, out_re, out_im, sat);
        expected[index].data[pol][lane].re = SYM_W'(out_re);
        expected[index].data[pol][lane].im = SYM_W'(out_im);
      end
    end
    expected[index].sat = sat && sideband.valid;
    model_phase = (model_phase + P * model_inc) & 32'h00FF_FFFF;
  endtask

  task automatic check_word(int index);
    if (expected[index].lost) begin
      if (foe_cpr_sb !== SB_IDLE || foe_ctrl_sat !== 1'b0) begin
        $error("word %0d: lost in reset but left the unit", index);
        errors++;
      end
      return;
    end
    if (foe_cpr_sb !== expected[index].sb) begin
      $error("word %0d: sideband %h, expected %h", index, foe_cpr_sb, expected[index].sb);
      errors++;
    end
    if (foe_ctrl_sat !== expected[index].sat) begin
      $error("word %0d: foe_ctrl_sat %b, expected %b", index, foe_ctrl_sat, expected[index].sat);
      errors++;
    end
    if (foe_adapt_phase !== NCO_W'(expected[index].phase)
        || foe_adapt_inc !== NCO_W'(expected[index].inc)
        || foe_ctrl_inc !== NCO_W'(expected[index].inc)) begin
      $error("word %0d: phase %h inc %h, expected %h %h", index, foe_adapt_phase, foe_adapt_inc,
             NCO_W'(expected[index].phase), NCO_W'(expected[index].inc));
      errors++;
    end
    if (!expected[index].sb.valid) begin
      invalid_words++;
      return;
    end
    sat_words += expected[index].sat;
    if (foe_cpr_data !== expected[index].data) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int lane = 0; lane < P; lane++) begin
          if (foe_cpr_data[pol][lane] !== expected[index].data[pol][lane] && errors < 20) begin
            $error("word %0d pol %0d lane %0d: got (%0d, %0d), expected (%0d, %0d)", index, pol,
                   lane, int'(foe_cpr_data[pol][lane].re), int'(foe_cpr_data[pol][lane].im),
                   int'(expected[index].data[pol][lane].re),
                   int'(expected[index].data[pol][lane].im));
          end
        end
      end
      errors++;
    end
    if (expected[index].phase == 0 && expected[index].inc == 0) begin
      if (foe_cpr_data !== expected[index].data) errors++;
      exact_words++;
    end
    if (expected[index].ramp) begin
      // the carrier ramp must be gone: the output sits on a fixed rotation of the grid
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int lane = 0; lane < P; lane++) begin
          real error_re;
          real error_im;
          real distance;
          error_re = real'(foe_cpr_data[pol][lane].re) - expected[index].ideal_re[pol][lane];
          error_im = real'(foe_cpr_data[pol][lane].im) - expected[index].ideal_im[pol][lane];
          distance = $sqrt(error_re * error_re + error_im * error_im);
          if (distance > worst_ramp_error) worst_ramp_error = distance;
        end
      end
      ramp_words++;
    end
  endtask

  // FREQUENCY LOOP
  // QPSK with noise and a carrier offset, tracking on. The increment must pull in to the offset
  // of the channel from zero, load a coarse value exactly and hold it through the blanking,
  // follow a slow sweep and return to FOE.INC on a reacquire.
  real loop_phase;
  real loop_omega;
  real loop_rate;
  real loop_sigma;
  bit  loop_16qam;
  int  loop_errors;

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int clip_symbol(real value);
    if (value > real'(SYM_RAIL - 1)) return SYM_RAIL - 1;
    if (value < -real'(SYM_RAIL)) return -SYM_RAIL;
    return int'($floor(value + 0.5));
  endfunction

  // One word of the channel; loop_omega in rad per symbol moves by loop_rate per symbol.
  task automatic loop_word(input bit commit);
    kd_sb_t sideband;
    sideband = SB_IDLE;
    sideband.valid = 1'b1;
    sideband.clean = 1'b1;
    sideband.commit = commit;
    for (int lane = 0; lane < P; lane++) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        real level_re;
        real level_im;
        if (loop_16qam) begin
          level_re = real'(int'($urandom_range(3)) * 2 - 3) * 256.0;
          level_im = real'(int'($urandom_range(3)) * 2 - 3) * 256.0;
        end else begin
          level_re = $urandom_range(1) != 0 ? 512.0 : -512.0;
          level_im = $urandom_range(1) != 0 ? 512.0 : -512.0;
        end
        mimo_foe_data[pol][lane].re = SYM_W'(clip_symbol(
            level_re * $cos(loop_phase) - level_im * $sin(loop_phase) + loop_sigma * gauss()));
        mimo_foe_data[pol][lane].im = SYM_W'(clip_symbol(
            level_re * $sin(loop_phase) + level_im * $cos(loop_phase) + loop_sigma * gauss()));
      end
      loop_phase += loop_omega;
      loop_omega += loop_rate;
    end
    if (loop_phase > 1.0e4) loop_phase -= 2.0 * PI * $floor(loop_phase / (2.0 * PI));
    mimo_foe_sb = sideband;
  endtask

  function automatic real inc_error();
    return real'(foe_ctrl_inc) * 2.0 * PI / NCO_TURN - loop_omega;
  endfunction

  // bias is a lag the loop is expected to leave on the increment
  task automatic loop_run(input int words, input string what, input real bias, input real limit);
    real worst;
    worst = 0.0;
    for (int word = 0; word < words; word++) begin
      @(negedge clk);
      loop_word(1'b0);
      if (word > words - 2000) begin
        real error;
        error = inc_error() - bias;
        if (error < 0.0) error = -error;
        if (error > worst) worst = error;
      end
    end
    $display(
        "%s: increment %0d, channel %0.5f rad/symbol, worst error over the last 2000 words %0.6f rad/symbol beside a lag of %0.6f",
        what, foe_ctrl_inc, loop_omega, worst, bias);
    if (worst > limit) begin
      $error("%s: increment off by %0.6f rad/symbol, limit %0.6f", what, worst, limit);
      loop_errors++;
    end
  endtask

  // Reset, then tracking on with the given gains from the first word, which carries the commit.
  task automatic loop_restart(input logic [3:0] kp_shift, input logic [3:0] ki_shift);
    @(negedge clk);
    rst_n = 1'b0;
    frame_foe_coarse_valid = 1'b0;
    ctrl_all_seq = '0;
    ctrl_all_seq.foe_track = 1'b1;
    ctrl_all_cfg = '0;
    ctrl_all_cfg.foe_track_enable = 1'b1;
    ctrl_all_cfg.foe_kp_shift = kp_shift;
    ctrl_all_cfg.foe_ki_shift = ki_shift;
    mimo_foe_sb = SB_IDLE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    loop_word(1'b1);
  endtask

  task automatic run_loop();
    int coarse;
    int words_held;
    loop_errors = 0;
    loop_phase = 0.3;
    loop_omega = 0.3;  // 2.3 GHz at the full rate
    loop_rate = 0.0;
    loop_sigma = 512.0 / $sqrt(2.0 * 10.0 ** (14.0 / 10.0));  // 14 dB Es/N0
    loop_16qam = 1'b0;
    loop_restart(4'd14, 4'd12);

    // pull-in from zero, no coarse estimate
    // The floor steps of the estimator leave the loop about 4,500 steps (1.7e-3 rad/symbol) low
    // at every offset, and at 14 dB the noise of one estimate adds about 3e-4 rad/symbol rms on
    // the increment at KI_SHIFT 12, so the limit is 4e-3.
    loop_run(40000, "pull-in from 0 to 0.3 rad/symbol", 0.0, 4.0e-3);

    // coarse load 20000 steps off, exact for the words of the blanking
    coarse = int'(loop_omega / (2.0 * PI) * NCO_TURN) - 20000;
    @(negedge clk);
    loop_word(1'b0);
    frame_foe_coarse_inc = NCO_W'(coarse);
    frame_foe_coarse_valid = 1'b1;
    @(negedge clk);
    loop_word(1'b0);
    frame_foe_coarse_valid = 1'b0;
    frame_foe_coarse_inc = NCO_W'($urandom);
    words_held = 0;
    for (int word = 1; word < 40; word++) begin
      @(negedge clk);
      loop_word(1'b0);
      // the word in stage 1 two clocks after the pulse leaves six clocks later
      if (word >= 6 && word < 6 + 25) begin
        if (int'(foe_ctrl_inc) != coarse) begin
          $error("word %0d after the coarse pulse: increment %0d, expected the coarse %0d", word,
                 foe_ctrl_inc, coarse);
          loop_errors++;
        end else begin
          words_held++;
        end
      end
    end
    if (words_held != 25) loop_errors++;
    loop_run(40000, "pull-in from a coarse load 20000 steps low", 0.0, 4.0e-3);

    // Slow sweep from 0.3 down to -0.3 rad/symbol over 60000 words. The sweep integrator
    // removes the standing lag, and its transient has decayed long before the last 2000 words.
    loop_rate = -0.6 / (60000.0 * real'(P));
    loop_run(60000, "sweep down to -0.3 rad/symbol", 0.0, 4.0e-3);
    loop_rate = 0.0;

    // reacquire returns the loop to FOE.INC, which is 0 here
    @(negedge clk);
    loop_word(1'b0);
    ctrl_all_seq.reacquire = 1'b1;
    @(negedge clk);
    loop_word(1'b0);
    ctrl_all_seq.reacquire = 1'b0;
    for (int word = 1; word < 30; word++) begin
      @(negedge clk);
      loop_word(1'b0);
      if (word >= 6 && word < 6 + 25 && foe_ctrl_inc != '0) begin
        $error("word %0d after the reacquire: increment %0d, expected FOE.INC 0", word,
               foe_ctrl_inc);
        loop_errors++;
      end
    end
    run_walk();
    if (loop_errors != 0) $fatal(1, "frequency loop: %0d errors", loop_errors);
  endtask

  // WANDER IN 16QAM
  // 16QAM at the Es/N0 of the accuracy target with no offset, the loop at the reset gains and
  // started on the channel, over two runs of 60,000 words, several accuracy runs at P = 128.
  // A walk of 1e-2 rad per symbol turns the 33-symbol window of kd_cpr by 0.33 rad, which cost
  // the accuracy test its margin, so that is the limit. +walk_ki=N tries another KI_SHIFT.
  localparam real WALK_ESN0_DB = 14.12;
  localparam real WALK_LIMIT = 1.0e-2;

  task automatic run_walk();
    int  ki_shift;
    real sum_square;
    real worst;
    real error;
    if (!$value$plusargs("walk_ki=%d", ki_shift)) ki_shift = int'(FOE_KI_SHIFT_RESET);
    loop_phase = 0.0;
    loop_omega = 0.0;
    loop_rate = 0.0;
    loop_16qam = 1'b1;
    loop_sigma = $sqrt(655360.0 / (2.0 * 10.0 ** (WALK_ESN0_DB / 10.0)));
    sum_square = 0.0;
    worst = 0.0;
    for (int run = 0; run < 2; run++) begin
      loop_restart(FOE_KP_SHIFT_RESET, 4'(ki_shift));
      for (int word = 0; word < WALK_WORDS / 2; word++) begin
        @(negedge clk);
        loop_word(1'b0);
        error = inc_error();
        sum_square += error * error;
        if (error < 0.0) error = -error;
        if (error > worst) worst = error;
      end
    end
    $display("RESULT kd_foe walk ki_shift=%0d rms=%0.6f peak=%0.6f rad/symbol over %0d words",
             ki_shift, $sqrt(sum_square / real'(WALK_WORDS)), worst, WALK_WORDS);
    if (worst > WALK_LIMIT) begin
      $error("16QAM at %0.2f dB: the increment wandered %0.6f rad/symbol, limit %0.6f",
             WALK_ESN0_DB, worst, WALK_LIMIT);
      loop_errors++;
    end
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
    for (int entry = 0; entry < 256; entry++) begin
      cosine_table[entry] = int'($floor(2048.0 * $cos(PI * entry / 512.0) + 0.5));
      sine_table[entry]   = int'($floor(2048.0 * $sin(PI * entry / 512.0) + 0.5));
    end
    ctrl_all_cfg = '0;
    ctrl_all_seq = '0;
    frame_foe_coarse_inc = '0;
    frame_foe_coarse_valid = 1'b0;
    mimo_foe_sb = SB_IDLE;
    mimo_foe_data = '0;
    model_phase = 0;
    model_inc = 0;
    errors = 0;
    worst_ramp_error = 0.0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < WORDS + FOE_DEPTH; cycle++) begin
      @(negedge clk);
      if (cycle >= FOE_DEPTH) check_word(cycle - FOE_DEPTH);
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        model_phase = 0;
        model_inc = 0;
        for (int index = RESET_AT - FOE_DEPTH + 1; index < RESET_AT; index++) begin
          expected[index].lost = 1'b1;
        end
      end
      if (cycle == RESET_AT + 3) rst_n = 1'b1;
      frame_foe_coarse_inc   = NCO_W'($urandom);
      frame_foe_coarse_valid = 1'($urandom_range(1));
      if (cycle < WORDS) begin
        drive_word(cycle);
        if (!rst_n) begin
          expected[cycle].lost = 1'b1;
          model_phase = 0;
        end
      end else begin
        mimo_foe_sb = SB_IDLE;
      end
    end

    $display(
        "%0d exact pass-through words, %0d ramp words (worst error %.2f LSB), %0d saturated words, %0d invalid words",
        exact_words, ramp_words, worst_ramp_error, sat_words, invalid_words);
    if (exact_words < 300 || ramp_words < 1000 || sat_words < 50 || invalid_words < 100) begin
      $fatal(1, "stimulus did not reach every case");
    end
    // Worst case on a 1086 LSB corner point: phase rounding pi/1024 (3.33), input and output
    // rounding (0.71 each) and table rounding (0.37).
    if (worst_ramp_error > 5.2)
      $fatal(1, "ramp not removed, worst error %.2f LSB", worst_ramp_error);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    run_loop();
    $display("TEST PASSED");
    $finish;
  end

endmodule
