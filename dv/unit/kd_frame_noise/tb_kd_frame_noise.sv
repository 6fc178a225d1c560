module tb_kd_frame_noise;
  import kd_pkg::*;
  import kd_frame_pkg::*;

  localparam int PILOTS = 252;
  localparam longint PILOT_PAIRS = 2 * PILOTS;
  localparam longint CORNER_MAX = (64'd1 << NOISE_R_W) - 1;
  localparam longint MAGNITUDE_MAX = (64'd1 << NOISE_S_W) - 1;
  localparam longint ENERGY_MAX = (64'd1 << NOISE_E_W) - 1;
  localparam real FULL = 65535.0;
  localparam int LATENCY_MAX = 22;
  localparam int RANDOM_CASES = 400;
  localparam int PILOT_CASES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic                 frame_noise_start;
  logic [NOISE_R_W-1:0] frame_noise_corner;
  logic [NOISE_S_W-1:0] frame_noise_magnitude;
  logic [NOISE_E_W-1:0] frame_noise_energy;
  logic                 frame_noise_qam;
  logic                 noise_frame_done;
  logic [  SCALE_W-1:0] noise_frame_scale;
  logic [    SNR_W-1:0] noise_frame_snr;

  kd_frame_noise dut (.*);

  int errors = 0;
  int checked = 0;
  int limit_checked = 0;

  task automatic report(input string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  // REFERENCE
  // The kd_frame note's formulas in double precision: W is the corner noise held to at most 4.5
  // times the radial noise, each clamped at 0, and the signal term is 504 E - W.
  function automatic void expected(input longint corner, input longint magnitude,
                                   input longint energy, input bit qam, output real scale,
                                   output real snr);
    longint corner_noise;
    longint radial_noise;
    longint limit;
    longint noise;
    longint signal;
    corner_noise = PILOT_PAIRS * energy - corner * corner;
    radial_noise = PILOTS * energy - magnitude * magnitude;
    if (corner_noise < 0) corner_noise = 0;
    if (radial_noise < 0) radial_noise = 0;
    limit  = 4 * radial_noise + radial_noise / 2;
    noise  = corner_noise <= limit ? corner_noise : limit;
    signal = PILOT_PAIRS * energy - noise;
    if (noise == 0) begin
      scale = FULL;
      snr   = FULL;
      return;
    end
    scale = (qam ? 2.0 : 1.0) * 8388608.0 * real'(PILOT_PAIRS * PILOT_PAIRS) / real'(noise);
    snr   = (qam ? 5.0 / 9.0 : 1.0) * 64.0 * real'(signal) / real'(noise);
    if (scale > FULL) scale = FULL;
    if (snr > FULL) snr = FULL;
  endfunction

  // Truncated results lie within 0.1 % plus one LSB below the formula.
  function automatic bit close_below(input real seen, input real value);
    return seen <= value + 1e-6 && seen >= value * 0.999 - 1.0;
  endfunction

  // ONE ESTIMATE
  task automatic run_case(input longint corner, input longint magnitude, input longint energy,
                          input bit qam, input string name);
    real scale;
    real snr;
    int  wait_clocks;
    @(negedge clk);
    frame_noise_start     = 1'b1;
    frame_noise_corner    = NOISE_R_W'(corner);
    frame_noise_magnitude = NOISE_S_W'(magnitude);
    frame_noise_energy    = NOISE_E_W'(energy);
    frame_noise_qam       = qam;
    @(negedge clk);
    frame_noise_start     = 1'b0;
    frame_noise_corner    = 'x;
    frame_noise_magnitude = 'x;
    frame_noise_energy    = 'x;
    frame_noise_qam       = 1'bx;
    wait_clocks = 0;
    while (!noise_frame_done && wait_clocks < LATENCY_MAX) begin
      @(negedge clk);
      wait_clocks++;
    end
    if (!noise_frame_done) begin
      report($sformatf("%s: no result", name));
      return;
    end
    expected(corner, magnitude, energy, qam, scale, snr);
    checked++;
    if (!close_below(real'(noise_frame_scale), scale)) begin
      report($sformatf("%s: R %0d S %0d E %0d qam %0d scale 0x%04h, expected %0.2f", name, corner,
                       magnitude, energy, qam, noise_frame_scale, scale));
    end
    if (!close_below(real'(noise_frame_snr), snr)) begin
      report($sformatf("%s: R %0d S %0d E %0d qam %0d SNR 0x%04h, expected %0.2f", name, corner,
                       magnitude, energy, qam, noise_frame_snr, snr));
    end
  endtask

  task automatic limit_case(input longint corner, input longint magnitude, input longint energy,
                            input string name);
    run_case(corner, magnitude, energy, 1'b0, name);
    run_case(corner, magnitude, energy, 1'b1, name);
    limit_checked += 2;
  endtask

  // PILOT SUMS
  // The pilots of one superframe with Gaussian noise and a Gaussian phase error, each axis
  // clamped as at the MIMO output.
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic longint quantize(input real value);
    longint code;
    code = longint'(value);
    if (code > longint'(SYM_CLAMP)) code = longint'(SYM_CLAMP);
    if (code < -longint'(SYM_CLAMP)) code = -longint'(SYM_CLAMP);
    return code;
  endfunction

  function automatic longint rounded_root(input longint value);
    return longint'($floor($sqrt(real'(value)) + 0.5));
  endfunction

  task automatic pilot_sums(input real amplitude, input real sigma, input real phase_rms,
                            output longint corner, output longint magnitude,
                            output longint energy);
    corner    = 0;
    magnitude = 0;
    energy    = 0;
    for (int pilot = 0; pilot < PILOTS; pilot++) begin
      real    re;
      real    im;
      real    angle;
      longint x;
      longint y;
      re = ($urandom_range(1) != 0) ? amplitude : -amplitude;
      im = ($urandom_range(1) != 0) ? amplitude : -amplitude;
      angle = phase_rms * gauss();
      x = quantize(re * $cos(angle) - im * $sin(angle) + sigma * gauss());
      y = quantize(re * $sin(angle) + im * $cos(angle) + sigma * gauss());
      corner += (x < 0 ? -x : x) + (y < 0 ? -y : y);
      magnitude += rounded_root(x * x + y * y);
      energy += x * x + y * y;
    end
  endtask

  // PILOT SUMS AT THEIR LIMIT
  // kd_frame_pilot on words whose every symbol sits on a corner at the clamp. The first and last
  // windows are one superframe each, 252 pilots at the largest sums. In the second the position
  // steps back from 8,192 to 4,096 three times before the last pilot, as a restamped position
  // would, so the window holds 444 pilots and every sum passes its maximum.
  localparam int WINDOWS = 3;
  localparam int STEPS_BACK = 3;
  localparam longint CLAMP_CORNER = PILOTS * 2 * SYM_CLAMP;
  localparam longint CLAMP_MAGNITUDE = PILOTS * 4073;
  localparam longint CLAMP_ENERGY = PILOTS * 2 * SYM_CLAMP * SYM_CLAMP;

  kd_sym_t [P-1:0]                        cpr_pilot_data;
  kd_sb_t                                 cpr_pilot_sb;
  logic                                   pilot_frame_done;
  logic                                   pilot_frame_clean;
  logic    [NOISE_R_W-1:0]                pilot_frame_corner;
  logic    [NOISE_S_W-1:0]                pilot_frame_magnitude;
  logic    [NOISE_E_W-1:0]                pilot_frame_energy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [PILOT_SLOTS-1:0]              pilot_frame_present_s3;
  logic    [PILOT_SLOTS-1:0][1:0]         pilot_frame_turn_s3;
  logic                                   pilot_frame_clean_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_frame_pilot pilot_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cpr_pilot_data        (cpr_pilot_data),
      .cpr_pilot_sb          (cpr_pilot_sb),
      .frame_pilot_hold      (1'b0),
      .frame_pilot_pol       (1'b0),
      .frame_pilot_conj      (1'b0),
      .pilot_frame_done      (pilot_frame_done),
      .pilot_frame_clean     (pilot_frame_clean),
      .pilot_frame_corner    (pilot_frame_corner),
      .pilot_frame_magnitude (pilot_frame_magnitude),
      .pilot_frame_energy    (pilot_frame_energy),
      .pilot_frame_present_s3(pilot_frame_present_s3),
      .pilot_frame_turn_s3   (pilot_frame_turn_s3),
      .pilot_frame_clean_s3  (pilot_frame_clean_s3)
  );

  int windows_checked = 0;
  bit pilot_checked = 1'b0;

  task automatic drive_positions(input int first, input int last);
    for (int pos = first; pos <= last; pos += P) begin
      @(negedge clk);
      cpr_pilot_sb.valid     = 1'b1;
      cpr_pilot_sb.clean     = 1'b1;
      cpr_pilot_sb.pos_valid = 1'b1;
      cpr_pilot_sb.pos       = SF_POS_W'(pos);
    end
  endtask

  always @(posedge clk) begin
    if (pilot_frame_done) begin
      bit full;
      full = windows_checked == 1;
      if (full) begin
        if (pilot_frame_corner != '1 || pilot_frame_magnitude != '1 || pilot_frame_energy != '1)
          report($sformatf("long window: sums R %0d S %0d E %0d, expected all saturated",
                           pilot_frame_corner, pilot_frame_magnitude, pilot_frame_energy));
        if (pilot_frame_clean) report("long window: clean with saturated sums");
      end else begin
        if (longint'(pilot_frame_corner) != CLAMP_CORNER ||
            longint'(pilot_frame_magnitude) != CLAMP_MAGNITUDE ||
            longint'(pilot_frame_energy) != CLAMP_ENERGY)
          report($sformatf("window %0d: sums R %0d S %0d E %0d, expected %0d %0d %0d",
                           windows_checked, pilot_frame_corner, pilot_frame_magnitude,
                           pilot_frame_energy, CLAMP_CORNER, CLAMP_MAGNITUDE, CLAMP_ENERGY));
        if (!pilot_frame_clean) report($sformatf("window %0d: not clean", windows_checked));
      end
      windows_checked <= windows_checked + 1;
    end
  end

  initial begin
    for (int lane = 0; lane < P; lane++) begin
      cpr_pilot_data[lane].re = SYM_W'(SYM_CLAMP);
      cpr_pilot_data[lane].im = SYM_W'(-SYM_CLAMP);
    end
    cpr_pilot_sb = SB_IDLE;
    wait (rst_n);
    drive_positions(0, SF_SYMBOLS - P);
    drive_positions(0, SF_SYMBOLS / 2 - P);
    repeat (STEPS_BACK) drive_positions(SF_SYMBOLS / 4, SF_SYMBOLS / 2 - P);
    drive_positions(SF_SYMBOLS / 2, SF_SYMBOLS - P);
    drive_positions(0, SF_SYMBOLS - P);
    @(negedge clk);
    cpr_pilot_sb = SB_IDLE;
    repeat (32) @(negedge clk);
    pilot_checked = 1'b1;
  end

  initial begin
    longint corner;
    longint magnitude;
    longint energy;
    void'($urandom(1));
    frame_noise_start = 1'b0;
    frame_noise_corner = '0;
    frame_noise_magnitude = '0;
    frame_noise_energy = '0;
    frame_noise_qam = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Superframes of pilots from 0 to 30 dB and up to the clamp of the MIMO output, half of them
    // with up to 20 degrees RMS of phase error
    for (int index = 0; index < PILOT_CASES; index++) begin
      real amplitude;
      real snr_db;
      real phase_rms;
      amplitude = 100.0 + real'($urandom_range(2780));
      snr_db = real'($urandom_range(300)) / 10.0;
      phase_rms = index[1] ? real'($urandom_range(20)) * 3.14159265358979 / 180.0 : 0.0;
      pilot_sums(amplitude, amplitude / $sqrt($pow(10.0, snr_db / 10.0)), phase_rms, corner,
                 magnitude, energy);
      run_case(corner, magnitude, energy, index[0], "pilots");
    end

    // Every pilot on a corner at the clamp, turned by 45 degrees onto an axis, so the radial
    // noise is 0
    limit_case(PILOTS * 4073, PILOTS * 4073, PILOTS * 4073 * 4073, "clamp_on_axis");

    // Every pilot at the clamp on its corner, the largest sums of one superframe
    limit_case(PILOTS * 5760, PILOTS * 4073, PILOTS * 2880 * 2880 * 2, "clamp_on_corner");

    // Corner noise at 0 and just past it: 504 E against R^2 with R = 1,008,000
    limit_case(1008000, 0, 2016000000, "w_zero");
    limit_case(1008000, 0, 2016000001, "w_one_step");
    limit_case(1008000, 0, 2015999999, "w_negative");

    // Corner noise at, above and below 4.5 times the radial noise (35,033,031,180 each)
    limit_case(980070, 700000, 1975337770, "limit_equal");
    limit_case(980069, 700000, 1975337770, "limit_below_corner");
    limit_case(980071, 700000, 1975337770, "limit_above_corner");

    // Radial noise at 0 and just below: 252 E against S^2 with S = 999,936
    limit_case(0, 999936, 64'd3967746048, "radial_zero");
    limit_case(0, 999936, 64'd3967746047, "radial_negative");

    // Every sum at its saturated value, and the energy alone at its maximum, where 4.5 times the
    // radial noise needs 43 bits
    limit_case(CORNER_MAX, MAGNITUDE_MAX, ENERGY_MAX, "all_saturated");
    limit_case(0, 0, ENERGY_MAX, "energy_largest");
    limit_case(CORNER_MAX, 0, ENERGY_MAX, "corner_largest");
    limit_case(0, MAGNITUDE_MAX, ENERGY_MAX, "magnitude_largest");

    // Largest R that leaves the corner noise positive at the largest energy
    limit_case(1471279, 0, ENERGY_MAX, "w_positive_largest");
    limit_case(1471280, 0, ENERGY_MAX, "w_negative_smallest");

    // No signal, and no energy
    limit_case(0, 0, 1000000, "corner_zero");
    limit_case(0, 0, 0, "empty");

    // Any triple of sums
    for (int index = 0; index < RANDOM_CASES; index++) begin
      corner = longint'(NOISE_R_W'($urandom()));
      magnitude = longint'(NOISE_S_W'($urandom()));
      energy = longint'($urandom());
      run_case(corner, magnitude, energy, index[0], "random");
    end

    wait (pilot_checked);
    $display("RESULT kd_frame_noise: %0d estimates checked, %0d at the limits, %0d pilot windows",
             checked, limit_checked, windows_checked);
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    if (checked != PILOT_CASES + RANDOM_CASES + limit_checked) $fatal(1, "estimates missing");
    if (windows_checked != WINDOWS) $fatal(1, "pilot windows missing");
    $display("TEST PASSED");
    $finish;
  end

endmodule
