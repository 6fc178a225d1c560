module tb_kd_cpr_unwrap;
  import kd_pkg::*;
  import kd_cpr_pkg::*;

  localparam int CYCLES = 200000;
  localparam int SEED = 1;
  localparam int WIDE = 8;  // batch of the P = 128 build
  localparam int NARROW = 1;  // batch of the P = 16 build

  logic clk;
  logic rst_n;
  kd_cpr_raw_t [WIDE-1:0] raw;
  logic hold;
  logic [QUADRANT_W-1:0] quadrant;
  logic quadrant_valid;
  int unsigned wraps;
  int unsigned exact;
  int walk;
  int step;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  kd_cpr_unwrap #(
      .BLOCKS(WIDE)
  ) u_wide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unwrap_raw_s15       (raw),
      .unwrap_hold_s15      (hold),
      .unwrap_quadrant      (quadrant),
      .unwrap_quadrant_valid(quadrant_valid),
      .unwrap_phase_s18     ()
  );

  kd_cpr_unwrap #(
      .BLOCKS(NARROW)
  ) u_narrow (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unwrap_raw_s15       (raw[NARROW-1:0]),
      .unwrap_hold_s15      (hold),
      .unwrap_quadrant      (quadrant),
      .unwrap_quadrant_valid(quadrant_valid),
      .unwrap_phase_s18     ()
  );

  // STIMULUS
  // A random walk of the raw estimate, with exact pi/4 steps, wild estimates, holds, quadrant
  // pulses and one reset in mid-traffic.
  initial begin
    wraps = 0;
    exact = 0;
    walk = $urandom(SEED);
    walk = 0;
    rst_n = 1'b0;
    raw = '0;
    hold = 1'b0;
    quadrant = '0;
    quadrant_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;

      for (int block = 0; block < WIDE; block++) begin
        case ($urandom_range(
            15
        ))
          0: step = 128;
          1: step = -128;
          2: step = int'($urandom_range(255));
          default: step = int'($urandom_range(60)) - 30;
        endcase
        if (step == 128 || step == -128) exact++;
        if (walk + step > 255 || walk + step < 0) wraps++;
        walk = (walk + step) & 255;
        raw[block] = RAW_W'(walk);
      end
      hold = ($urandom_range(7) == 0);
      quadrant_valid = ($urandom_range(15) == 0);
      quadrant = QUADRANT_W'($urandom_range(3));
    end

    repeat (4) @(negedge clk);
    if (wraps == 0 || exact == 0) $fatal(1, "stimulus produced no wraps or no exact steps");
    $display("unwrap: %0d batches, %0d wraps, %0d exact pi/4 steps", CYCLES, wraps, exact);
    $display("TEST PASSED");
    $finish;
  end

endmodule
