// Bit-exact comparison of kd_adapt_mirror_source against its C model.
module tb_bx_mirror_source;
  import kd_pkg::*;

  import "DPI-C" function void kd_bx_mirror_set_tap(
    input int entry,
    input int tap,
    input int re,
    input int im
  );
  import "DPI-C" function int kd_bx_mirror_run_estimate();
  import "DPI-C" function void kd_bx_mirror_run_filter(input int index);
  import "DPI-C" function int kd_bx_mirror_source_tap(
    input int entry,
    input int tap,
    input int part
  );

  localparam int CYCLE = 148;
  localparam int VISIBLE = 137;  // phase from which the new source row shows
  localparam int CYCLES = 600;
  localparam int ROW_HOLD = 37;
  localparam int MAX_REPORTS = 5;

  logic                         clk;
  logic                         rst_n;
  kd_tap_t [NPOL-1:0][NTAP-1:0] row;
  kd_tap_t [NPOL-1:0][NTAP-1:0] source;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  kd_adapt_mirror_source u_mirror_source (
      .clk   (clk),
      .rst_n (rst_n),
      .row   (row),
      .source(source)
  );

  // ROWS
  function automatic kd_tap_t tap_of(real re, real im);
    kd_tap_t tap;
    tap.re = 12'($rtoi(re > 2047.0 ? 2047.0 : re < -2048.0 ? -2048.0 : re));
    tap.im = 12'($rtoi(im > 2047.0 ? 2047.0 : im < -2048.0 ? -2048.0 : im));
    return tap;
  endfunction

  function automatic kd_tap_t [NPOL-1:0][NTAP-1:0] new_row();
    kd_tap_t [NPOL-1:0][NTAP-1:0] result;
    int kind;
    real curvature;
    kind = $urandom_range(3, 0);
    curvature = (real'($urandom_range(2000, 0)) - 1000.0) / 2000.0;
    for (int entry = 0; entry < NPOL; entry++) begin
      real size;
      real offset;
      size = entry == 0 ? 600.0 + real'($urandom_range(900, 0)) : real'($urandom_range(700, 0));
      offset = real'($urandom_range(628, 0)) / 100.0;
      for (int tap = 0; tap < NTAP; tap++) begin
        real distance;
        real angle;
        real weight;
        distance = real'(tap - NTAP / 2);
        angle = curvature * distance * distance + offset;
        weight = size / (1.0 + 0.15 * distance * distance);
        case (kind)
          0: begin
            result[entry][tap].re = 12'($urandom);
            result[entry][tap].im = 12'($urandom);
          end
          1: result[entry][tap] = tap_of(weight * (real'($urandom_range(2000, 0)) - 1000.0) / 1000.0,
                                         weight * (real'($urandom_range(2000, 0)) - 1000.0) / 1000.0);
          default: result[entry][tap] = tap_of(weight * $cos(angle), weight * $sin(angle));
        endcase
      end
    end
    return result;
  endfunction

  // CHECK
  // The unit takes the row at the clock edge of phase 0 and shows the new source from phase
  // VISIBLE. The row changes and the source is compared between edges.
  initial begin
    int seed;
    int mismatches;
    int sources_compared;
    int index_next;
    int index_used;
    int indices_positive;
    int indices_negative;
    int indices_at_limit;
    kd_tap_t [NPOL-1:0][NTAP-1:0] expected;
    kd_tap_t [NPOL-1:0][NTAP-1:0] pending;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mismatches = 0;
    sources_compared = 0;
    index_next = 0;
    index_used = 0;
    indices_positive = 0;
    indices_negative = 0;
    indices_at_limit = 0;
    pending = '0;
    for (int entry = 0; entry < NPOL; entry++) begin
      for (int tap = 0; tap < NTAP; tap++) begin
        expected[entry][tap].re = entry == 0 && tap == NTAP / 2 ? 12'sd1024 : 12'sd0;
        expected[entry][tap].im = '0;
      end
    end
    row = new_row();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    for (int clock = 0; clock < CYCLES * CYCLE; clock++) begin
      int phase;
      phase = clock % CYCLE;
      @(posedge clk);
      if (phase == 0) begin
        for (int entry = 0; entry < NPOL; entry++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            kd_bx_mirror_set_tap(entry, tap, int'(row[entry][tap].re), int'(row[entry][tap].im));
          end
        end
        index_used = index_next;
        index_next = kd_bx_mirror_run_estimate();
        kd_bx_mirror_run_filter(index_used);
        for (int entry = 0; entry < NPOL; entry++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            pending[entry][tap].re = 12'(kd_bx_mirror_source_tap(entry, tap, 0));
            pending[entry][tap].im = 12'(kd_bx_mirror_source_tap(entry, tap, 1));
          end
        end
        if (index_used > 0) indices_positive++;
        if (index_used < 0) indices_negative++;
        if (index_used == 64 || index_used == -64) indices_at_limit++;
      end

      @(negedge clk);
      if (phase == VISIBLE - 1) begin
        expected = pending;
        sources_compared++;
      end
      if (source != expected) begin
        mismatches++;
        if (mismatches <= MAX_REPORTS) $display("mismatch after clock %0d (phase %0d)", clock, phase);
      end
      if ($urandom_range(ROW_HOLD - 1, 0) == 0) row = new_row();
    end

    $display("RESULT mirror_source sources=%0d mismatches=%0d positive=%0d negative=%0d at_limit=%0d",
             sources_compared, mismatches, indices_positive, indices_negative, indices_at_limit);
    if (mismatches == 0 && sources_compared == CYCLES && indices_positive >= 20
        && indices_negative >= 20 && indices_at_limit >= 2) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
