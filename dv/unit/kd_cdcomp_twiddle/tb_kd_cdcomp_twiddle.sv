// Unit testbench of the FFT twiddle slices at every table angle in both directions.
module tb_kd_cdcomp_twiddle;

  import kd_cdcomp_pkg::*;
  import kd_cdcomp_table_pkg::*;

  localparam int CYCLES = 20000;
  localparam int LATENCY = 2;
  localparam longint DATA_MAX = (64'sd1 <<< (DATA_W - 1)) - 1;
  localparam longint DATA_MIN = -(64'sd1 <<< (DATA_W - 1));

  logic clk = 1'b0;
  kd_cdcomp_data_t tb_twiddle_data;
  kd_cdcomp_data_t [1:0][TWIDDLE_POINTS-1:0] twiddle_tb_data;

  // DEVICES
  // Each index is built the way kd_cdcomp_fft builds it.
  for (genvar inverse = 0; inverse < 2; inverse++) begin : g_direction
    for (genvar index = 0; index < TWIDDLE_POINTS; index++) begin : g_index
      if (index % TWIDDLE_QUARTER == 0) begin : g_rotate
        kd_cdcomp_twiddle_rotate #(
            .TURNS(twiddle_turns(index, inverse[0]))
        ) u_rotate (
            .clk            (clk),
            .rotate_data_in (tb_twiddle_data),
            .rotate_data_out(twiddle_tb_data[inverse][index])
        );
      end else begin : g_multiply
        kd_cdcomp_product_t product_sum_data;

        if (!twiddle_matches(index, inverse[0])) begin : g_table_check
          $error("twiddle %0d is not a signed copy of its first-octant angle", index);
        end

        kd_cdcomp_twiddle_product #(
            .ANGLE(twiddle_angle(index))
        ) u_product (
            .clk             (clk),
            .product_data_in (tb_twiddle_data),
            .product_data_out(product_sum_data)
        );

        kd_cdcomp_twiddle_sum #(
            .SWAP           (twiddle_swap(index)),
            .COSINE_NEGATIVE(twiddle_cosine(index) < 0),
            .SINE_NEGATIVE  (twiddle_sine(index, inverse[0]) < 0)
        ) u_sum (
            .clk         (clk),
            .sum_data_in (product_sum_data),
            .sum_data_out(twiddle_tb_data[inverse][index])
        );
      end
    end
  end

  // REFERENCE
  // The exact product with the table entries of the index itself, rounded half up, or the exact
  // quarter-turn rotation, kept in DATA_W bits as the design keeps it.
  function automatic kd_cdcomp_data_t expected(input kd_cdcomp_data_t sample, input int index,
                                               input bit inverse);
    longint re;
    longint im;
    longint cosine;
    longint sine;
    longint product_re;
    longint product_im;
    re = longint'(sample.re);
    im = longint'(sample.im);
    if (index % TWIDDLE_QUARTER == 0) begin
      case ((inverse ? 4 - index / TWIDDLE_QUARTER : index / TWIDDLE_QUARTER) % 4)
        1: begin
          product_re = im;
          product_im = -re;
        end
        2: begin
          product_re = -re;
          product_im = -im;
        end
        3: begin
          product_re = -im;
          product_im = re;
        end
        default: begin
          product_re = re;
          product_im = im;
        end
      endcase
    end else begin
      cosine = longint'(twiddle_cos(8'(index)));
      sine = inverse ? longint'(twiddle_sin(8'(index))) : -longint'(twiddle_sin(8'(index)));
      product_re = (re * cosine - im * sine + (64'sd1 <<< (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;
      product_im = (re * sine + im * cosine + (64'sd1 <<< (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;
    end
    expected.re = DATA_W'(product_re);
    expected.im = DATA_W'(product_im);
  endfunction

  function automatic logic signed [DATA_W-1:0] draw(input int kind);
    case (kind)
      0: draw = DATA_W'(DATA_MAX);
      1: draw = DATA_W'(DATA_MIN);
      2: draw = DATA_W'(-1);
      default: draw = DATA_W'($urandom());
    endcase
  endfunction

  // STIMULUS AND CHECK
  initial begin
    kd_cdcomp_data_t sent[$];
    kd_cdcomp_data_t sample;
    kd_cdcomp_data_t want;
    int seed;
    int errors;
    longint checks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Corners in about one cycle of eight, random words otherwise
      tb_twiddle_data.re = draw(($urandom() % 8 == 0) ? $urandom() % 3 : 3);
      tb_twiddle_data.im = draw(($urandom() % 8 == 0) ? $urandom() % 3 : 3);
      sent.push_back(tb_twiddle_data);
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      if (sent.size() == LATENCY) begin
        sample = sent.pop_front();
        for (int inverse = 0; inverse < 2; inverse++) begin
          for (int index = 0; index < TWIDDLE_POINTS; index++) begin
            want = expected(sample, index, inverse[0]);
            checks++;
            if (twiddle_tb_data[inverse][index] !== want) begin
              errors++;
              if (errors <= 10) begin
                $display("ERROR index %0d inverse %0d: (%0d, %0d) gave (%0d, %0d), want (%0d, %0d)",
                         index, inverse, int'(sample.re), int'(sample.im),
                         int'(twiddle_tb_data[inverse][index].re),
                         int'(twiddle_tb_data[inverse][index].im), int'(want.re), int'(want.im));
              end
            end
          end
        end
      end
    end
    $display("RESULT kd_cdcomp_twiddle DATA_W=%0d checks %0d errors %0d", DATA_W, checks, errors);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "%0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
