// Unit testbench of kd_mimo with the kd_adapt tap store in front of it.
module tb_kd_mimo;
  import kd_pkg::*;

  localparam int RING = 16;  // words of stimulus kept for the reference
  localparam int TAP_COUNT = NPOL * NPOL * NTAP;
  localparam int CENTRE = NTAP / 2;
  localparam longint SYM_LIMIT = longint'(SYM_CLAMP);
  localparam longint AXIS_LIMIT = longint'(SYM_AXIS_LIMIT);
  localparam longint DIAGONAL_LIMIT = longint'(SYM_DIAGONAL_LIMIT);
  localparam real GAIN_DIVISOR = 128.0;  // sum / 2^7, rounded half up
  localparam int ALIGN_BASE = 2;  // lane j of align d carries filter output j - 2 - d
  localparam int MAX_CYCLES = 20000;

  // AMPLITUDE MODES
  localparam int AMP_SMALL = 0;  // uniform +/-255, never saturates with a unity spike
  localparam int AMP_NOISE = 1;  // sum of four uniforms, RMS about 74
  localparam int AMP_FULL = 2;  // uniform over the whole 10-bit range
  localparam int AMP_CORNER = 3;  // only -512 and +511
  localparam int AMP_EDGE = 4;  // every sample 448 + 448j
  localparam int AMP_LEVEL = 5;  // every sample 128 + 0j, so a tap sum lands on the output
  // A single tap of 823 on samples of 448 gives a product sum of 368,704, which is exactly the
  // clamp threshold (2,881 x 128 - 64).
  localparam int EDGE_SAMPLE = 448;
  localparam int EDGE_TAP = 823;
  localparam int LEVEL_SAMPLE = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DESIGN SIGNALS
  kd_smp_t     [    NPOL-1:0][    T2-1:0]           timing_mimo_data;
  kd_sb_t                                           timing_mimo_sb;
  kd_cfg_t                                          ctrl_all_cfg;
  kd_seq_t                                          ctrl_all_seq;
  kd_tap_t     [    NPOL-1:0][  NPOL-1:0][NTAP-1:0] adapt_mimo_taps;
  logic                                             adapt_mimo_taps_load;
  logic        [SF_POS_W-1:0]                       frame_mimo_pos;
  logic                                             frame_mimo_pos_valid;
  logic        [    NPOL-1:0][       2:0]           frame_mimo_align;
  kd_sym_t     [    NPOL-1:0][     P-1:0]           mimo_foe_data;
  kd_sb_t                                           mimo_foe_sb;
  logic                                             mimo_ctrl_sat;

  kd_sym_t     [    NPOL-1:0][     P-1:0]           mimo_adapt_data;
  kd_sb_t                                           mimo_adapt_sb;
  logic        [   NCO_W-1:0]                       foe_adapt_phase;
  logic signed [   NCO_W-1:0]                       foe_adapt_inc;
  kd_phase_t   [    NPOL-1:0][NBLOCK-1:0]           cpr_adapt_phase;
  logic        [  NBLOCK-1:0]                       cpr_adapt_phase_valid;
  logic                                             frame_adapt_same_pol;
  logic                                             ctrl_adapt_tap_write;
  logic        [         5:0]                       ctrl_adapt_tap_addr;
  kd_tap_t                                          ctrl_adapt_tap_wdata;
  logic                                             ctrl_adapt_tap_load;
  kd_tap_t                                          adapt_ctrl_tap_rdata;
  logic signed [   COG_W-1:0]                       adapt_timing_cog;
  logic                                             adapt_ctrl_reinit;
  logic                                             adapt_ctrl_sat;

  kd_adapt u_adapt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timing_adapt_data    (timing_mimo_data),
      .timing_adapt_sb      (timing_mimo_sb),
      .mimo_adapt_data      (mimo_adapt_data),
      .mimo_adapt_sb        (mimo_adapt_sb),
      .foe_adapt_phase      (foe_adapt_phase),
      .foe_adapt_inc        (foe_adapt_inc),
      .cpr_adapt_phase      (cpr_adapt_phase),
      .cpr_adapt_phase_valid(cpr_adapt_phase_valid),
      .frame_adapt_same_pol (frame_adapt_same_pol),
      .frame_adapt_align    ('0),
      .frame_adapt_ref_map  ('0),
      .ctrl_all_cfg         (ctrl_all_cfg),
      .ctrl_all_seq         (ctrl_all_seq),
      .ctrl_adapt_tap_write (ctrl_adapt_tap_write),
      .ctrl_adapt_tap_addr  (ctrl_adapt_tap_addr),
      .ctrl_adapt_tap_wdata (ctrl_adapt_tap_wdata),
      .ctrl_adapt_tap_load  (ctrl_adapt_tap_load),
      .adapt_ctrl_tap_rdata (adapt_ctrl_tap_rdata),
      .adapt_mimo_taps      (adapt_mimo_taps),
      .adapt_mimo_taps_load (adapt_mimo_taps_load),
      .adapt_timing_cog     (adapt_timing_cog),
      .adapt_ctrl_reinit    (adapt_ctrl_reinit),
      .adapt_ctrl_sat       (adapt_ctrl_sat)
  );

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

  // WATCHDOG
  int unsigned clock_count = 0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > MAX_CYCLES) begin
      $fatal(1, "watchdog: test ran past %0d clocks", MAX_CYCLES);
    end
  end

  // STIMULUS KNOBS
  int amplitude = AMP_SMALL;
  int invalid_percent = 0;
  int align_change_percent = 0;
  int align_hold[NPOL] = '{0, 0};
  bit align_allow_clamp = 1'b0;

  // Tap port operation of the next cycle, cleared after use.
  bit op_write = 1'b0;
  int op_addr = 0;
  kd_tap_t op_wdata = '0;
  bit op_load = 1'b0;
  bit op_read = 1'b0;
  kd_tap_t op_read_expect = '0;
  bit read_pending = 1'b0;
  kd_tap_t read_expect = '0;
  int read_addr = 0;

  // REFERENCE STATE
  int cycle = 0;  // cycles since reset release
  int in_re[RING][NPOL][T2];
  int in_im[RING][NPOL][T2];
  kd_sb_t in_sb[RING];
  int align_record[RING][NPOL];  // clamped
  logic [SF_POS_W-1:0] pos_record[RING];
  logic pos_valid_record[RING];
  int filter_re[RING][NPOL][P];
  int filter_im[RING][NPOL][P];
  bit filter_sat[RING];

  kd_tap_t shadow_model[TAP_COUNT];
  kd_tap_t active_model[TAP_COUNT];
  kd_tap_t expected_rdata;

  // RESULTS
  int errors = 0;
  int compared_symbols = 0;
  int compared_words = 0;
  int passthrough_symbols = 0;
  int saturated_words = 0;
  int clean_words = 0;
  int unclean_valid_words = 0;
  int tap_loads = 0;
  int tap_reads = 0;
  int align_seen[NPOL][-2:2];

  function automatic int ring(int word);
    return ((word % RING) + RING) % RING;
  endfunction

  function automatic int clamp_align(int value);
    if (value > 2) return 2;
    if (value < -2) return -2;
    return value;
  endfunction

  function automatic kd_tap_t spike_tap(int index);
    kd_tap_t tap;
    tap = '0;
    if (index == CENTRE || index == 3 * NTAP + CENTRE) tap.re = 12'sd1024;
    return tap;
  endfunction

  function automatic logic [255:0] random_bits();
    logic [255:0] bits;
    for (int word = 0; word < 8; word++) bits[32*word+:32] = $urandom;
    return bits;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int random_sample(int mode);
    int value;
    case (mode)
      AMP_SMALL: value = random_range(-255, 255);
      AMP_NOISE: begin
        value = random_range(-64, 64) + random_range(-64, 64) + random_range(-64, 64) +
            random_range(-64, 64);
      end
      AMP_FULL:  value = random_range(-512, 511);
      AMP_EDGE:  value = EDGE_SAMPLE;
      AMP_LEVEL: value = LEVEL_SAMPLE;
      default:   value = ($urandom_range(0, 1) == 1) ? 511 : -512;
    endcase
    return value;
  endfunction

  function automatic kd_tap_t random_tap(int mode);
    kd_tap_t tap;
    case (mode)
      AMP_NOISE: begin
        tap.re = 12'(random_range(-256, 256));
        tap.im = 12'(random_range(-256, 256));
      end
      AMP_FULL: begin
        tap.re = 12'(random_range(-2048, 2047));
        tap.im = 12'(random_range(-2048, 2047));
      end
      default: begin
        tap.re = ($urandom_range(0, 1) == 1) ? 12'h7FF : 12'h800;
        tap.im = ($urandom_range(0, 1) == 1) ? 12'h7FF : 12'h800;
      end
    endcase
    return tap;
  endfunction

  function automatic void reset_models();
    for (int index = 0; index < TAP_COUNT; index++) begin
      shadow_model[index] = spike_tap(index);
      active_model[index] = spike_tap(index);
    end
    expected_rdata = '0;
  endfunction

  // Sample i of word w's extended stream; negative i reaches into word w-1.
  function automatic void get_sample(int word, int pol, int index, output int re, output int im);
    if (index < 0) begin
      re = in_re[ring(word-1)][pol][index+T2];
      im = in_im[ring(word-1)][pol][index+T2];
    end else begin
      re = in_re[ring(word)][pol][index];
      im = in_im[ring(word)][pol][index];
    end
  endfunction

  // FILTER REFERENCE
  function automatic bit symbol_inside(longint re, longint im);
    longint mag_re;
    longint mag_im;
    mag_re = re < 0 ? -re : re;
    mag_im = im < 0 ? -im : im;
    if (mag_re <= SYM_LIMIT && mag_im <= SYM_LIMIT) return 1'b1;
    return mag_re <= AXIS_LIMIT && mag_im <= AXIS_LIMIT && mag_re + mag_im <= DIAGONAL_LIMIT;
  endfunction

  // y_r[m] = Q(sum_c sum_t w[r][c][t] x_c[2m + 1 - t]), Q = floor((s + 64) / 128), using the set
  // in use for the word. A symbol outside both the square of SYM_CLAMP and the octagon has each
  // component clamped to SYM_CLAMP.
  function automatic void compute_filter_word(int word);
    bit any_sat;
    any_sat = 1'b0;
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        longint sum_re;
        longint sum_im;
        real    scaled_re;
        real    scaled_im;
        longint rounded_re;
        longint rounded_im;
        sum_re = 0;
        sum_im = 0;
        for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            int     x_re;
            int     x_im;
            longint w_re;
            longint w_im;
            get_sample(word, in_pol, 2 * lane + 1 - tap, x_re, x_im);
            w_re = longint'(active_model[(out_pol*NPOL+in_pol)*NTAP+tap].re);
            w_im = longint'(active_model[(out_pol*NPOL+in_pol)*NTAP+tap].im);
            sum_re += w_re * x_re - w_im * x_im;
            sum_im += w_re * x_im + w_im * x_re;
          end
        end
        scaled_re  = $floor((real'(sum_re) + 64.0) / GAIN_DIVISOR);
        scaled_im  = $floor((real'(sum_im) + 64.0) / GAIN_DIVISOR);
        rounded_re = longint'(scaled_re);
        rounded_im = longint'(scaled_im);
        if (!symbol_inside(rounded_re, rounded_im)) begin
          any_sat = 1'b1;
          if (rounded_re > SYM_LIMIT) rounded_re = SYM_LIMIT;
          if (rounded_re < -SYM_LIMIT) rounded_re = -SYM_LIMIT;
          if (rounded_im > SYM_LIMIT) rounded_im = SYM_LIMIT;
          if (rounded_im < -SYM_LIMIT) rounded_im = -SYM_LIMIT;
        end
        filter_re[ring(word)][out_pol][lane] = int'(rounded_re);
        filter_im[ring(word)][out_pol][lane] = int'(rounded_im);
      end
    end
    filter_sat[ring(word)] = any_sat;
  endfunction

  function automatic bit word_clean(int word);
    if (word < 0) return 1'b0;
    return in_sb[ring(word)].clean;
  endfunction

  function automatic void report(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // OUTPUT CHECK
  // The word leaving in cycle n entered in cycle n - 9, with the align setting of n - 4 and
  // the frame position of n - 1.
  task automatic check_outputs();
    int word;
    int align_cycle;
    bit filter_clean;
    bit previous_clean;
    bit all_low;
    bit expect_clean;
    bit expect_sat;
    word = cycle - MIMO_DEPTH;
    align_cycle = cycle - 4;

    if (cycle >= 1) begin
      if (mimo_foe_sb.pos !== pos_record[ring(
              cycle-1
          )] || mimo_foe_sb.pos_valid !== pos_valid_record[ring(
              cycle-1
          )]) begin
        report("pos stamp differs from the previous cycle's frame position");
      end
      if (adapt_ctrl_tap_rdata !== expected_rdata) begin
        report($sformatf("tap read data %h, expected %h", adapt_ctrl_tap_rdata, expected_rdata));
      end
      tap_reads++;
      // ADAPT_ENABLE stays 0, so no word updates: the steer holds its reset value, no reinit
      // request is taken and no accumulator clamps.
      if (adapt_timing_cog !== '0 || adapt_ctrl_reinit !== 1'b0 || adapt_ctrl_sat !== 1'b0) begin
        report($sformatf("adaptation outputs moved without updates: cog %0d reinit %b sat %b",
                         adapt_timing_cog, adapt_ctrl_reinit, adapt_ctrl_sat));
      end
      if (read_pending && adapt_ctrl_tap_rdata !== read_expect) begin
        report($sformatf(
               "read back addr %0d: %h, expected %h", read_addr, adapt_ctrl_tap_rdata, read_expect
               ));
      end
    end

    if (word < 0) begin
      if (mimo_foe_sb.valid || mimo_foe_sb.clean || mimo_foe_sb.tag || mimo_foe_sb.commit
          || mimo_ctrl_sat) begin
        report("sideband or saturation active before the first word arrived");
      end
      return;
    end

    filter_clean = word_clean(word) && word_clean(word - 1);
    previous_clean = word_clean(word - 1) && word_clean(word - 2);
    all_low = (align_record[ring(align_cycle)][0] == -2) &&
        (align_record[ring(align_cycle)][1] == -2);
    expect_clean = filter_clean && (all_low || previous_clean);
    expect_sat = filter_clean && filter_sat[ring(word)];

    if (mimo_foe_sb.valid !== in_sb[ring(
            word
        )].valid || mimo_foe_sb.tag !== in_sb[ring(
            word
        )].tag || mimo_foe_sb.commit !== in_sb[ring(
            word
        )].commit) begin
      report("valid, tag or commit not delayed by exactly MIMO_DEPTH");
    end
    if (mimo_foe_sb.clean !== expect_clean) begin
      report($sformatf("clean %0b, expected %0b", mimo_foe_sb.clean, expect_clean));
    end
    if (word >= 1 && mimo_ctrl_sat !== expect_sat) begin
      report($sformatf("saturation event %0b, expected %0b", mimo_ctrl_sat, expect_sat));
    end
    if (expect_sat) saturated_words++;
    if (expect_clean) clean_words++;
    if (!expect_clean && mimo_foe_sb.valid) unclean_valid_words++;

    for (int pol = 0; pol < NPOL; pol++) begin
      int align;
      align = align_record[ring(align_cycle)][pol];
      for (int lane = 0; lane < P; lane++) begin
        int index;
        int source_word;
        int expect_re;
        int expect_im;
        index = lane - ALIGN_BASE - align;
        source_word = (index >= 0) ? word : word - 1;
        if (index < 0) index += P;
        // A filter word needs its own input word and the previous one after reset.
        if (source_word >= 1) begin
          expect_re = filter_re[ring(source_word)][pol][index];
          expect_im = filter_im[ring(source_word)][pol][index];
          if (int'(mimo_foe_data[pol][lane].re) != expect_re
              || int'(mimo_foe_data[pol][lane].im) != expect_im) begin
            report($sformatf(
                   "pol %0d lane %0d align %0d: got (%0d, %0d), expected (%0d, %0d)",
                   pol,
                   lane,
                   align,
                   mimo_foe_data[pol][lane].re,
                   mimo_foe_data[pol][lane].im,
                   expect_re,
                   expect_im
                   ));
          end
          compared_symbols++;
          if (lane == 0) align_seen[pol][align]++;
        end
      end
    end
    compared_words++;
  endtask

  // Centre-spike pass-through: lane j of word w at align d is 8 times T/2 sample
  // 2j - 10 - 2d of the word.
  task automatic check_passthrough();
    int word;
    word = cycle - MIMO_DEPTH;
    if (word < 2) return;
    for (int pol = 0; pol < NPOL; pol++) begin
      int align;
      align = align_record[ring(cycle-4)][pol];
      for (int lane = 0; lane < P; lane++) begin
        int x_re;
        int x_im;
        get_sample(word, pol, 2 * lane - 10 - 2 * align, x_re, x_im);
        if (int'(mimo_foe_data[pol][lane].re) != 8 * x_re
            || int'(mimo_foe_data[pol][lane].im) != 8 * x_im) begin
          report($sformatf(
                 "pass-through pol %0d lane %0d: got (%0d, %0d), expected (%0d, %0d)",
                 pol,
                 lane,
                 mimo_foe_data[pol][lane].re,
                 mimo_foe_data[pol][lane].im,
                 8 * x_re,
                 8 * x_im
                 ));
        end
        passthrough_symbols++;
      end
    end
  endtask

  // INPUT DRIVE
  task automatic drive_inputs();
    kd_sb_t sb;

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int index = 0; index < T2; index++) begin
        int re;
        int im;
        re = random_sample(amplitude);
        im = amplitude == AMP_LEVEL ? 0 : random_sample(amplitude);
        if (re > 511) re = 511;
        if (re < -512) re = -512;
        if (im > 511) im = 511;
        if (im < -512) im = -512;
        timing_mimo_data[pol][index].re = 10'(re);
        timing_mimo_data[pol][index].im = 10'(im);
        in_re[ring(cycle)][pol][index]  = re;
        in_im[ring(cycle)][pol][index]  = im;
      end
    end

    sb = '0;
    sb.valid = ($urandom_range(0, 99) >= invalid_percent);
    sb.clean = sb.valid && ($urandom_range(0, 99) >= invalid_percent / 2);
    sb.tag = ($urandom_range(0, 7) == 0);
    sb.commit = ($urandom_range(0, 31) == 0);
    timing_mimo_sb = sb;
    in_sb[ring(cycle)] = sb;

    frame_mimo_pos = SF_POS_W'($urandom);
    frame_mimo_pos_valid = $urandom_range(0, 1) == 1;
    pos_record[ring(cycle)] = frame_mimo_pos;
    pos_valid_record[ring(cycle)] = frame_mimo_pos_valid;

    for (int pol = 0; pol < NPOL; pol++) begin
      if ($urandom_range(0, 99) < align_change_percent) begin
        align_hold[pol] = align_allow_clamp ? random_range(-4, 3) : random_range(-2, 2);
      end
      frame_mimo_align[pol] = 3'(align_hold[pol]);
      align_record[ring(cycle)][pol] = clamp_align(align_hold[pol]);
    end

    ctrl_all_cfg = random_bits() [$bits(kd_cfg_t)-1:0];
    ctrl_all_seq = random_bits() [$bits(kd_seq_t)-1:0];
    // The taps must stay static here, so adaptation, reacquire and the start move stay off.
    ctrl_all_cfg.adapt_enable = 1'b0;
    ctrl_all_seq.reacquire = 1'b0;
    ctrl_all_seq.start_load = 1'b0;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        mimo_adapt_data[pol][lane] = random_bits() [$bits(kd_sym_t)-1:0];
      end
      for (int block = 0; block < NBLOCK; block++) begin
        cpr_adapt_phase[pol][block] = random_bits() [PHASE_W-1:0];
      end
    end
    mimo_adapt_sb = random_bits() [$bits(kd_sb_t)-1:0];
    foe_adapt_phase = random_bits() [NCO_W-1:0];
    foe_adapt_inc = random_bits() [NCO_W-1:0];
    cpr_adapt_phase_valid = random_bits() [NBLOCK-1:0];
    frame_adapt_same_pol = $urandom_range(0, 1) == 1;

    ctrl_adapt_tap_write = op_write;
    ctrl_adapt_tap_addr = (op_write || op_read) ? 6'(op_addr) : 6'($urandom_range(0, 63));
    ctrl_adapt_tap_wdata = op_write ? op_wdata : random_bits() [$bits(kd_tap_t)-1:0];
    ctrl_adapt_tap_load = op_load;
  endtask

  // Filter words use the set that kd_adapt holds during the word's input cycle. The tap
  // port operations of this cycle take effect at the following edge.
  task automatic update_models();
    int addr;
    if (cycle >= 1) compute_filter_word(cycle);
    addr = int'(ctrl_adapt_tap_addr);
    expected_rdata = (addr < TAP_COUNT) ? active_model[addr] : '0;
    if (ctrl_adapt_tap_load) begin
      active_model = shadow_model;
      tap_loads++;
    end
    if (ctrl_adapt_tap_write && addr < TAP_COUNT) begin
      shadow_model[addr] = ctrl_adapt_tap_wdata;
    end
    read_pending = op_read;
    read_expect = op_read_expect;
    read_addr = addr;
    op_write = 1'b0;
    op_load = 1'b0;
    op_read = 1'b0;
  endtask

  task automatic check_at_rest();
    if (mimo_foe_sb !== SB_IDLE || mimo_ctrl_sat !== 1'b0 || adapt_mimo_taps_load !== 1'b0
        || adapt_ctrl_tap_rdata !== '0 || adapt_timing_cog !== '0 || adapt_ctrl_reinit !== 1'b0
        || adapt_ctrl_sat !== 1'b0) begin
      report("outputs not at rest during reset");
    end
    for (int index = 0; index < TAP_COUNT; index++) begin
      if (adapt_mimo_taps[index/(NPOL*NTAP)][(index/NTAP)%NPOL][index%NTAP] !== spike_tap(
              index
          )) begin
        report($sformatf("tap %0d is not the centre spike in reset", index));
      end
    end
  endtask

  // CLOCK PROCESS
  // Every check and drive happens at the falling edge, in this one place. The sequence below
  // only sets knobs and operations after a rising edge.
  int reset_hold = 0;
  bit passthrough = 1'b0;

  always @(negedge clk) begin
    if (reset_hold > 0) begin
      if (!rst_n) check_at_rest();
      rst_n = 1'b0;
      reset_hold--;
    end else if (!rst_n) begin
      // Release with the first word and any tap operation already driven.
      check_at_rest();
      reset_models();
      read_pending = 1'b0;
      cycle = 0;
      rst_n = 1'b1;
      drive_inputs();
      update_models();
      cycle++;
    end else begin
      check_outputs();
      if (passthrough) check_passthrough();
      drive_inputs();
      update_models();
      cycle++;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic write_tap(int addr, kd_tap_t value);
    op_write = 1'b1;
    op_addr  = addr;
    op_wdata = value;
    @(posedge clk);
  endtask

  task automatic load_taps();
    op_load = 1'b1;
    @(posedge clk);
  endtask

  // With every sample at 128 + 0j, the centre taps of row r from both inputs add up to the
  // symbol of output r, so each row gets one chosen symbol.
  task automatic level_pair(longint re0, longint im0, longint re1, longint im1);
    longint targets[NPOL][2];
    targets = '{'{re0, im0}, '{re1, im1}};
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, '0);
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        kd_tap_t tap;
        tap.re = TAP_W'(in_pol == 0 ? targets[out_pol][0] / 2
                                    : targets[out_pol][0] - targets[out_pol][0] / 2);
        tap.im = TAP_W'(in_pol == 0 ? targets[out_pol][1] / 2
                                    : targets[out_pol][1] - targets[out_pol][1] / 2);
        write_tap((out_pol * NPOL + in_pol) * NTAP + CENTRE, tap);
      end
    end
    load_taps();
    run(20);
  endtask

  // Reads return the set in use, so after writes without a load they still show it.
  task automatic read_back_all(kd_tap_t expected[TAP_COUNT]);
    for (int addr = 0; addr < TAP_COUNT; addr++) begin
      op_read = 1'b1;
      op_addr = addr;
      op_read_expect = expected[addr];
      @(posedge clk);
    end
    run(1);
  endtask

  task automatic apply_reset(int cycles);
    reset_hold = cycles;
    wait (!rst_n);
    wait (rst_n);
    @(posedge clk);
  endtask

  // TEST SEQUENCE
  initial begin
    kd_tap_t new_set  [TAP_COUNT];
    kd_tap_t spike_set[TAP_COUNT];
    automatic int seed = 1;

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int align = -2; align <= 2; align++) align_seen[pol][align] = 0;
    end
    for (int index = 0; index < TAP_COUNT; index++) spike_set[index] = spike_tap(index);
    reset_models();

    timing_mimo_data = '0;
    timing_mimo_sb = '0;
    frame_mimo_pos = '0;
    frame_mimo_pos_valid = 1'b0;
    frame_mimo_align = '0;
    ctrl_adapt_tap_write = 1'b0;
    ctrl_adapt_tap_addr = '0;
    ctrl_adapt_tap_wdata = '0;
    ctrl_adapt_tap_load = 1'b0;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("kd_mimo unit test, P = %0d, seed %0d", P, seed);
    apply_reset(3);

    // Centre spike from reset, with invalid words
    $display("centre-spike pass-through");
    amplitude = AMP_SMALL;
    invalid_percent = 10;
    passthrough = 1'b1;
    run(150);
    passthrough = 1'b0;

    // Tap store: shadow writes are invisible to reads until the load
    $display("tap store write, read back and load");
    amplitude = AMP_NOISE;
    align_change_percent = 10;
    for (int addr = 0; addr < TAP_COUNT; addr++) begin
      new_set[addr] = random_tap(AMP_NOISE);
      write_tap(addr, new_set[addr]);
    end
    read_back_all(spike_set);
    load_taps();
    read_back_all(new_set);

    // Random swaps between words, back to back and with writes in the load cycle
    $display("tap swaps");
    invalid_percent = 8;
    for (int count = 0; count < 800; count++) begin
      if ($urandom_range(0, 99) < 30) begin
        op_write = 1'b1;
        op_addr  = $urandom_range(0, 63);
        op_wdata = random_tap(AMP_NOISE);
      end
      op_load = ($urandom_range(0, 99) < 6);
      @(posedge clk);
      if ($urandom_range(0, 99) < 2) begin
        load_taps();
        load_taps();
      end
    end

    // Every pair of align settings, then the clamped settings
    $display("aligner sweep");
    align_change_percent = 0;
    invalid_percent = 0;
    for (int align_x = -2; align_x <= 2; align_x++) begin
      for (int align_y = -2; align_y <= 2; align_y++) begin
        align_hold[0] = align_x;
        align_hold[1] = align_y;
        run(6);
      end
    end
    align_allow_clamp = 1'b1;
    align_change_percent = 20;
    invalid_percent = 10;
    run(100);
    align_allow_clamp = 1'b0;

    // Full-scale data and taps, then extreme corners for the tree width
    $display("full scale and corners");
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, random_tap(AMP_FULL));
    load_taps();
    amplitude = AMP_FULL;
    run(60);
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, random_tap(AMP_CORNER));
    load_taps();
    amplitude = AMP_CORNER;
    run(60);
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, random_tap(AMP_NOISE));
    load_taps();
    amplitude = AMP_NOISE;
    run(40);

    // Product sums exactly on the clamp threshold
    $display("clamp threshold");
    begin
      kd_tap_t edge_tap;
      edge_tap.re = 12'(EDGE_TAP);
      edge_tap.im = '0;
      for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, '0);
      write_tap(NTAP / 2, edge_tap);
      write_tap(3 * NTAP + NTAP / 2, edge_tap);
      load_taps();
      amplitude = AMP_EDGE;
      run(20);
      amplitude = AMP_NOISE;
    end

    // Symbols on each side of the square, axis and diagonal limits, both signs
    $display("clamp limits");
    amplitude = AMP_LEVEL;
    level_pair(AXIS_LIMIT, 0, AXIS_LIMIT + 1, 0);
    level_pair(AXIS_LIMIT, DIAGONAL_LIMIT - AXIS_LIMIT, AXIS_LIMIT, DIAGONAL_LIMIT - AXIS_LIMIT + 1);
    level_pair(SYM_LIMIT, SYM_LIMIT, SYM_LIMIT + 1, DIAGONAL_LIMIT - SYM_LIMIT);
    level_pair(SYM_LIMIT + 1, DIAGONAL_LIMIT - SYM_LIMIT - 1, SYM_LIMIT + 1,
               DIAGONAL_LIMIT - SYM_LIMIT);
    level_pair(-AXIS_LIMIT, -(DIAGONAL_LIMIT - AXIS_LIMIT), -(AXIS_LIMIT + 1), 0);
    level_pair(-(SYM_LIMIT + 1), SYM_LIMIT, (DIAGONAL_LIMIT - SYM_LIMIT), -(SYM_LIMIT + 1));
    amplitude = AMP_NOISE;

    // Reset in mid-traffic, with a tap write in the first cycle after it ends
    $display("reset in mid-traffic");
    new_set = spike_set;
    new_set[17] = random_tap(AMP_NOISE);
    op_write = 1'b1;
    op_addr = 17;
    op_wdata = new_set[17];
    apply_reset(4);
    load_taps();
    run(20);
    read_back_all(new_set);
    run(60);

    // Coverage of the checks themselves
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int align = -2; align <= 2; align++) begin
        if (align_seen[pol][align] == 0)
          report($sformatf("align %0d never seen on pol %0d", align, pol));
      end
    end
    if (passthrough_symbols == 0) report("no pass-through symbol was checked");
    if (saturated_words == 0) report("no saturated word was seen");
    if (clean_words < 500) report("too few clean words were compared");
    if (unclean_valid_words == 0) report("no valid word that was not clean was seen");
    if (tap_loads < 40) report("too few tap loads");

    $display("compared %0d words, %0d symbols (%0d pass-through), %0d clean words", compared_words,
             compared_symbols, passthrough_symbols, clean_words);
    $display("%0d saturated words, %0d tap loads, %0d tap reads", saturated_words, tap_loads,
             tap_reads);
    $display("align coverage X: %0d %0d %0d %0d %0d, Y: %0d %0d %0d %0d %0d", align_seen[0][-2],
             align_seen[0][-1], align_seen[0][0], align_seen[0][1], align_seen[0][2],
             align_seen[1][-2], align_seen[1][-1], align_seen[1][0], align_seen[1][1],
             align_seen[1][2]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
