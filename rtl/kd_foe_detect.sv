// Fourth-power differential-phase estimate of the residual frequency offset.
module kd_foe_detect
  import kd_pkg::*;
  import kd_foe_table_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  kd_sym_t     [ NPOL-1:0][P-1:0] detect_symbol_e0,
    input  logic                           detect_clean_e0,
    output logic signed [NCO_W-3:0]        detect_error_e17,  // NCO steps per symbol
    output logic                           detect_valid_e17
);

  localparam int ERROR_W = NCO_W - 2;
  localparam int NTERM = NPOL * BLOCK;
  localparam int NGROUP = NTERM / 4;
  localparam int DIFF_W = 2 * SYM_W + 1;  // exact z(k) conj(z(k-1))
  localparam int CLIP_W = 12;  // x and y clip, independent of the symbol word
  localparam int PAIR_W = CLIP_W + 1;
  localparam int SQUARE_W = 2 * PAIR_W;
  localparam int WIDE_W = (DIFF_W > SQUARE_W) ? DIFF_W : SQUARE_W;  // input of a clip
  localparam int TERM_W = 17;
  localparam int GROUP_W = TERM_W + 2;
  localparam int HALF_W = TERM_W + 4;
  localparam int SUM_W = TERM_W + 5;
  localparam int COORD_W = 25;
  localparam int CORDIC_STAGES = FOE_CORDIC_STEPS / 2;
  localparam int LAST = 17;  // estimator stages

  typedef logic signed [CLIP_W-1:0] clip_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [NCO_W-1:0] angle_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] re;
    logic signed [DIFF_W-1:0] im;
  } diff_t;

  typedef struct packed {
    clip_t re;
    clip_t im;
    pair_t sum;  // re + im
    pair_t difference;  // re - im
  } operand_t;

  typedef struct packed {
    square_t re;  // re^2 - im^2
    square_t im;  // re * im, half the imaginary part
  } power_t;

  // Floor division by a power of two, then clip to 12 bits.
  function automatic clip_t scale_clip(input logic signed [WIDE_W-1:0] value, input int shift);
    logic signed [WIDE_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > WIDE_W'(2 ** (CLIP_W - 1) - 1)) begin
      return clip_t'(2 ** (CLIP_W - 1) - 1);
    end else if (shifted < -WIDE_W'(2 ** (CLIP_W - 1))) begin
      return clip_t'(-(2 ** (CLIP_W - 1)));
    end
    return clip_t'(shifted);
  endfunction

  function automatic operand_t pre_add(input clip_t re, input clip_t im);
    operand_t result;
    result.re = re;
    result.im = im;
    result.sum = PAIR_W'(re) + PAIR_W'(im);
    result.difference = PAIR_W'(re) - PAIR_W'(im);
    return result;
  endfunction

  function automatic power_t square(input operand_t x);
    power_t result;
    result.re = square_t'(x.sum) * square_t'(x.difference);
    result.im = square_t'(x.re) * square_t'(x.im);
    return result;
  endfunction

  // ELIGIBLE WORDS
  // Lane 0 is differenced against the last lane of the word before, so both must be clean.
  logic [LAST:1] valid_e;
  logic clean_previous;
  kd_sym_t [NPOL-1:0] symbol_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_previous <= 1'b0;
      valid_e        <= '0;
    end else begin
      clean_previous <= detect_clean_e0;
      valid_e        <= {valid_e[LAST-1:1], detect_clean_e0 && clean_previous};
    end
  end

  // STAGE 1: DIFFERENTIAL PRODUCTS
  diff_t [NTERM-1:0] diff_e1;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      symbol_previous[pol] <= detect_symbol_e0[pol][P-1];
      for (int lane = 0; lane < BLOCK; lane++) begin
        automatic kd_sym_t current = detect_symbol_e0[pol][lane];
        automatic kd_sym_t earlier;
        earlier = (lane == 0) ? symbol_previous[pol] : detect_symbol_e0[pol][(lane+P-1)%P];
        diff_e1[BLOCK*pol+lane].re <= DIFF_W'(current.re) * DIFF_W'(earlier.re) +
            DIFF_W'(current.im) * DIFF_W'(earlier.im);
        diff_e1[BLOCK*pol+lane].im <= DIFF_W'(current.im) * DIFF_W'(earlier.re) -
            DIFF_W'(current.re) * DIFF_W'(earlier.im);
      end
    end
  end

  // STAGE 2: SCALE AND PRE-ADD
  operand_t [NTERM-1:0] first_e2;

  always_ff @(posedge clk) begin
    for (int term = 0; term < NTERM; term++) begin
      first_e2[term] <= pre_add(scale_clip(WIDE_W'(diff_e1[term].re), 10),
                                scale_clip(WIDE_W'(diff_e1[term].im), 10));
    end
  end

  // STAGE 3: SQUARE
  power_t [NTERM-1:0] square_e3;

  always_ff @(posedge clk) begin
    for (int term = 0; term < NTERM; term++) begin
      square_e3[term] <= square(first_e2[term]);
    end
  end

  // STAGE 4: SCALE AND PRE-ADD
  // The imaginary part is twice the product, so it is scaled by one bit less.
  operand_t [NTERM-1:0] second_e4;

  always_ff @(posedge clk) begin
    for (int term = 0; term < NTERM; term++) begin
      second_e4[term] <=
          pre_add(scale_clip(WIDE_W'(square_e3[term].re), 11),
                  scale_clip(WIDE_W'(square_e3[term].im), 10));
    end
  end

  // STAGE 5: SQUARE AGAIN
  power_t [NTERM-1:0] fourth_e5;

  always_ff @(posedge clk) begin
    for (int term = 0; term < NTERM; term++) begin
      fourth_e5[term] <= square(second_e4[term]);
    end
  end

  // STAGES 6 TO 8: SUM OF ALL TERMS
  term_t [NTERM-1:0] term_re;
  term_t [NTERM-1:0] term_im;
  group_t [NGROUP-1:0] group_re_e6;
  group_t [NGROUP-1:0] group_im_e6;
  half_t [1:0] half_re_e7;
  half_t [1:0] half_im_e7;
  logic signed [SUM_W-1:0] sum_re_e8;
  logic signed [SUM_W-1:0] sum_im_e8;

  // Rounded, because a floor here leaves a bias of about -2e-3 rad per symbol on the estimate.
  always_comb begin
    for (int term = 0; term < NTERM; term++) begin
      term_re[term] = TERM_W'(fourth_e5[term].re >>> 8) + TERM_W'(fourth_e5[term].re[7]);
      term_im[term] = TERM_W'(fourth_e5[term].im >>> 7) + TERM_W'(fourth_e5[term].im[6]);
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < NGROUP; group++) begin
      group_re_e6[group] <= (GROUP_W'(term_re[4*group]) + GROUP_W'(term_re[4*group+1])) +
          (GROUP_W'(term_re[4*group+2]) + GROUP_W'(term_re[4*group+3]));
      group_im_e6[group] <= (GROUP_W'(term_im[4*group]) + GROUP_W'(term_im[4*group+1])) +
          (GROUP_W'(term_im[4*group+2]) + GROUP_W'(term_im[4*group+3]));
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      half_re_e7[half] <= (HALF_W'(group_re_e6[4*half]) + HALF_W'(group_re_e6[4*half+1])) +
          (HALF_W'(group_re_e6[4*half+2]) + HALF_W'(group_re_e6[4*half+3]));
      half_im_e7[half] <= (HALF_W'(group_im_e6[4*half]) + HALF_W'(group_im_e6[4*half+1])) +
          (HALF_W'(group_im_e6[4*half+2]) + HALF_W'(group_im_e6[4*half+3]));
    end
  end

  always_ff @(posedge clk) begin
    sum_re_e8 <= SUM_W'(half_re_e7[0]) + SUM_W'(half_re_e7[1]);
    sum_im_e8 <= SUM_W'(half_im_e7[0]) + SUM_W'(half_im_e7[1]);
  end

  // STAGE 9: HALF-PLANE TURN
  // The final coordinates are left over, only the angle is used.
  /* verilator lint_off UNUSEDSIGNAL */
  coord_t [CORDIC_STAGES:0] x_stage;
  coord_t [CORDIC_STAGES:0] y_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  angle_t [CORDIC_STAGES:0] angle_stage;

  always_ff @(posedge clk) begin
    if (sum_re_e8 < 0) begin
      x_stage[0]     <= -COORD_W'(sum_re_e8);
      y_stage[0]     <= -COORD_W'(sum_im_e8);
      angle_stage[0] <= angle_t'(1) << (NCO_W - 1);
    end else begin
      x_stage[0]     <= COORD_W'(sum_re_e8);
      y_stage[0]     <= COORD_W'(sum_im_e8);
      angle_stage[0] <= '0;
    end
  end

  // STAGES 10 TO 17: CORDIC, TWO STEPS EACH
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_cordic
    kd_frame_cordic_stage #(
        .COORD_W   (COORD_W),
        .FIRST_STEP(2 * stage),
        .ATAN      ({FOE_ATAN[2*stage+1], FOE_ATAN[2*stage]})
    ) u_stage (
        .clk            (clk),
        .stage_x_in     (x_stage[stage]),
        .stage_y_in     (y_stage[stage]),
        .stage_angle_in (angle_stage[stage]),
        .stage_x_out    (x_stage[stage+1]),
        .stage_y_out    (y_stage[stage+1]),
        .stage_angle_out(angle_stage[stage+1])
    );
  end

  // ESTIMATE
  // The angle is four times the phase step per symbol.
  assign detect_error_e17 = ERROR_W'($signed(angle_stage[CORDIC_STAGES]) >>> 2);
  assign detect_valid_e17 = valid_e[LAST];

endmodule
