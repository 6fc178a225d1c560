// Noise variance, LLR scale and SNR of one polarization from the known-symbol sums.
module kd_frame_noise
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        frame_noise_start,   // one clock
    input logic signed [NOISE_R_W-1:0] frame_noise_re,
    input logic        [NOISE_E_W-1:0] frame_noise_energy,
    input logic                        frame_noise_qam,

    output logic               noise_frame_done,   // one clock
    output logic [SCALE_W-1:0] noise_frame_scale,
    output logic [  SNR_W-1:0] noise_frame_snr
);

  localparam int HALF_W = 11;
  localparam int ROOT_W = 2 * HALF_W - 1;  // R+ stays under 2^21
  localparam int WIDE_W = MANT_W + RECIP_W;
  localparam int SHIFT_W = EXP_W + 2;
  localparam int RATIO_W = WIDE_W - 15;
  localparam int STAGES = 17;
  localparam int QAM_STAGES = 14;
  localparam logic [SCALE_W-1:0] FULL = '1;

  logic [STAGES-1:0] valid_pipe;
  logic [QAM_STAGES-1:0] qam_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      qam_pipe   <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], frame_noise_start};
      qam_pipe   <= {qam_pipe[QAM_STAGES-2:0], frame_noise_qam};
    end
  end

  // SQUARE OF R+ AND 504 E
  // R+^2 is exact, from three products of 11-bit halves. 504 is twice the 252 pilots.
  logic [    ROOT_W-1:0] root;
  logic [2*HALF_W-3:0] high_high_s1;
  logic [2*HALF_W-2:0] high_low_s1;
  logic [2*HALF_W-1:0] low_low_s1;
  logic [   NOISE_W-1:0] energy_s1;

  always_comb begin
    if (frame_noise_re < 0) begin
      root = '0;
    end else if (frame_noise_re >= 2 ** ROOT_W) begin
      root = '1;
    end else begin
      root = ROOT_W'(frame_noise_re);
    end
  end

  always_ff @(posedge clk) begin
    logic [HALF_W-2:0] high;
    logic [HALF_W-1:0] low;
    high = root[ROOT_W-1:HALF_W];
    low  = root[HALF_W-1:0];
    high_high_s1 <= high * high;
    high_low_s1  <= high * low;
    low_low_s1   <= low * low;
    energy_s1    <= (NOISE_W'(frame_noise_energy) << 9) - (NOISE_W'(frame_noise_energy) << 3);
  end

  logic [NOISE_W-1:0] square_s2;
  logic [NOISE_W-1:0] energy_s2;

  always_ff @(posedge clk) begin
    square_s2 <= {high_high_s1, low_low_s1} + (NOISE_W'(high_low_s1) << (HALF_W + 1));
    energy_s2 <= energy_s1;
  end

  // W
  // W is clamped at 0 rather than wrapped. Sums of one superframe never make it negative, but a
  // window that runs past its superframe can wrap the 32-bit energy while R+ sits at its clamp.
  logic [NOISE_W-1:0] noise_s3;
  logic [NOISE_W-1:0] square_s3;

  always_ff @(posedge clk) begin
    noise_s3  <= energy_s2 > square_s2 ? energy_s2 - square_s2 : '0;
    square_s3 <= square_s2;
  end

  // NORMALIZATION, TWO STAGES
  logic [MANT_W-1:0] noise_mantissa_s5;
  logic [ EXP_W-1:0] noise_exponent_s5;
  logic              noise_zero_s5;
  logic [MANT_W-1:0] square_mantissa_s5;
  logic [ EXP_W-1:0] square_exponent_s5;
  logic              square_zero_s5;

  kd_frame_normalize u_normalize_noise (
      .clk               (clk),
      .normalize_in      (noise_s3),
      .normalize_mantissa(noise_mantissa_s5),
      .normalize_exponent(noise_exponent_s5),
      .normalize_zero    (noise_zero_s5)
  );

  kd_frame_normalize u_normalize_square (
      .clk               (clk),
      .normalize_in      (square_s3),
      .normalize_mantissa(square_mantissa_s5),
      .normalize_exponent(square_exponent_s5),
      .normalize_zero    (square_zero_s5)
  );

  // RECIPROCAL
  // Seed from the top four fraction bits, then two Newton steps y (2 - m y), three stages each.
  typedef struct packed {
    logic [EXP_W-1:0] noise_exponent;
    logic             noise_zero;
    logic [EXP_W-1:0] square_exponent;
    logic             square_zero;
  } exponents_t;

  typedef struct packed {
    logic [MANT_W-1:0] noise_mantissa;
    logic [MANT_W-1:0] square_mantissa;
    exponents_t        exponents;
  } operands_t;

  localparam int NEWTON_STAGES = 7;
  operands_t [NEWTON_STAGES-1:0] operands_pipe;  // stages 6 to 12

  always_ff @(posedge clk) begin
    operands_pipe <= {
      operands_pipe[NEWTON_STAGES-2:0],
      operands_t'({
        noise_mantissa_s5,
        square_mantissa_s5,
        noise_exponent_s5,
        noise_zero_s5,
        square_exponent_s5,
        square_zero_s5
      })
    };
  end

  logic [RECIP_W-1:0] recip_s6;

  always_ff @(posedge clk) begin
    recip_s6 <= RECIP_SEED[noise_mantissa_s5[MANT_W-2-:4]];
  end

  logic [WIDE_W-1:0] check_s7;
  logic [  RECIP_W-1:0] recip_s7;
  logic [  RECIP_W-1:0] step_s8;
  logic [  RECIP_W-1:0] recip_s8;
  logic [  RECIP_W-1:0] recip_s9;
  logic [WIDE_W-1:0] check_s10;
  logic [  RECIP_W-1:0] recip_s10;
  logic [  RECIP_W-1:0] step_s11;
  logic [  RECIP_W-1:0] recip_s11;
  logic [  RECIP_W-1:0] recip_s12;

  // The mantissa is truncated, so its reciprocal can lie up to 2^-15 above that of W (relative).
  // The second step takes 2^-14 off its factor, so both results stay below their formulas at a
  // cost of 6e-5.
  localparam logic [WIDE_W:0] NEWTON_MARGIN = (WIDE_W + 1)'(1) << (WIDE_W - 16);

  function automatic logic [RECIP_W-1:0] newton_step(input logic [WIDE_W-1:0] check,
                                                    input logic [WIDE_W:0] margin);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W:0] step;  // the low bits are truncated away
    /* verilator lint_on UNUSEDSIGNAL */
    step = ((WIDE_W + 1)'(1) << (WIDE_W - 1)) - margin - (WIDE_W + 1)'(check);
    return step[WIDE_W-2-:RECIP_W];
  endfunction

  function automatic logic [RECIP_W-1:0] newton_product(input logic [RECIP_W-1:0] recip,
                                                       input logic [RECIP_W-1:0] step);
    logic [2*RECIP_W-1:0] product;
    product = (2 * RECIP_W)'(recip) * (2 * RECIP_W)'(step);
    return RECIP_W'(product >> (RECIP_W - 1));
  endfunction

  always_ff @(posedge clk) begin
    check_s7  <= WIDE_W'(operands_pipe[0].noise_mantissa) * WIDE_W'(recip_s6);
    recip_s7  <= recip_s6;
    step_s8   <= newton_step(check_s7, '0);
    recip_s8  <= recip_s7;
    recip_s9  <= newton_product(recip_s8, step_s8);
    check_s10 <= WIDE_W'(operands_pipe[3].noise_mantissa) * WIDE_W'(recip_s9);
    recip_s10 <= recip_s9;
    step_s11  <= newton_step(check_s10, NEWTON_MARGIN);
    recip_s11 <= recip_s10;
    recip_s12 <= newton_product(recip_s11, step_s11);
  end

  // PRODUCTS
  exponents_t                exponents_s13;
  logic      [WIDE_W-1:0] scale_product_s13;
  logic      [WIDE_W-1:0] ratio_product_s13;

  always_ff @(posedge clk) begin
    exponents_s13     <= operands_pipe[NEWTON_STAGES-1].exponents;
    scale_product_s13 <= WIDE_W'(recip_s12) * WIDE_W'(SCALE_FACTOR);
    ratio_product_s13 <= WIDE_W'(operands_pipe[NEWTON_STAGES-1].square_mantissa)
        * WIDE_W'(recip_s12);
  end

  // SCALE
  // scale = L * recip * 15876 * 2^(10 - e), L = 2 in 16QAM
  logic signed [  SHIFT_W-1:0] scale_shift;
  logic        [WIDE_W-1:0] scale_s14;
  logic                        scale_full_s14;
  logic        [SCALE_W-1:0] scale_s15;

  assign scale_shift = SHIFT_W'(exponents_s13.noise_exponent) - SHIFT_W'(10)
      - SHIFT_W'(qam_pipe[12]);

  always_ff @(posedge clk) begin
    scale_s14      <= scale_product_s13 >> scale_shift[SHIFT_W-2:0];
    scale_full_s14 <= scale_shift < 0 || exponents_s13.noise_zero;
    if (scale_full_s14 || scale_s14 > WIDE_W'(FULL)) begin
      scale_s15 <= FULL;
    end else begin
      scale_s15 <= SCALE_W'(scale_s14);
    end
  end

  // SNR
  // snr = F * ratio * 2^(e_square - e_noise - 11) in 10.6, F = 5/9 in 16QAM
  logic        [  RATIO_W-1:0] ratio_s14;
  exponents_t                  exponents_s14;
  logic        [  RATIO_W-1:0] ratio_s15;
  exponents_t                  exponents_s15;
  logic signed [  SHIFT_W-1:0] snr_shift;
  logic        [  RATIO_W-1:0] snr_s16;
  logic                        snr_full_s16;
  logic                        snr_zero_s16;
  logic        [SCALE_W-1:0] snr_s17;
  logic        [SCALE_W-1:0] scale_s16;
  logic        [SCALE_W-1:0] scale_s17;

  assign snr_shift = SHIFT_W'(exponents_s15.noise_exponent) + SHIFT_W'(11)
      - SHIFT_W'(exponents_s15.square_exponent);

  always_ff @(posedge clk) begin
    logic [RATIO_W+15:0] weighted;
    ratio_s14    <= RATIO_W'(ratio_product_s13 >> 15);
    exponents_s14 <= exponents_s13;
    weighted = (RATIO_W + 16)'(ratio_s14) * (RATIO_W + 16)'(SNR_QAM_FACTOR);
    ratio_s15    <= qam_pipe[13] ? RATIO_W'(weighted >> 16) : ratio_s14;
    exponents_s15 <= exponents_s14;
    snr_s16      <= ratio_s15 >> snr_shift[SHIFT_W-2:0];
    snr_full_s16 <= snr_shift < 0 || exponents_s15.noise_zero;
    snr_zero_s16 <= exponents_s15.square_zero;
    if (snr_full_s16) begin
      snr_s17 <= FULL;
    end else if (snr_zero_s16) begin
      snr_s17 <= '0;
    end else if (snr_s16 > RATIO_W'(FULL)) begin
      snr_s17 <= FULL;
    end else begin
      snr_s17 <= SCALE_W'(snr_s16);
    end
    scale_s16 <= scale_s15;
    scale_s17 <= scale_s16;
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_frame_done <= 1'b0;
    end else begin
      noise_frame_done <= valid_pipe[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[STAGES-1]) begin
      noise_frame_scale <= scale_s17;
      noise_frame_snr   <= snr_s17;
    end
  end

endmodule
