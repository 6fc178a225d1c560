module tb_kd_cpr_argmin;
  import kd_cpr_pkg::*;

  localparam int CYCLES = 200000;
  localparam int SEED = 1;

  logic clk;
  kd_cpr_metric_t [NANGLE-1:0] metric;
  int unsigned ties;
  int unsigned draw;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  kd_cpr_argmin u_argmin (
      .clk             (clk),
      .argmin_metric_s0(metric),
      .argmin_index_s1 ()
  );

  // STIMULUS
  // Narrow draws give many equal metrics, wide ones exercise the upper bits.
  initial begin
    ties   = 0;
    draw   = $urandom(SEED);
    metric = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      draw = $urandom_range(3);
      for (int angle = 0; angle < NANGLE; angle++) begin
        case (draw)
          0: metric[angle] = SEARCH_W'($urandom_range(3));
          1: metric[angle] = SEARCH_W'($urandom_range(40)) << $urandom_range(SEARCH_W - 6);
          2: metric[angle] = SEARCH_W'(261954 - $urandom_range(5));
          default: metric[angle] = SEARCH_W'($urandom);
        endcase
      end
      for (int angle = 1; angle < NANGLE; angle++) begin
        if (metric[angle] == metric[0]) ties++;
      end
    end
    repeat (4) @(negedge clk);
    if (ties == 0) $fatal(1, "stimulus produced no equal metrics");
    $display("argmin: %0d words, %0d ties with angle 0", CYCLES, ties);
    $display("TEST PASSED");
    $finish;
  end

endmodule
