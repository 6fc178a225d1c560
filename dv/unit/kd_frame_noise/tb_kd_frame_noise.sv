module tb_kd_frame_noise;
  import kd_pkg::*;
  import kd_frame_pkg::*;

  localparam int PILOTS = 252;
  localparam longint PILOT_PAIRS = 2 * PILOTS;
  localparam longint ROOT_MAX = (64'd1 << 21) - 1;  // clamp of R+
  localparam longint ENERGY_MAX = (64'd1 << NOISE_E_W) - 1;
  localparam longint RE_MAX = (64'd1 << (NOISE_R_W - 1)) - 1;
  localparam real FULL = 65535.0;
  localparam int LATENCY_MAX = 20;
  localparam int RANDOM_CASES = 400;
  localparam int PILOT_CASES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic                        frame_noise_start;
  logic signed [NOISE_R_W-1:0] frame_noise_re;
  logic        [NOISE_E_W-1:0] frame_noise_energy;
  logic                        frame_noise_qam;
  logic                        noise_frame_done;
  logic        [  SCALE_W-1:0] noise_frame_scale;
  logic        [    SNR_W-1:0] noise_frame_snr;

  kd_frame_noise dut (.*);

  int errors = 0;
  int checked = 0;
  int limit_checked = 0;

  task automatic report(input string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  // REFERENCE
  // The kd_frame note's formulas in double precision, with R+ clamped to 2^21 - 1 and W to 0.
  function automatic void expected(input longint re, input longint energy, input bit qam,
                                   output real scale, output real snr);
    longint root;
    longint noise;
    root  = re < 0 ? 0 : (re > ROOT_MAX ? ROOT_MAX : re);
    noise = PILOT_PAIRS * energy - root * root;
    if (noise <= 0) begin
      scale = FULL;
      snr   = FULL;
      return;
    end
    scale = (qam ? 2.0 : 1.0) * 8388608.0 * real'(PILOT_PAIRS * PILOT_PAIRS) / real'(noise);
    snr   = (qam ? 5.0 / 9.0 : 1.0) * 64.0 * real'(root) * real'(root) / real'(noise);
    if (scale > FULL) scale = FULL;
    if (snr > FULL) snr = FULL;
  endfunction

  // Truncated results lie within 0.1 % plus one LSB below the formula.
  function automatic bit close_below(input real seen, input real value);
    return seen <= value + 1e-6 && seen >= value * 0.999 - 1.0;
  endfunction

  // ONE ESTIMATE
  task automatic run_case(input longint re, input longint energy, input bit qam,
                          input string name);
    real scale;
    real snr;
    int  wait_clocks;
    @(negedge clk);
    frame_noise_start  = 1'b1;
    frame_noise_re     = NOISE_R_W'(re);
    frame_noise_energy = NOISE_E_W'(energy);
    frame_noise_qam    = qam;
    @(negedge clk);
    frame_noise_start  = 1'b0;
    frame_noise_re     = 'x;
    frame_noise_energy = 'x;
    frame_noise_qam    = 1'bx;
    wait_clocks = 0;
    while (!noise_frame_done && wait_clocks < LATENCY_MAX) begin
      @(negedge clk);
      wait_clocks++;
    end
    if (!noise_frame_done) begin
      report($sformatf("%s: no result", name));
      return;
    end
    expected(re, energy, qam, scale, snr);
    checked++;
    if (!close_below(real'(noise_frame_scale), scale)) begin
      report($sformatf("%s: R %0d E %0d qam %0d scale 0x%04h, expected %0.2f", name, re, energy,
                       qam, noise_frame_scale, scale));
    end
    if (!close_below(real'(noise_frame_snr), snr)) begin
      report($sformatf("%s: R %0d E %0d qam %0d SNR 0x%04h, expected %0.2f", name, re, energy,
                       qam, noise_frame_snr, snr));
    end
  endtask

  task automatic limit_case(input longint re, input longint energy, input string name);
    run_case(re, energy, 1'b0, name);
    run_case(re, energy, 1'b1, name);
    limit_checked += 2;
  endtask

  // PILOT SUMS
  // The pilots of one superframe with Gaussian noise, each axis clamped as at the MIMO output.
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

  task automatic pilot_sums(input real amplitude, input real sigma, output longint re,
                            output longint energy);
    re     = 0;
    energy = 0;
    for (int pilot = 0; pilot < PILOTS; pilot++) begin
      longint x;
      longint y;
      x = quantize(($urandom_range(1) != 0 ? amplitude : -amplitude) + sigma * gauss());
      y = quantize(($urandom_range(1) != 0 ? amplitude : -amplitude) + sigma * gauss());
      re += (x < 0 ? -x : x) + (y < 0 ? -y : y);
      energy += x * x + y * y;
    end
  endtask

  initial begin
    longint re;
    longint energy;
    void'($urandom(1));
    frame_noise_start = 1'b0;
    frame_noise_re = '0;
    frame_noise_energy = '0;
    frame_noise_qam = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Superframes of pilots from 0 to 30 dB and up to the clamp of the MIMO output
    for (int index = 0; index < PILOT_CASES; index++) begin
      real amplitude;
      real snr_db;
      amplitude = 100.0 + real'($urandom_range(2780));
      snr_db = real'($urandom_range(300)) / 10.0;
      pilot_sums(amplitude, amplitude / $sqrt($pow(10.0, snr_db / 10.0)), re, energy);
      run_case(re, energy, index[0], "pilots");
    end

    // Every pilot on a corner at the clamp, turned by 45 degrees onto an axis
    limit_case(PILOTS * 4073, PILOTS * 4073 * 4073, "clamp_on_axis");

    // W at and just past 0: 504 E against R+^2 with R = 1,008,000
    limit_case(1008000, 2016000000, "w_zero");
    limit_case(1008000, 2016000001, "w_one_step");
    limit_case(1008000, 2015999999, "w_negative");

    // R+ at and past its clamp with the energy at its maximum or wrapped to a small value
    limit_case(ROOT_MAX - 1, ENERGY_MAX, "root_below_clamp");
    limit_case(ROOT_MAX, ENERGY_MAX, "root_at_clamp");
    limit_case(ROOT_MAX + 1, ENERGY_MAX, "root_past_clamp");
    limit_case(ROOT_MAX + 1, 12345, "root_past_clamp_wrapped");
    limit_case(RE_MAX, ENERGY_MAX, "root_largest");
    limit_case(RE_MAX, 0, "root_largest_no_energy");

    // Largest R+ that leaves W positive at the largest energy
    limit_case(1471279, ENERGY_MAX, "w_positive_largest");
    limit_case(1471280, ENERGY_MAX, "w_negative_smallest");

    // R at or below 0, and no energy
    limit_case(0, 1000000, "root_zero");
    limit_case(-5000, 1000000, "root_negative");
    limit_case(-RE_MAX - 1, ENERGY_MAX, "root_most_negative");
    limit_case(0, 0, "empty");

    // Any pair of sums
    for (int index = 0; index < RANDOM_CASES; index++) begin
      re = longint'($signed(NOISE_R_W'($urandom())));
      energy = longint'($urandom());
      run_case(re, energy, index[0], "random");
    end

    $display("RESULT kd_frame_noise: %0d estimates checked, %0d at the limits", checked,
             limit_checked);
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    if (checked != PILOT_CASES + RANDOM_CASES + limit_checked) $fatal(1, "estimates missing");
    $display("TEST PASSED");
    $finish;
  end

endmodule
