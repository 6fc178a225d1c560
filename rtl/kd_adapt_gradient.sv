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

  // STAGE 37: ALIGNER OFFSET AND PRE-ADDS
  // Row r reads the window from 4 - 2 d_r on, so symbol l meets sample 2l + 14 - t of its row.
  logic signed [SMP_W-1:0] row_re_s38  [NPOL][NPOL][SUB_WINDOW];
  logic signed [  SMP_W:0] row_sum_s38 [NPOL][NPOL][SUB_WINDOW];
  logic signed [  SMP_W:0] row_diff_s38[NPOL][NPOL][SUB_WINDOW];
  kd_err_t                 error_s38   [NPOL][BLOCK];
  logic signed [  ERR_W:0] error_sum_s38[NPOL][BLOCK];

  always_ff @(posedge clk) begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int index = 0; index < SUB_WINDOW; index++) begin
          kd_smp_t sample;
          case (align_s37[out_pol])
            ALIGN_W'(-2): sample = window_s37[in_pol][index+8];
            ALIGN_W'(-1): sample = window_s37[in_pol][index+6];
            ALIGN_W'(1):  sample = window_s37[in_pol][index+2];
            ALIGN_W'(2):  sample = window_s37[in_pol][index];
            default:      sample = window_s37[in_pol][index+4];
          endcase
          row_re_s38[out_pol][in_pol][index]   <= sample.re;
          row_sum_s38[out_pol][in_pol][index]  <= (SMP_W + 1)'(sample.re) + (SMP_W + 1)'(sample.im);
          row_diff_s38[out_pol][in_pol][index] <= (SMP_W + 1)'(sample.re) - (SMP_W + 1)'(sample.im);
        end
      end
      for (int lane = 0; lane < BLOCK; lane++) begin
        error_s38[out_pol][lane] <= error_s37[out_pol][lane];
        error_sum_s38[out_pol][lane] <= (ERR_W + 1)'(error_s37[out_pol][lane].re)
            + (ERR_W + 1)'(error_s37[out_pol][lane].im);
      end
    end
  end

  // STAGES 38 TO 41: ONE SLICE PER TAP
  for (genvar out_pol = 0; out_pol < NPOL; out_pol++) begin : g_out
    for (genvar in_pol = 0; in_pol < NPOL; in_pol++) begin : g_in
      for (genvar tap = 0; tap < NTAP; tap++) begin : g_tap
        logic signed [SMP_W-1:0] tap_re  [BLOCK];
        logic signed [  SMP_W:0] tap_sum [BLOCK];
        logic signed [  SMP_W:0] tap_diff[BLOCK];

        for (genvar lane = 0; lane < BLOCK; lane++) begin : g_lane
          assign tap_re[lane]   = row_re_s38[out_pol][in_pol][2*lane+2*CENTRE-tap];
          assign tap_sum[lane]  = row_sum_s38[out_pol][in_pol][2*lane+2*CENTRE-tap];
          assign tap_diff[lane] = row_diff_s38[out_pol][in_pol][2*lane+2*CENTRE-tap];
        end

        kd_adapt_gradient_tap u_tap (
            .clk            (clk),
            .sample_re_s38  (tap_re),
            .sample_sum_s38 (tap_sum),
            .sample_diff_s38(tap_diff),
            .error_s38      (error_s38[out_pol]),
            .error_sum_s38  (error_sum_s38[out_pol]),
            .gradient_s42   (gradient_s42[out_pol][in_pol][tap])
        );
      end
    end
  end

endmodule
