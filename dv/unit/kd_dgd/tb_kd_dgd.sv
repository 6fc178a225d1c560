module tb_kd_dgd;
  import kd_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real SYMBOL_PS = 1.0e6 / (384.0 * P);  // symbol period of this build
  localparam real LSB_PS = 0.1;
  localparam real TAP_ONE = 1024.0;
  localparam int TAP_MAX = 2047;

  // Limits from the kd_dgd note, in symbol periods: the reading against the DGD the taps were
  // built for, and against a double-precision eigenvalue estimate of the same quantized taps.
  localparam real TOL_TRUE_T = 0.025;
  localparam real TOL_MODEL_T = 0.01;
  localparam real RANGE_T = 30.0 / (1.0e6 / (384.0 * 128));  // 30 ps at the full rate
  localparam int RUN_CLOCKS = 818;  // load pulse to new value
  localparam int CASES = 300;
  // Segments of the estimate: edges at k x 0.15 / T for k = -3 to 3, weights 1, 2, 3, 3, 2, 1.
  localparam int SEGMENTS = 6;
  localparam real SEGMENT_WIDTH = 0.15;
  localparam real SEGMENT_WEIGHT[SEGMENTS] = '{1.0, 2.0, 3.0, 3.0, 2.0, 1.0};
  // A tap matrix whose Y row copies the X row one symbol later reads 1 / (4 x 0.15) symbols.
  localparam real SINGULAR_T = 1.0 / (4.0 * SEGMENT_WIDTH);
  localparam real TOL_SINGULAR_T = 0.4;
  localparam real SINGULAR_MIN_DGD_T = 0.25;  // below it only the floor applies
  localparam real SINGULAR_FLOOR_T = 1.0;
  localparam int SINGULAR_SHIFT = 2;  // T/2 taps
  localparam int SINGULAR_CASES = 40;
  localparam int ALIGN_MAX = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  kd_tap_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_dgd_taps;
  logic                                   adapt_dgd_taps_load;
  logic    [NPOL-1:0][2:0]                frame_dgd_align;
  logic    [   DGD_W-1:0]                 dgd_ctrl_value;

  kd_dgd dut (.*);

  int errors = 0;
  int checked = 0;
  real worst_true_t = 0.0;
  real worst_model_t = 0.0;
  real worst_singular_t = 0.0;

  task automatic report(input string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  // COMPLEX ARITHMETIC
  typedef struct {
    real re;
    real im;
  } cplx_t;

  function automatic cplx_t cmul(cplx_t a, cplx_t b);
    cmul.re = a.re * b.re - a.im * b.im;
    cmul.im = a.re * b.im + a.im * b.re;
  endfunction

  function automatic cplx_t cadd(cplx_t a, cplx_t b);
    cadd.re = a.re + b.re;
    cadd.im = a.im + b.im;
  endfunction

  function automatic cplx_t csub(cplx_t a, cplx_t b);
    csub.re = a.re - b.re;
    csub.im = a.im - b.im;
  endfunction

  function automatic cplx_t cexpj(real angle);
    cexpj.re = $cos(angle);
    cexpj.im = $sin(angle);
  endfunction

  function automatic real cabs(cplx_t a);
    return $sqrt(a.re * a.re + a.im * a.im);
  endfunction

  function automatic cplx_t csqrt(cplx_t a);
    real magnitude = cabs(a);
    csqrt.re = $sqrt((magnitude + a.re) / 2.0);
    csqrt.im = $sqrt((magnitude - a.re) / 2.0);
    if (a.im < 0.0) csqrt.im = -csqrt.im;
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * ($urandom() / 4294967296.0);
  endfunction

  // TAP SETS
  // The taps undo a first-order DGD element between two random SOP rotations, followed by PDL
  // and a gain. Each principal state gets a Hann-windowed sinc fractional delay, the two
  // delays 2 tau T/2 samples apart, which is tau symbols. With row alignment on, each output row
  // is moved by the whole symbols that bring its energy centre nearest the centre tap, and the
  // aligner setting of that row puts them back, as an adapted equalizer and kd_frame do.
  typedef cplx_t matrix_t[2][2];
  typedef cplx_t taps_t[2][2][NTAP];

  int row_align[NPOL];  // aligner settings of the last set built

  function automatic real delay_tap(int tap, real delay);
    real x = tap - delay;
    real window;
    real sinc;
    if (x >= 8.0 || x <= -8.0) return 0.0;
    window = 0.5 + 0.5 * $cos(PI * x / 8.0);
    sinc = (x == 0.0) ? 1.0 : $sin(PI * x) / (PI * x);
    return window * sinc;
  endfunction

  function automatic matrix_t random_sop();
    real theta = uniform(0.0, PI);
    real phi = uniform(-PI, PI);
    real psi = uniform(-PI, PI);
    cplx_t c = cexpj(psi);
    cplx_t s = cexpj(phi);
    random_sop[0][0].re = $cos(theta / 2) * c.re;
    random_sop[0][0].im = $cos(theta / 2) * c.im;
    random_sop[0][1].re = -$sin(theta / 2) * s.re;
    random_sop[0][1].im = -$sin(theta / 2) * s.im;
    random_sop[1][0].re = $sin(theta / 2) * s.re;
    random_sop[1][0].im = -$sin(theta / 2) * s.im;
    random_sop[1][1].re = $cos(theta / 2) * c.re;
    random_sop[1][1].im = -$cos(theta / 2) * c.im;
  endfunction

  function automatic void build_taps(input real tau, input real centre, input real gain,
                                     input real pdl_db, input bit align_rows, output taps_t taps);
    matrix_t first = random_sop();
    matrix_t second = random_sop();
    cplx_t phase = cexpj(uniform(-PI, PI));
    real pdl[2];
    pdl[0] = 1.0;
    pdl[1] = $pow(10.0, -pdl_db / 20.0);
    for (int out_pol = 0; out_pol < 2; out_pol++) begin
      real row_centre = tau * (cabs(first[out_pol][1]) ** 2 - cabs(first[out_pol][0]) ** 2);
      row_align[out_pol] = align_rows ? $rtoi($floor(row_centre / 2.0 + 0.5)) : 0;
    end
    for (int tap = 0; tap < NTAP; tap++) begin
      for (int out_pol = 0; out_pol < 2; out_pol++) begin
        real principal[2];
        principal[0] = delay_tap(tap, centre - 2 * row_align[out_pol] - tau);
        principal[1] = delay_tap(tap, centre - 2 * row_align[out_pol] + tau);
        for (int in_pol = 0; in_pol < 2; in_pol++) begin
          cplx_t sum = '{0.0, 0.0};
          for (int state = 0; state < 2; state++) begin
            cplx_t term = cmul(first[out_pol][state], second[state][in_pol]);
            term.re = term.re * principal[state];
            term.im = term.im * principal[state];
            sum = cadd(sum, term);
          end
          sum = cmul(sum, phase);
          taps[out_pol][in_pol][tap].re = sum.re * gain * pdl[in_pol];
          taps[out_pol][in_pol][tap].im = sum.im * gain * pdl[in_pol];
        end
      end
    end
  endfunction

  function automatic int quantize(real value);
    int code = $rtoi(value * TAP_ONE + ((value < 0.0) ? -0.5 : 0.5));
    if (code > TAP_MAX) code = TAP_MAX;
    if (code < -TAP_MAX) code = -TAP_MAX;
    return code;
  endfunction

  function automatic void drive_taps(input taps_t taps, output taps_t quantized);
    for (int out_pol = 0; out_pol < 2; out_pol++) begin
      for (int in_pol = 0; in_pol < 2; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          int re = quantize(taps[out_pol][in_pol][tap].re);
          int im = quantize(taps[out_pol][in_pol][tap].im);
          adapt_dgd_taps[out_pol][in_pol][tap].re = TAP_W'(re);
          adapt_dgd_taps[out_pol][in_pol][tap].im = TAP_W'(im);
          quantized[out_pol][in_pol][tap].re = re / TAP_ONE;
          quantized[out_pol][in_pol][tap].im = im / TAP_ONE;
        end
      end
    end
  endfunction

  // ALIGNER
  // kd_mimo clamps settings outside -2..+2, and so must the engine.
  function automatic int aligner_setting(input int out_pol);
    int value = int'(signed'(frame_dgd_align[out_pol]));
    return (value > ALIGN_MAX) ? ALIGN_MAX : (value < -ALIGN_MAX) ? -ALIGN_MAX : value;
  endfunction

  task automatic drive_align(input int x_setting, input int y_setting);
    frame_dgd_align[0] = 3'(x_setting);
    frame_dgd_align[1] = 3'(y_setting);
  endtask

  // REFERENCE ESTIMATE
  // The weighted mean over six segments of the eigenvalue phase difference of W(fb) W(fa)^-1,
  // taken as W(fb) adj W(fa), whose eigenvalues are (t +/- sqrt(t^2 - 4 det)) / 2. W is the
  // filter with each row delayed by its aligner setting, tap t of row r at T/2 sample
  // t + 2 align[r]. Result in symbols.
  function automatic void response(input taps_t taps, input real frequency, output matrix_t w);
    for (int out_pol = 0; out_pol < 2; out_pol++) begin
      int delay = 2 * aligner_setting(out_pol);
      for (int in_pol = 0; in_pol < 2; in_pol++) begin
        w[out_pol][in_pol] = '{0.0, 0.0};
        for (int tap = 0; tap < NTAP; tap++) begin
          w[out_pol][in_pol] = cadd(w[out_pol][in_pol],
                                    cmul(taps[out_pol][in_pol][tap],
                                         cexpj(-PI * frequency * (tap + delay))));
        end
      end
    end
  endfunction

  function automatic real phase_difference(input matrix_t w1, input matrix_t w2);
    cplx_t m[2][2];
    cplx_t trace, det, root, first, second;
    real difference;
    m[0][0] = csub(cmul(w2[0][0], w1[1][1]), cmul(w2[0][1], w1[1][0]));
    m[0][1] = csub(cmul(w2[0][1], w1[0][0]), cmul(w2[0][0], w1[0][1]));
    m[1][0] = csub(cmul(w2[1][0], w1[1][1]), cmul(w2[1][1], w1[1][0]));
    m[1][1] = csub(cmul(w2[1][1], w1[0][0]), cmul(w2[1][0], w1[0][1]));
    trace = cadd(m[0][0], m[1][1]);
    det = csub(cmul(m[0][0], m[1][1]), cmul(m[0][1], m[1][0]));
    root = csqrt(csub(cmul(trace, trace), cmul('{4.0, 0.0}, det)));
    first = cadd(trace, root);
    second = csub(trace, root);
    difference = $atan2(first.im, first.re) - $atan2(second.im, second.re);
    while (difference > PI) difference -= 2.0 * PI;
    while (difference < -PI) difference += 2.0 * PI;
    return (difference < 0.0) ? -difference : difference;
  endfunction

  function automatic real model_dgd(input taps_t taps);
    matrix_t lower;
    matrix_t upper;
    real weighted = 0.0;
    real weights = 0.0;
    response(taps, -SEGMENT_WIDTH * (SEGMENTS / 2), lower);
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      response(taps, SEGMENT_WIDTH * (segment + 1 - SEGMENTS / 2), upper);
      weighted += SEGMENT_WEIGHT[segment] * phase_difference(lower, upper);
      weights += SEGMENT_WEIGHT[segment];
      lower = upper;
    end
    // The eigenvalue phases differ by 2 pi (fb - fa) tau in each segment.
    return weighted / (weights * 2.0 * PI * SEGMENT_WIDTH);
  endfunction

  function automatic real reading_t();
    return dgd_ctrl_value * LSB_PS / SYMBOL_PS;
  endfunction

  // STIMULUS
  task automatic load_pulse();
    adapt_dgd_taps_load <= 1'b1;
    @(posedge clk);
    adapt_dgd_taps_load <= 1'b0;
  endtask

  // One load in idle, then the value must change exactly RUN_CLOCKS later and hold after.
  task automatic measure(input real tau, input taps_t quantized, input string name);
    logic [DGD_W-1:0] previous = dgd_ctrl_value;
    real model = model_dgd(quantized);
    real error_true, error_model;
    load_pulse();
    for (int clock = 1; clock < RUN_CLOCKS; clock++) begin
      @(posedge clk);
      if (dgd_ctrl_value !== previous) begin
        report($sformatf("%s: value changed %0d clocks after the load", name, clock));
        break;
      end
    end
    @(posedge clk);
    repeat (4) @(posedge clk);
    error_true = reading_t() - tau;
    error_model = reading_t() - model;
    if (error_true < 0.0) error_true = -error_true;
    if (error_model < 0.0) error_model = -error_model;
    if (error_true > worst_true_t) worst_true_t = error_true;
    if (error_model > worst_model_t) worst_model_t = error_model;
    checked++;
    if (error_true > TOL_TRUE_T || error_model > TOL_MODEL_T) begin
      report($sformatf("%s: DGD %0.4f T (model %0.4f T), read %0d (%0.4f T)", name, tau, model,
                       dgd_ctrl_value, reading_t()));
    end
  endtask

  // Reads sets written as a line 'set INDEX DGD_T [ALIGN_X ALIGN_Y]' and then out, in, tap, re
  // and im for the 60 taps. The path may be replaced with +<plusarg>=<path>.
  task automatic read_case_file(input string plusarg, input string path, input string name,
                                output taps_t quantized);
    taps_t ideal;
    int file;
    int sets = 0;
    int expected_sets = 2;
    string line;
    void'($value$plusargs({plusarg, "=%s"}, path));
    file = $fopen(path, "r");
    if (file == 0) report($sformatf("cannot open %s", path));
    while (file != 0 && $fgets(line, file) > 0) begin
      int index, align_x, align_y;
      real expected;
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "set %d %f", index, expected) != 2) begin
        report($sformatf("%s: unexpected line '%s'", path, line));
        break;
      end
      if ($sscanf(line, "set %d %f %d %d", index, expected, align_x, align_y) != 4) begin
        align_x = 0;
        align_y = 0;
      end
      for (int entry = 0; entry < NPOL * NPOL * NTAP; entry++) begin
        int out_pol, in_pol, tap, re, im;
        if ($fgets(line, file) <= 0 || $sscanf(line, "%d %d %d %d %d", out_pol, in_pol, tap, re,
                                                im) != 5) begin
          report($sformatf("%s: set %0d ends at tap %0d", path, index, entry));
          break;
        end
        ideal[out_pol][in_pol][tap].re = re / TAP_ONE;
        ideal[out_pol][in_pol][tap].im = im / TAP_ONE;
      end
      drive_align(align_x, align_y);
      drive_taps(ideal, quantized);
      measure(expected, quantized, $sformatf("%s, set %0d", name, index));
      $display("RESULT kd_dgd: %s, set %0d, aligner %0d %0d: read %0.4f T, model %0.4f T, built for %0.3f T",
               name, index, align_x, align_y, reading_t(), model_dgd(quantized), expected);
      sets++;
    end
    if (file != 0) $fclose(file);
    if (sets != expected_sets)
      report($sformatf("%0d tap sets read from %s, expected %0d", sets, path, expected_sets));
  endtask

  // SEQUENCE
  initial begin
    taps_t ideal;
    taps_t quantized;
    automatic int seed = 1;
    real tau;
    adapt_dgd_taps = '0;
    adapt_dgd_taps_load = 1'b0;
    frame_dgd_align = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("kd_dgd unit test, P = %0d, seed %0d, symbol %0.3f ps", P, seed, SYMBOL_PS);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // No load, no run
    repeat (400) @(posedge clk);
    if (dgd_ctrl_value !== '0) report("value moved without a load");

    // Centre spike
    drive_align(0, 0);
    build_taps(0.0, 7.0, 1.0, 0.0, 1'b0, ideal);
    drive_taps(ideal, quantized);
    measure(0.0, quantized, "centre spike");

    // Random DGD over the range, with SOP, PDL, gain, centre, rows moved by whole symbols as the
    // aligner sees them, and a common aligner offset of -1, 0 or +1, which must cancel. The
    // offset is drawn from the index, which leaves the random sequence of the later sections
    // as it was before the aligner input.
    for (int index = 0; index < CASES; index++) begin
      automatic int common = index % 3 - 1;
      tau = (index == 0) ? RANGE_T : uniform(0.0, RANGE_T);
      build_taps(tau, 7.0 + uniform(-0.5, 0.5), uniform(0.5, 1.2), uniform(0.0, 2.0), 1'b1,
                 ideal);
      drive_align(row_align[0] + common, row_align[1] + common);
      drive_taps(ideal, quantized);
      measure(tau, quantized, $sformatf("case %0d", index));
    end

    $display("RESULT kd_dgd: %0d random sets, worst error %0.4f T against the DGD, %0.4f T against the model",
             CASES, worst_true_t, worst_model_t);

    // Static taps of the top-level monitors test, made by the channel model, and adapted taps
    // of the double-precision receiver under CMA and under DD with the aligner settings it chose
    read_case_file("monitor_taps", "dv/tests/cases/kd_dgd_monitor_taps.txt", "monitors test taps",
                   quantized);
    read_case_file("adapted_taps", "dv/tests/cases/kd_dgd_adapted_taps.txt", "adapted taps",
                   quantized);
    drive_align(0, 0);

    // Near-singular matrices, the Y row a copy of the X row one symbol later, at several DGDs
    for (int index = 0; index < SINGULAR_CASES; index++) begin
      real value;
      automatic cplx_t row_gain = cexpj(uniform(-PI, PI));
      tau = uniform(0.0, RANGE_T);
      build_taps(tau, 7.0 + uniform(-0.5, 0.5), 1.0, uniform(0.0, 2.0), 1'b0, ideal);
      for (int in_pol = 0; in_pol < 2; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          ideal[1][in_pol][tap] = (tap < SINGULAR_SHIFT) ? '{0.0, 0.0}
              : cmul(ideal[0][in_pol][tap-SINGULAR_SHIFT], row_gain);
        end
      end
      drive_taps(ideal, quantized);
      load_pulse();
      repeat (RUN_CLOCKS + 4) @(posedge clk);
      value = reading_t();
      checked++;
      if (value < SINGULAR_FLOOR_T)
        report($sformatf("near-singular set %0d at DGD %0.4f T: read %0.4f T, below %0.1f T",
                         index, tau, value, SINGULAR_FLOOR_T));
      if (tau >= SINGULAR_MIN_DGD_T) begin
        if (value < SINGULAR_T - TOL_SINGULAR_T || value > SINGULAR_T + TOL_SINGULAR_T)
          report($sformatf("near-singular set %0d at DGD %0.4f T: read %0.4f T, expected %0.4f T",
                           index, tau, value, SINGULAR_T));
        if (value - SINGULAR_T > worst_singular_t) worst_singular_t = value - SINGULAR_T;
        if (SINGULAR_T - value > worst_singular_t) worst_singular_t = SINGULAR_T - value;
      end
    end
    $display("RESULT kd_dgd: %0d near-singular sets, worst distance %0.4f T from %0.4f T at a DGD of %0.2f T or more",
             SINGULAR_CASES, worst_singular_t, SINGULAR_T, SINGULAR_MIN_DGD_T);

    // A load on every clock while the engine is busy, so each run ends with a load pending and
    // the next one starts at once, then the last set must be read. The load is held high across
    // the loop because a release and a new pulse in one time step leave it low in Verilator.
    begin
      logic [DGD_W-1:0] previous;
      int last_change;
      int changes;
      previous = dgd_ctrl_value;
      last_change = -1;
      changes = 0;
      adapt_dgd_taps_load <= 1'b1;
      for (int index = 0; index < 3 * RUN_CLOCKS; index++) begin
        build_taps(uniform(0.0, RANGE_T), 7.0, 1.0, 0.0, 1'b0, ideal);
        drive_taps(ideal, quantized);
        @(posedge clk);
        if (dgd_ctrl_value !== previous) begin
          if (last_change >= 0 && index - last_change != RUN_CLOCKS)
            report($sformatf("under back-to-back loads the value moved %0d clocks after the last",
                             index - last_change));
          last_change = index;
          changes++;
          previous = dgd_ctrl_value;
        end
      end
      adapt_dgd_taps_load <= 1'b0;
      if (changes < 2)
        report($sformatf("%0d value changes under %0d back-to-back loads", changes,
                         3 * RUN_CLOCKS));
    end
    tau = uniform(0.0, RANGE_T);
    build_taps(tau, 7.0, 1.0, 1.0, 1'b0, ideal);
    drive_taps(ideal, quantized);
    load_pulse();
    repeat (2 * RUN_CLOCKS + 4) @(posedge clk);
    begin
      automatic real error = reading_t() - tau;
      if (error < -TOL_TRUE_T || error > TOL_TRUE_T)
        report($sformatf("after back-to-back loads: DGD %0.4f T, read %0.4f T", tau, reading_t()));
    end

    // Reset in the middle of a run, then a load in the first clock after a reset
    build_taps(RANGE_T, 7.0, 1.0, 0.0, 1'b0, ideal);
    drive_taps(ideal, quantized);
    load_pulse();
    repeat (70) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    if (dgd_ctrl_value !== '0) report("value not cleared by reset");
    rst_n <= 1'b1;
    repeat (2 * RUN_CLOCKS) @(posedge clk);
    if (dgd_ctrl_value !== '0) report("a run survived the reset");
    tau = uniform(0.0, RANGE_T);
    build_taps(tau, 7.0, 0.8, 0.5, 1'b0, ideal);
    drive_taps(ideal, quantized);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    measure(tau, quantized, "after reset");

    // Settings beyond -2..+2 act as the nearer end, which here leaves a common delay
    build_taps(RANGE_T, 7.0, 1.0, 0.0, 1'b0, ideal);
    drive_taps(ideal, quantized);
    drive_align(3, 2);
    measure(RANGE_T, quantized, "aligner at 3 and 2");
    drive_align(-2, -4);
    measure(RANGE_T, quantized, "aligner at -2 and -4");

    $display("RESULT kd_dgd: %0d estimates, worst error %0.4f T against the DGD, %0.4f T against the model",
             checked, worst_true_t, worst_model_t);
    $display("RESULT kd_dgd: worst error %0.3f ps and %0.3f ps at P = 128", worst_true_t * 20.345,
             worst_model_t * 20.345);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
