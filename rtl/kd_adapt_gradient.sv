// Block gradient and step of every tap from the delayed input window and the symbol errors.
module kd_adapt_gradient
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                             clk,
    input  kd_smp_t     [   NPOL-1:0][WINDOW-1:0]            window_s37,
    input  logic signed [ALIGN_W-1:0]                        align_s37      [NPOL],
    input  kd_err_t     [   NPOL-1:0][ BLOCK-1:0]            error_s37,
    input  logic        [SHIFT_W-1:0]                        mu_s42,
    output kd_grad_t    [   NPOL-1:0][  NPOL-1:0][NTAP-1:0]  delta_s43
);

  typedef logic [SMP_W-1:0] sample_t;
  typedef logic [SMP_W:0] sample_sum_t;

  // ROWS AND ERRORS
  // Row r reads the window from 4 - 2 d_r on, so symbol l meets sample 2l + 14 - t of its row.
  sample_t     [NPOL-1:0][NPOL-1:0][SUB_WINDOW-1:0] row_re_s38;
  sample_sum_t [NPOL-1:0][NPOL-1:0][SUB_WINDOW-1:0] row_sum_s38;
  sample_sum_t [NPOL-1:0][NPOL-1:0][SUB_WINDOW-1:0] row_diff_s38;
  kd_err_t     [NPOL-1:0][     BLOCK-1:0]           error_s38;
  logic        [NPOL-1:0][     BLOCK-1:0][ERR_W:0]  error_sum_s38;

  // STAGE 37: ERROR PRE-ADDS
  always_ff @(posedge clk) begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int lane = 0; lane < BLOCK; lane++) begin
        error_s38[out_pol][lane] <= error_s37[out_pol][lane];
        error_sum_s38[out_pol][lane] <= (ERR_W + 1)'(error_s37[out_pol][lane].re)
            + (ERR_W + 1)'(error_s37[out_pol][lane].im);
      end
    end
  end

  // STAGES 37 TO 42: ONE SLICE PER ROW SAMPLE AND ONE PER TAP
  for (genvar out_pol = 0; out_pol < NPOL; out_pol++) begin : g_out
    for (genvar in_pol = 0; in_pol < NPOL; in_pol++) begin : g_in
      for (genvar index = 0; index < SUB_WINDOW; index++) begin : g_sample
        kd_adapt_gradient_sample #(
            .INDEX(index)
        ) u_sample (
            .clk            (clk),
            .window_s37     (window_s37[in_pol]),
            .align_s37      (align_s37[out_pol]),
            .sample_re_s38  (row_re_s38[out_pol][in_pol][index]),
            .sample_sum_s38 (row_sum_s38[out_pol][in_pol][index]),
            .sample_diff_s38(row_diff_s38[out_pol][in_pol][index])
        );
      end

      for (genvar tap = 0; tap < NTAP; tap++) begin : g_tap
        kd_adapt_gradient_tap #(
            .TAP(tap)
        ) u_tap (
            .clk          (clk),
            .row_re_s38   (row_re_s38[out_pol][in_pol]),
            .row_sum_s38  (row_sum_s38[out_pol][in_pol]),
            .row_diff_s38 (row_diff_s38[out_pol][in_pol]),
            .error_s38    (error_s38[out_pol]),
            .error_sum_s38(error_sum_s38[out_pol]),
            .mu_s42       (mu_s42),
            .delta_s43    (delta_s43[out_pol][in_pol][tap])
        );
      end
    end
  end

endmodule
