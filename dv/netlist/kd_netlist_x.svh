  // CLOCK AND RESET
  // Every register of the netlist starts at X. rst_n is low from time 0 and the clock runs
  // through the reset, so registers without a reset can load known values from idle inputs. The
  // reset synchronizer guarantees a unit only two rising edges in reset, and the test gives it
  // no more.
  localparam int HALF_PERIOD_PS = 1302;
  localparam int RESET_CLOCKS = 2;
  localparam int IDLE_CLOCKS = 64;

  logic clk;
  // The netlist resets asynchronously, and the checks below sample the same reset on the clock.
  // verilator lint_off SYNCASYNCNET
  logic rst_n = 1'b0;
  // verilator lint_on SYNCASYNCNET
  int   errors = 0;
  int   checks = 0;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  // Outputs are checked in the middle of every clock after the release.
  always @(negedge clk) begin
    if (rst_n) check_outputs("after reset");
  end

  // SEQUENCE
  initial begin
    repeat (RESET_CLOCKS) @(posedge clk);
    @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;
    repeat (IDLE_CLOCKS) @(posedge clk);
    exercise();
    @(negedge clk);
    $display("RESULT netlist_x %0d checks, %0d unknown", checks, errors);
    if (errors != 0 || checks < IDLE_CLOCKS) $fatal(1, "control output unknown");
    $display("TEST PASSED");
    $finish;
  end
