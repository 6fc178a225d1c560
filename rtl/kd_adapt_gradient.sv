// Block gradient of every tap from the delayed input window and the symbol errors.
module kd_adapt_gradient
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                             clk,
    input  kd_smp_t     [   NPOL-1:0][WINDOW-1:0]            window_s37,
    input  logic signed [ALIGN_W-1:0]                        align_s37      [NPOL],
    input  kd_err_t     [   NPOL-1:0][ BLOCK-1:0]            error_s37,
    output kd_grad_t    [   NPOL-1:0][  NPOL-1:0][NTAP-1:0]  gradient_s42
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

  // STAGES 37 TO 41: ONE SLICE PER ROW SAMPLE AND ONE PER TAP
  // Each slice gets only the samples it reads, so every copy has the same body.
  for (genvar out_pol = 0; out_pol < NPOL; out_pol++) begin : g_out
    for (genvar in_pol = 0; in_pol < NPOL; in_pol++) begin : g_in
      for (genvar index = 0; index < SUB_WINDOW; index++) begin : g_sample
        // Aligner offset d moves the row start by -2 d samples.
        kd_smp_t [2*ALIGN_MAX:0] choices_s37;

        for (genvar choice = 0; choice <= 2 * ALIGN_MAX; choice++) begin : g_choice
          assign choices_s37[choice] = window_s37[in_pol][index+2*choice];
        end

        kd_adapt_gradient_sample u_sample (
            .clk            (clk),
            .window_s37     (choices_s37),
            .align_s37      (align_s37[out_pol]),
            .sample_re_s38  (row_re_s38[out_pol][in_pol][index]),
            .sample_sum_s38 (row_sum_s38[out_pol][in_pol][index]),
            .sample_diff_s38(row_diff_s38[out_pol][in_pol][index])
        );
      end

      for (genvar tap = 0; tap < NTAP; tap++) begin : g_tap
        // Symbol l meets sample 2l + 14 - t of the row.
        sample_t     [BLOCK-1:0] tap_re_s38;
        sample_sum_t [BLOCK-1:0] tap_sum_s38;
        sample_sum_t [BLOCK-1:0] tap_diff_s38;

        for (genvar lane = 0; lane < BLOCK; lane++) begin : g_lane
          assign tap_re_s38[lane]   = row_re_s38[out_pol][in_pol][2*lane+2*CENTRE-tap];
          assign tap_sum_s38[lane]  = row_sum_s38[out_pol][in_pol][2*lane+2*CENTRE-tap];
          assign tap_diff_s38[lane] = row_diff_s38[out_pol][in_pol][2*lane+2*CENTRE-tap];
        end

        kd_adapt_gradient_tap u_tap (
            .clk            (clk),
            .sample_re_s38  (tap_re_s38),
            .sample_sum_s38 (tap_sum_s38),
            .sample_diff_s38(tap_diff_s38),
            .error_s38      (error_s38[out_pol]),
            .error_sum_s38  (error_sum_s38[out_pol]),
            .gradient_s42   (gradient_s42[out_pol][in_pol][tap])
        );
      end
    end
  end

endmodule
