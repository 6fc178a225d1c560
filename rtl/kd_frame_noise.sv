// Noise variance, LLR scale and SNR of one polarization from the known-symbol sums.
module kd_frame_noise
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 frame_noise_start,      // one clock
    input logic [NOISE_R_W-1:0] frame_noise_corner,
    input logic [NOISE_S_W-1:0] frame_noise_magnitude,
    input logic [NOISE_E_W-1:0] frame_noise_energy,
    input logic                 frame_noise_qam,

    output logic               noise_frame_done,   // one clock
    output logic [SCALE_W-1:0] noise_frame_scale,
    output logic [  SNR_W-1:0] noise_frame_snr
);

  localparam int HALF_W = 11;
  localparam int MAGNITUDE_HALF_W = 10;
  localparam int WIDE_W = MANT_W + RECIP_W;
  localparam int SHIFT_W = EXP_W + 2;
  localparam int RATIO_W = WIDE_W - 15;
  localparam int STAGES = 19;
  localparam int QAM_STAGES = 16;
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

  // SQUARES OF R AND S, 504 E
  // Both squares are exact, each from three products of its halves. 504 is twice the 252 pilots.
  logic [2*HALF_W-3:0] high_high_s1;
  logic [2*HALF_W-2:0] high_low_s1;
  logic [2*HALF_W-1:0] low_low_s1;
  logic [2*MAGNITUDE_HALF_W-1:0] magnitude_high_high_s1;
  logic [2*MAGNITUDE_HALF_W-1:0] magnitude_high_low_s1;
  logic [2*MAGNITUDE_HALF_W-1:0] magnitude_low_low_s1;
  logic [NOISE_W-1:0] energy_s1;

  always_ff @(posedge clk) begin
    logic [HALF_W-2:0] high;
    logic [HALF_W-1:0] low;
    logic [MAGNITUDE_HALF_W-1:0] magnitude_high;
    logic [MAGNITUDE_HALF_W-1:0] magnitude_low;
    high = frame_noise_corner[NOISE_R_W-1:HALF_W];
    low  = frame_noise_corner[HALF_W-1:0];
    magnitude_high = frame_noise_magnitude[NOISE_S_W-1:MAGNITUDE_HALF_W];
    magnitude_low  = frame_noise_magnitude[MAGNITUDE_HALF_W-1:0];
    high_high_s1 <= high * high;
    high_low_s1  <= high * low;
    low_low_s1   <= low * low;
    magnitude_high_high_s1 <= magnitude_high * magnitude_high;
    magnitude_high_low_s1  <= magnitude_high * magnitude_low;
    magnitude_low_low_s1   <= magnitude_low * magnitude_low;
    energy_s1 <= (NOISE_W'(frame_noise_energy) << 9) - (NOISE_W'(frame_noise_energy) << 3);
  end

  logic [NOISE_W-1:0] square_s2;
  logic [NOISE_W-1:0] magnitude_square_s2;
  logic [NOISE_W-1:0] energy_s2;

  always_ff @(posedge clk) begin
    square_s2 <= {high_high_s1, low_low_s1} + (NOISE_W'(high_low_s1) << (HALF_W + 1));
    magnitude_square_s2 <= NOISE_W'({magnitude_high_high_s1, magnitude_low_low_s1})
        + (NOISE_W'(magnitude_high_low_s1) << (MAGNITUDE_HALF_W + 1));
    energy_s2 <= energy_s1;
  end

  // CORNER AND RADIAL NOISE
  // The corner noise 504 E - R^2 counts both axes, and the phase error of the search with them.
  // The radial noise 252 E - S^2 is the spread of the magnitude along one axis, so four times it
  // is the same noise without the phase error. Both are 0 or more for exact sums, and the radial
  // one is clamped at 0 because every magnitude is rounded.
  logic [NOISE_W-1:0] corner_noise_s3;
  logic [NOISE_W-1:0] radial_noise_s3;
  logic [NOISE_W-1:0] square_s3;
  logic [NOISE_W-1:0] energy_s3;

  always_ff @(posedge clk) begin
    logic [NOISE_W-1:0] half_energy;
    half_energy = energy_s2 >> 1;
    corner_noise_s3 <= energy_s2 > square_s2 ? energy_s2 - square_s2 : '0;
    radial_noise_s3 <= half_energy > magnitude_square_s2 ? half_energy - magnitude_square_s2 : '0;
    square_s3 <= square_s2;
    energy_s3 <= energy_s2;
  end

  // W AND THE SIGNAL TERM
  // W is the corner noise, held to at most 4.5 times the radial noise. The margin of 1/8 over
  // the radial estimate is about twice the spread of the difference of the two on AWGN, so W
  // is the corner noise unless the phase error adds more than that. The signal term is
  // 504 E - W, which is R^2 when W is the corner noise.
  logic [NOISE_W:0] limit_s4;
  logic [NOISE_W-1:0] corner_noise_s4;
  logic [NOISE_W-1:0] square_s4;
  logic [NOISE_W-1:0] energy_s4;

  always_ff @(posedge clk) begin
    limit_s4 <= ((NOISE_W + 1)'(radial_noise_s3) << 2) + (NOISE_W + 1)'(radial_noise_s3 >> 1);
    corner_noise_s4 <= corner_noise_s3;
    square_s4 <= square_s3;
    energy_s4 <= energy_s3;
  end

  logic [NOISE_W-1:0] noise_s5;
  logic [NOISE_W-1:0] signal_s5;

  always_ff @(posedge clk) begin
    if ((NOISE_W + 1)'(corner_noise_s4) <= limit_s4) begin
      noise_s5  <= corner_noise_s4;
      signal_s5 <= square_s4;
    end else begin
      noise_s5  <= NOISE_W'(limit_s4);
      signal_s5 <= energy_s4 - NOISE_W'(limit_s4);
    end
  end

  // NORMALIZATION, TWO STAGES
  logic [MANT_W-1:0] noise_mantissa_s7;
  logic [ EXP_W-1:0] noise_exponent_s7;
  logic              noise_zero_s7;
  logic [MANT_W-1:0] signal_mantissa_s7;
  logic [ EXP_W-1:0] signal_exponent_s7;
  logic              signal_zero_s7;

  kd_frame_normalize u_normalize_noise (
      .clk               (clk),
      .normalize_in      (noise_s5),
      .normalize_mantissa(noise_mantissa_s7),
      .normalize_exponent(noise_exponent_s7),
      .normalize_zero    (noise_zero_s7)
  );

  kd_frame_normalize u_normalize_signal (
      .clk               (clk),
      .normalize_in      (signal_s5),
      .normalize_mantissa(signal_mantissa_s7),
      .normalize_exponent(signal_exponent_s7),
      .normalize_zero    (signal_zero_s7)
  );

  // RECIPROCAL
  // Seed from the top four fraction bits, then two Newton steps y (2 - m y), three stages each.
  typedef struct packed {
    logic [EXP_W-1:0] noise_exponent;
    logic             noise_zero;
    logic [EXP_W-1:0] signal_exponent;
    logic             signal_zero;
  } exponents_t;

  typedef struct packed {
    logic [MANT_W-1:0] noise_mantissa;
    logic [MANT_W-1:0] signal_mantissa;
    exponents_t        exponents;
  } operands_t;

  localparam int NEWTON_STAGES = 7;
  operands_t [NEWTON_STAGES-1:0] operands_pipe;  // stages 8 to 14

  always_ff @(posedge clk) begin
    operands_pipe <= {
      operands_pipe[NEWTON_STAGES-2:0],
      operands_t'({
        noise_mantissa_s7,
        signal_mantissa_s7,
        noise_exponent_s7,
        noise_zero_s7,
        signal_exponent_s7,
        signal_zero_s7
      })
    };
  end

  logic [RECIP_W-1:0] recip_s8;

  always_ff @(posedge clk) begin
    recip_s8 <= RECIP_SEED[noise_mantissa_s7[MANT_W-2-:4]];
  end

  logic [WIDE_W-1:0] check_s9;
  logic [  RECIP_W-1:0] recip_s9;
  logic [  RECIP_W-1:0] step_s10;
  logic [  RECIP_W-1:0] recip_s10;
  logic [  RECIP_W-1:0] recip_s11;
  logic [WIDE_W-1:0] check_s12;
  logic [  RECIP_W-1:0] recip_s12;
  logic [  RECIP_W-1:0] step_s13;
  logic [  RECIP_W-1:0] recip_s13;
  logic [  RECIP_W-1:0] recip_s14;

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
    check_s9  <= WIDE_W'(operands_pipe[0].noise_mantissa) * WIDE_W'(recip_s8);
    recip_s9  <= recip_s8;
    step_s10   <= newton_step(check_s9, '0);
    recip_s10  <= recip_s9;
    recip_s11  <= newton_product(recip_s10, step_s10);
    check_s12 <= WIDE_W'(operands_pipe[3].noise_mantissa) * WIDE_W'(recip_s11);
    recip_s12 <= recip_s11;
    step_s13  <= newton_step(check_s12, NEWTON_MARGIN);
    recip_s13 <= recip_s12;
    recip_s14 <= newton_product(recip_s13, step_s13);
  end

  // PRODUCTS
  exponents_t                exponents_s15;
  logic      [WIDE_W-1:0] scale_product_s15;
  logic      [WIDE_W-1:0] ratio_product_s15;

  always_ff @(posedge clk) begin
    exponents_s15     <= operands_pipe[NEWTON_STAGES-1].exponents;
    scale_product_s15 <= WIDE_W'(recip_s14) * WIDE_W'(SCALE_FACTOR);
    ratio_product_s15 <= WIDE_W'(operands_pipe[NEWTON_STAGES-1].signal_mantissa)
        * WIDE_W'(recip_s14);
  end

  // SCALE
  // scale = L * recip * 15876 * 2^(10 - e), L = 2 in 16QAM
  logic signed [  SHIFT_W-1:0] scale_shift;
  logic        [WIDE_W-1:0] scale_s16;
  logic                        scale_full_s16;
  logic        [SCALE_W-1:0] scale_s17;

  assign scale_shift = SHIFT_W'(exponents_s15.noise_exponent) - SHIFT_W'(10)
      - SHIFT_W'(qam_pipe[14]);

  always_ff @(posedge clk) begin
    scale_s16      <= scale_product_s15 >> scale_shift[SHIFT_W-2:0];
    scale_full_s16 <= scale_shift < 0 || exponents_s15.noise_zero;
    if (scale_full_s16 || scale_s16 > WIDE_W'(FULL)) begin
      scale_s17 <= FULL;
    end else begin
      scale_s17 <= SCALE_W'(scale_s16);
    end
  end

  // SNR
  // snr = F * ratio * 2^(e_signal - e_noise - 11) in 10.6, F = 5/9 in 16QAM
  logic        [  RATIO_W-1:0] ratio_s16;
  exponents_t                  exponents_s16;
  logic        [  RATIO_W-1:0] ratio_s17;
  exponents_t                  exponents_s17;
  logic signed [  SHIFT_W-1:0] snr_shift;
  logic        [  RATIO_W-1:0] snr_s18;
  logic                        snr_full_s18;
  logic                        snr_zero_s18;
  logic        [SCALE_W-1:0] snr_s19;
  logic        [SCALE_W-1:0] scale_s18;
  logic        [SCALE_W-1:0] scale_s19;

  assign snr_shift = SHIFT_W'(exponents_s17.noise_exponent) + SHIFT_W'(11)
      - SHIFT_W'(exponents_s17.signal_exponent);

  always_ff @(posedge clk) begin
    logic [RATIO_W+15:0] weighted;
    ratio_s16    <= RATIO_W'(ratio_product_s15 >> 15);
    exponents_s16 <= exponents_s15;
    weighted = (RATIO_W + 16)'(ratio_s16) * (RATIO_W + 16)'(SNR_QAM_FACTOR);
    ratio_s17    <= qam_pipe[15] ? RATIO_W'(weighted >> 16) : ratio_s16;
    exponents_s17 <= exponents_s16;
    snr_s18      <= ratio_s17 >> snr_shift[SHIFT_W-2:0];
    snr_full_s18 <= snr_shift < 0 || exponents_s17.noise_zero;
    snr_zero_s18 <= exponents_s17.signal_zero;
    if (snr_full_s18) begin
      snr_s19 <= FULL;
    end else if (snr_zero_s18) begin
      snr_s19 <= '0;
    end else if (snr_s18 > RATIO_W'(FULL)) begin
      snr_s19 <= FULL;
    end else begin
      snr_s19 <= SCALE_W'(snr_s18);
    end
    scale_s18 <= scale_s17;
    scale_s19 <= scale_s18;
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
      noise_frame_scale <= scale_s19;
      noise_frame_snr   <= snr_s19;
    end
  end

endmodule
