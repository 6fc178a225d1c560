// Frequency-domain timing detector on the determinant of the 2x2 cyclic correlation.
module kd_timing_ted
  import kd_pkg::*;
  import kd_timing_pkg::*;
  import kd_timing_ted_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kd_bin_t     [    NPOL-1:0][N-1:0] ted_in_bins,
    /* verilator lint_off UNUSEDSIGNAL */  // only valid and clean are used
    input  kd_sb_t                            ted_in_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [        15:0]        ted_loop_error,       // 2**-16 of a T/2 sample
    output logic                              ted_loop_valid,
    output logic        [METRIC_W-1:0]        ted_out_metric,
    output logic                              ted_out_metric_valid
);

  // SIZES
  localparam logic [ANGLE_W-1:0] BIAS = ANGLE_W'(TED_BIAS[TED_P_INDEX]);
  localparam int WINDOW_LOG = $clog2(TED_WINDOW);
  localparam int WIDE_W = TED_CORR_W + 4;
  localparam int NORM_W = 16;  // correlation after the first normalization
  localparam int DMUL_W = 2 * NORM_W + 1;
  localparam int DET_W = DMUL_W + 2;
  localparam int VEC_W = 20;  // CORDIC input
  localparam int CORDIC_W = VEC_W + 2;
  localparam int SHIFT1_W = 5;
  localparam int SHIFT2_W = 5;
  localparam int MAG_W = CORDIC_W + 16;
  localparam int CSTAGES = CORDIC_ITER / 2;
  localparam int DEPTH = 21;  // bins to error

  typedef struct packed {
    logic signed [WIDE_W-1:0] re;
    logic signed [WIDE_W-1:0] im;
  } wide_t;

  typedef struct packed {
    logic signed [NORM_W-1:0] re;
    logic signed [NORM_W-1:0] im;
  } norm_t;

  typedef struct packed {
    logic signed [DET_W-1:0] re;
    logic signed [DET_W-1:0] im;
  } det_t;

  typedef struct packed {
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } vec_t;

  // VALID AND EXPONENTS
  // Exponents ride beside the data so the metric can be scaled back at the end.
  logic [DEPTH+TED_WINDOW-1:0] ted_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid <= '0;
    end else begin
      ted_valid <= {ted_valid[DEPTH+TED_WINDOW-2:0], ted_in_sb.valid & ted_in_sb.clean};
    end
  end

  // B1 B2 PAIR PRODUCTS
  // Bin k pairs with bin k - LAG, which wraps to the negative half of the block, and in a
  // tapered build with bin k - LAG + 1 as well.
  kd_ted_mul_t [TED_NPROD-1:0][TED_NPAIR-1:0] ted_mul_b2;

  for (genvar pair = 0; pair < TED_NPAIR; pair++) begin : g_pair
    kd_bin_t     [        NPOL-1:0]           bin;
    kd_bin_t     [TED_PAIR_TAPER:0][NPOL-1:0] lag_bins;
    kd_ted_mul_t [   TED_NPROD-1:0]           mul_b2;

    for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
      assign bin[pol] = ted_in_bins[pol][TED_PAIR_FIRST+pair];
      for (genvar step = 0; step <= TED_PAIR_TAPER; step++) begin : g_step
        assign lag_bins[step][pol] = ted_in_bins[pol][(TED_PAIR_FIRST+pair-TED_PAIR_LAG+step+N)%N];
      end
    end

    kd_timing_ted_pair u_pair (
        .clk             (clk),
        .pair_in_bin     (bin),
        .pair_in_lag_bins(lag_bins),
        .pair_out_mul_b2 (mul_b2)
    );

    for (genvar prod = 0; prod < TED_NPROD; prod++) begin : g_prod
      assign ted_mul_b2[prod][pair] = mul_b2[prod];
    end
  end

  // B3 TO B6 SUM OVER THE PAIRS
  kd_ted_corr_t [TED_NPROD-1:0] ted_corr_b6;

  for (genvar prod = 0; prod < TED_NPROD; prod++) begin : g_tree
    kd_timing_ted_tree u_tree (
        .clk             (clk),
        .rst_n           (rst_n),
        .tree_in_mul_b2  (ted_mul_b2[prod]),
        .tree_in_clean_b5(ted_valid[4]),
        .tree_out_corr_b6(ted_corr_b6[prod])
    );
  end

  // B7 B8 SLIDING SUM OVER TED_WINDOW BLOCKS
  // The running sum is exact, so a block leaves it exactly TED_WINDOW clocks after it entered.
  kd_ted_corr_t [TED_WINDOW-1:0][TED_NPROD-1:0] ted_corr_hist;
  kd_ted_corr_t [TED_NPROD-1:0] ted_diff_b7;
  wide_t [TED_NPROD-1:0] ted_sum;
  wide_t [TED_NPROD-1:0] ted_corr_b8;
  logic [WIDE_W-2:0] ted_corr_bits;
  logic [WIDE_W-2:0] ted_corr_bits_b8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_corr_hist <= '0;
      ted_diff_b7   <= '0;
    end else begin
      ted_corr_hist[0] <= ted_corr_b6;
      for (int block = 1; block < TED_WINDOW; block++) begin
        ted_corr_hist[block] <= ted_corr_hist[block-1];
      end
      for (int prod = 0; prod < TED_NPROD; prod++) begin
        ted_diff_b7[prod].re <= ted_corr_b6[prod].re - ted_corr_hist[TED_WINDOW-1][prod].re;
        ted_diff_b7[prod].im <= ted_corr_b6[prod].im - ted_corr_hist[TED_WINDOW-1][prod].im;
      end
    end
  end

  always_comb begin
    ted_corr_bits = '0;
    for (int prod = 0; prod < TED_NPROD; prod++) begin
      ted_sum[prod].re = ted_corr_b8[prod].re + WIDE_W'(ted_diff_b7[prod].re);
      ted_sum[prod].im = ted_corr_b8[prod].im + WIDE_W'(ted_diff_b7[prod].im);
      ted_corr_bits = ted_corr_bits | fold_wide(ted_sum[prod].re) | fold_wide(ted_sum[prod].im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_corr_b8      <= '0;
      ted_corr_bits_b8 <= '0;
    end else begin
      ted_corr_b8      <= ted_sum;
      ted_corr_bits_b8 <= ted_corr_bits;
    end
  end

  // B9 FIRST NORMALIZATION
  // Right shift only, so the largest component fits NORM_W bits.
  logic  [ SHIFT1_W-1:0] ted_shift1;
  logic  [ SHIFT1_W-1:0] ted_shift1_b9;
  norm_t [TED_NPROD-1:0] ted_norm_b9;

  always_comb begin
    ted_shift1 = '0;
    for (int bit_index = NORM_W - 1; bit_index < WIDE_W - 1; bit_index++) begin
      if (ted_corr_bits_b8[bit_index]) begin
        ted_shift1 = SHIFT1_W'(bit_index - NORM_W + 2);
      end
    end
  end

  always_ff @(posedge clk) begin
    ted_shift1_b9 <= ted_shift1;
    for (int prod = 0; prod < TED_NPROD; prod++) begin
      ted_norm_b9[prod].re <= NORM_W'(ted_corr_b8[prod].re >>> ted_shift1);
      ted_norm_b9[prod].im <= NORM_W'(ted_corr_b8[prod].im >>> ted_shift1);
    end
  end

  // B10 DETERMINANT PRE-ADD
  // Term 0 is XX* times YY*, term 1 is XY* times YX*.
  typedef struct packed {
    logic signed [NORM_W-1:0] a;
    logic signed [NORM_W-1:0] b;
    logic signed [NORM_W-1:0] c;
    logic signed [NORM_W:0]   a_plus_b;
    logic signed [NORM_W:0]   d_minus_c;
    logic signed [NORM_W:0]   c_plus_d;
  } det_pre_t;

  det_pre_t [         1:0] ted_det_pre_b10;
  logic     [SHIFT1_W-1:0] ted_shift1_b10;

  always_ff @(posedge clk) begin
    ted_shift1_b10 <= ted_shift1_b9;
    for (int term = 0; term < 2; term++) begin
      ted_det_pre_b10[term].a <= ted_norm_b9[term].re;
      ted_det_pre_b10[term].b <= ted_norm_b9[term].im;
      ted_det_pre_b10[term].c <= ted_norm_b9[3-term].re;
      ted_det_pre_b10[term].a_plus_b <= (NORM_W+1)'(ted_norm_b9[term].re)
          + (NORM_W+1)'(ted_norm_b9[term].im);
      ted_det_pre_b10[term].d_minus_c <= (NORM_W+1)'(ted_norm_b9[3-term].im)
          - (NORM_W+1)'(ted_norm_b9[3-term].re);
      ted_det_pre_b10[term].c_plus_d <= (NORM_W+1)'(ted_norm_b9[3-term].re)
          + (NORM_W+1)'(ted_norm_b9[3-term].im);
    end
  end

  // B11 DETERMINANT MULTIPLY
  logic [         1:0][2:0][DMUL_W-1:0] ted_det_mul_b11;
  logic [SHIFT1_W-1:0]                  ted_shift1_b11;

  always_ff @(posedge clk) begin
    ted_shift1_b11 <= ted_shift1_b10;
    for (int term = 0; term < 2; term++) begin
      ted_det_mul_b11[term][0] <= DMUL_W'(ted_det_pre_b10[term].c) * DMUL_W'(ted_det_pre_b10[term].a_plus_b);
      ted_det_mul_b11[term][1] <= DMUL_W'(ted_det_pre_b10[term].a) * DMUL_W'(ted_det_pre_b10[term].d_minus_c);
      ted_det_mul_b11[term][2] <= DMUL_W'(ted_det_pre_b10[term].b) * DMUL_W'(ted_det_pre_b10[term].c_plus_d);
    end
  end

  // B12 DETERMINANT POST-ADD
  det_t [         1:0] ted_det_term_b12;
  logic [SHIFT1_W-1:0] ted_shift1_b12;

  always_ff @(posedge clk) begin
    ted_shift1_b12 <= ted_shift1_b11;
    for (int term = 0; term < 2; term++) begin
      ted_det_term_b12[term].re <= DET_W'($signed(
          ted_det_mul_b11[term][0]
      )) - DET_W'($signed(
          ted_det_mul_b11[term][2]
      ));
      ted_det_term_b12[term].im <= DET_W'($signed(
          ted_det_mul_b11[term][0]
      )) + DET_W'($signed(
          ted_det_mul_b11[term][1]
      ));
    end
  end

  // B13 DETERMINANT
  det_t                ted_det;
  det_t                ted_det_b13;
  logic [   DET_W-2:0] ted_det_bits_b13;
  logic [SHIFT1_W-1:0] ted_shift1_b13;

  always_comb begin
    ted_det.re = ted_det_term_b12[0].re - ted_det_term_b12[1].re;
    ted_det.im = ted_det_term_b12[0].im - ted_det_term_b12[1].im;
  end

  always_ff @(posedge clk) begin
    ted_shift1_b13   <= ted_shift1_b12;
    ted_det_b13      <= ted_det;
    ted_det_bits_b13 <= fold_det(ted_det.re) | fold_det(ted_det.im);
  end

  // B14 SECOND NORMALIZATION AND PRE-ROTATION
  // The left half-plane is rotated by 90 degrees with a one's complement, which costs one LSB.
  logic        [       SHIFT2_W-1:0] ted_shift2;
  logic signed [          VEC_W-1:0] ted_vec_re;
  logic signed [          VEC_W-1:0] ted_vec_im;
  vec_t                              ted_vec;
  vec_t                              ted_vec_b14;
  logic        [SHIFT1_W+SHIFT2_W:0] ted_exp_b14;
  logic                              ted_zero_b14;

  always_comb begin
    ted_shift2 = '0;
    for (int bit_index = VEC_W - 1; bit_index < DET_W - 1; bit_index++) begin
      if (ted_det_bits_b13[bit_index]) begin
        ted_shift2 = SHIFT2_W'(bit_index - VEC_W + 2);
      end
    end
    ted_vec_re = VEC_W'(ted_det_b13.re >>> ted_shift2);
    ted_vec_im = VEC_W'(ted_det_b13.im >>> ted_shift2);
    if (!ted_vec_re[VEC_W-1]) begin
      ted_vec.x = CORDIC_W'(ted_vec_re);
      ted_vec.y = CORDIC_W'(ted_vec_im);
      ted_vec.z = '0;
    end else if (!ted_vec_im[VEC_W-1]) begin
      ted_vec.x = CORDIC_W'(ted_vec_im);
      ted_vec.y = CORDIC_W'(~ted_vec_re);
      ted_vec.z = ANGLE_W'(1 << (ANGLE_W - 2));
    end else begin
      ted_vec.x = CORDIC_W'(~ted_vec_im);
      ted_vec.y = CORDIC_W'(ted_vec_re);
      ted_vec.z = ANGLE_W'(3 << (ANGLE_W - 2));
    end
  end

  always_ff @(posedge clk) begin
    ted_vec_b14 <= ted_vec;
    ted_exp_b14  <= (SHIFT1_W + SHIFT2_W + 1)'(2 * ted_shift1_b13) + (SHIFT1_W + SHIFT2_W + 1)'(ted_shift2);
    ted_zero_b14 <= ~|ted_det_bits_b13;
  end

  // B15-B20 CORDIC, TWO ITERATIONS PER STAGE
  vec_t [CSTAGES:0]                      ted_cordic;
  logic [CSTAGES:0][SHIFT1_W+SHIFT2_W:0] ted_cordic_exp;
  logic [CSTAGES:0]                      ted_cordic_zero;

  assign ted_cordic[0]      = ted_vec_b14;
  assign ted_cordic_exp[0]  = ted_exp_b14;
  assign ted_cordic_zero[0] = ted_zero_b14;

  for (genvar stage = 0; stage < CSTAGES; stage++) begin : g_cordic
    vec_t mid;
    vec_t last;

    always_comb begin
      mid  = rotate(ted_cordic[stage], 2 * stage);
      last = rotate(mid, 2 * stage + 1);
    end

    always_ff @(posedge clk) begin
      ted_cordic[stage+1]      <= last;
      ted_cordic_exp[stage+1]  <= ted_cordic_exp[stage];
      ted_cordic_zero[stage+1] <= ted_cordic_zero[stage];
    end
  end

  // B21 ERROR AND MAGNITUDE
  // The error is the determinant angle less the pairing bias, in 2**-16 of a T/2 sample.
  logic        [        ANGLE_W-1:0] ted_angle;
  logic signed [               15:0] ted_error_b21;
  logic        [          MAG_W-1:0] ted_mag_b21;
  logic        [SHIFT1_W+SHIFT2_W:0] ted_exp_b21;

  assign ted_angle = ted_cordic[CSTAGES].z - BIAS;

  always_ff @(posedge clk) begin
    ted_error_b21 <= ted_cordic_zero[CSTAGES] ? '0 : 16'(signed'(ted_angle) >>> (ANGLE_W - 16));
    ted_mag_b21   <= MAG_W'(unsigned'(ted_cordic[CSTAGES].x)) * MAG_W'(CORDIC_MAG_SCALE);
    ted_exp_b21   <= ted_cordic_exp[CSTAGES];
  end

  // B22 METRIC AND CONFIDENCE
  // The metric is |det| / 2**16, saturated, after undoing both normalizations. A window whose
  // metric falls under half its running mean has an unreliable angle, so its error is
  // not handed to the loop.
  localparam int SPREAD_W = MAG_W + 48;
  localparam int MEAN_SHIFT = 4;

  logic [           SPREAD_W-1:0] ted_wide;
  logic [           METRIC_W-1:0] ted_metric;
  logic [METRIC_W+MEAN_SHIFT-1:0] ted_metric_sum;
  logic [           METRIC_W-1:0] ted_metric_mean;
  logic                           ted_weak_b22;
  logic                           ted_window_clean;

  assign ted_window_clean = &ted_valid[DEPTH+TED_WINDOW-1:DEPTH];
  assign ted_metric_mean  = METRIC_W'(ted_metric_sum >> MEAN_SHIFT);

  always_comb begin
    ted_wide   = SPREAD_W'(ted_mag_b21 + MAG_W'(1 << 15));
    ted_wide   = ((ted_wide >> 16) << ted_exp_b21) >> (16 + 2 * WINDOW_LOG);
    ted_metric = (|ted_wide[SPREAD_W-1:METRIC_W]) ? '1 : ted_wide[METRIC_W-1:0];
  end

  always_ff @(posedge clk) begin
    ted_out_metric <= ted_metric;
    ted_loop_error <= ted_error_b21;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_weak_b22   <= 1'b0;
      ted_metric_sum <= '0;
    end else begin
      ted_weak_b22 <= ted_metric < (ted_metric_mean >> 1);
      if (&ted_valid[DEPTH+TED_WINDOW-2:DEPTH-1]) begin
        ted_metric_sum <= ted_metric_sum - (METRIC_W + MEAN_SHIFT)'(ted_metric_mean)
            + (METRIC_W + MEAN_SHIFT)'(ted_metric);
      end
    end
  end

  assign ted_out_metric_valid = ted_window_clean;
  assign ted_loop_valid       = ted_window_clean & ~ted_weak_b22;

  // HELPERS
  function automatic logic [WIDE_W-2:0] fold_wide(input logic signed [WIDE_W-1:0] value);
    return value[WIDE_W-2:0] ^ {(WIDE_W - 1) {value[WIDE_W-1]}};
  endfunction

  function automatic logic [DET_W-2:0] fold_det(input logic signed [DET_W-1:0] value);
    return value[DET_W-2:0] ^ {(DET_W - 1) {value[DET_W-1]}};
  endfunction

  function automatic vec_t rotate(input vec_t value, input int step);
    vec_t result;
    if (!value.y[CORDIC_W-1]) begin
      result.x = value.x + (value.y >>> step);
      result.y = value.y - (value.x >>> step);
      result.z = value.z + ANGLE_W'(CORDIC_ATAN[step]);
    end else begin
      result.x = value.x - (value.y >>> step);
      result.y = value.y + (value.x >>> step);
      result.z = value.z - ANGLE_W'(CORDIC_ATAN[step]);
    end
    return result;
  endfunction

endmodule
