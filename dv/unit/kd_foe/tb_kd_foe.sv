module tb_kd_foe;
  import kd_pkg::*;

  localparam int WORDS = 3600;
  localparam int WATCHDOG = WORDS + 1000;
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

  function automatic int saturate(longint value, ref logic sat);
    if (value > 2047) begin
      sat = 1'b1;
      return 2047;
    end
    if (value < -2048) begin
      sat = 1'b1;
      return -2048;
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
    index = ((phase + 8192) & 24'hffffff) >> 14;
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
    sideband.tag = $urandom_range(1);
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
        lane_phase = (model_phase + lane * model_inc) & 24'hffffff;
        if (segment == 0) begin
          re = $urandom_range(4095) - 2048;
          im = $urandom_range(4095) - 2048;
        end else if (segment == 3) begin
          re = $urandom_range(1) ? 2047 : -2048;
          im = $urandom_range(1) ? 2047 : -2048;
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
    model_phase = (model_phase + P * model_inc) & 24'hffffff;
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
      frame_foe_coarse_valid = $urandom_range(1);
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
    $display("TEST PASSED");
    $finish;
  end

endmodule
