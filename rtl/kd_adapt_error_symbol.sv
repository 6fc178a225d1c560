// Error of one symbol: carrier rotation, decision, turning back and the per-mode error.
module kd_adapt_error_symbol
  import kd_pkg::*;
  import kd_adapt_pkg::*;
  import kd_foe_table_pkg::*;
(
    input  logic                              clk,
    input  logic           [     INDEX_W-1:0] lane_index_s31,
    input  kd_phase_t                         block_phase_s31,
    input  kd_sym_t                           symbol_s31,
    input  kd_adapt_mode_e                    mode_s33,
    input  logic                              qam16_s33,
    input  kd_adapt_mode_e                    mode_s34,
    input  logic                              qam16_s34,
    input  kd_adapt_mode_e                    mode_s36,
    input  kd_known_t                         known_s33,
    input  logic           [             1:0] pilot_turn_s36,
    output logic signed    [PILOT_TERM_W-1:0] term_u_s34,
    output logic signed    [PILOT_TERM_W-1:0] term_v_s34,
    output kd_err_t                           error_s37
);

  localparam int COEF_W = 13;  // cos and sin up to 2048, signed
  localparam int PAIR_W = SYM_W + 1;
  localparam int PRODUCT_W = 26;
  localparam int TURN_W = 27;
  localparam int SQUARE_W = 2 * SYM_W - 1;
  localparam int MODULUS_W = 2 * SYM_W;
  localparam int GAP_W = MODULUS_W + 2;
  localparam int CMA_PRODUCT_W = 2 * ERR_W;
  localparam int TERM_W = PILOT_TERM_W;
  localparam int ROTATED_W = 16;
  localparam int LMS_W = ROTATED_W + 3;
  localparam int TURNED_MAX = 2047;  // turned symbols keep 12-bit range whatever SYM_W is
  localparam int TURNED_MIN = -2048;

  localparam int R2_QPSK = 524288;
  localparam int R2_CMA_16QAM = 865075;
  localparam int R2_INNER = 131072;
  localparam int R2_MIDDLE = 655360;
  localparam int R2_OUTER = 1179648;
  localparam int RING_INNER_EDGE = 393216;
  localparam int RING_OUTER_EDGE = 917504;

  function automatic logic signed [ERR_W-1:0] clamp_error(logic signed [31:0] value);
    if (value > ERR_MAX) begin
      return ERR_W'(ERR_MAX);
    end
    if (value < -ERR_MAX) begin
      return ERR_W'(-ERR_MAX);
    end
    return value[ERR_W-1:0];
  endfunction

  function automatic logic signed [SYM_W-1:0] clamp_symbol(logic signed [TURN_W-1:0] value);
    logic signed [TURN_W-1:0] scaled;
    scaled = (value + TURN_W'(1024)) >>> 11;
    if (scaled > TURN_W'(TURNED_MAX)) begin
      return SYM_W'(TURNED_MAX);
    end
    if (scaled < TURN_W'(TURNED_MIN)) begin
      return SYM_W'(TURNED_MIN);
    end
    return scaled[SYM_W-1:0];
  endfunction

  function automatic logic signed [LEVEL_W-1:0] slice(logic signed [SYM_W-1:0] value, logic qam16);
    if (!qam16) begin
      return (value >= 0) ? LEVEL_W'(2) : LEVEL_W'(-2);
    end
    if (value >= SYM_W'(512)) begin
      return LEVEL_W'(3);
    end
    if (value >= 0) begin
      return LEVEL_W'(1);
    end
    if (value >= SYM_W'(-512)) begin
      return LEVEL_W'(-1);
    end
    return LEVEL_W'(-3);
  endfunction

  // STAGE 31: CARRIER PHASE AND TABLE LOOKUP, SQUARES
  kd_known_t                  known_s34;
  logic                       known_flag_q      [35:36];
  logic        [         1:0] quadrant_q        [32:34];
  logic signed [  COEF_W-1:0] cos_q             [32:35];
  logic signed [  COEF_W-1:0] cos_sin_s32;
  logic signed [  COEF_W-1:0] cos_minus_sin_s32;
  logic signed [  COEF_W-1:0] sin_q             [33:35];
  kd_sym_t                    symbol_q          [32:36];
  logic signed [  PAIR_W-1:0] pair_s32;
  logic        [SQUARE_W-1:0] square_re_s32;
  logic        [SQUARE_W-1:0] square_im_s32;

  always_ff @(posedge clk) begin
    logic [INDEX_W-1:0] index;
    index = lane_index_s31 + block_phase_s31;
    quadrant_q[32] <= index[INDEX_W-1-:2];
    cos_q[32] <= COEF_W'(FOE_COS[index[INDEX_W-3:0]]);
    cos_sin_s32 <= COEF_W'(FOE_SUM[index[INDEX_W-3:0]]);
    cos_minus_sin_s32 <= FOE_DIFF[index[INDEX_W-3:0]];
    pair_s32 <= PAIR_W'(symbol_s31.re) + PAIR_W'(symbol_s31.im);
    square_re_s32 <= SQUARE_W'(symbol_s31.re * symbol_s31.re);
    square_im_s32 <= SQUARE_W'(symbol_s31.im * symbol_s31.im);
    symbol_q[32] <= symbol_s31;
  end

  // STAGE 32: THREE MULTIPLIES, MODULUS
  logic signed [PRODUCT_W-1:0] k1_s33;
  logic signed [PRODUCT_W-1:0] k2_s33;
  logic signed [PRODUCT_W-1:0] k3_s33;
  logic [MODULUS_W-1:0] modulus_s33;

  always_ff @(posedge clk) begin
    k1_s33 <= PRODUCT_W'(cos_q[32] * pair_s32);
    k2_s33 <= PRODUCT_W'(symbol_q[32].re * cos_sin_s32);
    k3_s33 <= PRODUCT_W'(symbol_q[32].im * cos_minus_sin_s32);
    modulus_s33 <= MODULUS_W'(square_re_s32) + MODULUS_W'(square_im_s32);
    sin_q[33] <= cos_sin_s32 - cos_q[32];
    cos_q[33] <= cos_q[32];
    quadrant_q[33] <= quadrant_q[32];
    symbol_q[33] <= symbol_q[32];
  end

  // STAGE 33: TURNED SYMBOL, MODULUS ERROR
  kd_sym_t turned_s34;
  logic signed [ERR_W-1:0] gap_s34;

  always_ff @(posedge clk) begin
    logic signed [TURN_W-1:0] real_part;
    logic signed [TURN_W-1:0] imag_part;
    logic signed [TURN_W-1:0] turned_re;
    logic signed [TURN_W-1:0] turned_im;
    logic [MODULUS_W-1:0] radius;
    logic signed [GAP_W-1:0] gap;

    real_part = TURN_W'(k1_s33) - TURN_W'(k3_s33);
    imag_part = TURN_W'(k1_s33) - TURN_W'(k2_s33);
    case (quadrant_q[33])
      2'd0: begin
        turned_re = real_part;
        turned_im = imag_part;
      end
      2'd1: begin
        turned_re = imag_part;
        turned_im = -real_part;
      end
      2'd2: begin
        turned_re = -real_part;
        turned_im = -imag_part;
      end
      default: begin
        turned_re = -imag_part;
        turned_im = real_part;
      end
    endcase
    turned_s34.re <= clamp_symbol(turned_re);
    turned_s34.im <= clamp_symbol(turned_im);

    if (!qam16_s33) begin
      radius = MODULUS_W'(R2_QPSK);
    end else if (mode_s33 != ADAPT_RDE) begin
      radius = MODULUS_W'(R2_CMA_16QAM);
    end else if (modulus_s33 < MODULUS_W'(RING_INNER_EDGE)) begin
      radius = MODULUS_W'(R2_INNER);
    end else if (modulus_s33 < MODULUS_W'(RING_OUTER_EDGE)) begin
      radius = MODULUS_W'(R2_MIDDLE);
    end else begin
      radius = MODULUS_W'(R2_OUTER);
    end
    gap = GAP_W'(radius) - GAP_W'(modulus_s33);
    gap_s34        <= clamp_error(32'(gap >>> 10));

    cos_q[34]      <= cos_q[33];
    sin_q[34]      <= sin_q[33];
    quadrant_q[34] <= quadrant_q[33];
    symbol_q[34]   <= symbol_q[33];
    known_s34      <= known_s33;
  end

  // STAGE 34: DECISION IN THE CARRIER FRAME, KNOWN-SYMBOL TERMS, CMA PRODUCT
  logic signed [LEVEL_W-1:0] alpha_s35;
  logic signed [LEVEL_W-1:0] beta_s35;
  logic signed [CMA_PRODUCT_W-1:0] cma_re_s35;
  logic signed [CMA_PRODUCT_W-1:0] cma_im_s35;

  always_ff @(posedge clk) begin
    logic signed [LEVEL_W-1:0] level_re;
    logic signed [LEVEL_W-1:0] level_im;
    logic signed [LEVEL_W-1:0] amplitude;

    // The other symbols of a pilot word are decided as in DD mode, and their decisions skip
    // the quarter turn because the slicer has no quadrant to resolve.
    amplitude = qam16_s34 ? LEVEL_W'(3) : LEVEL_W'(2);
    if (mode_s34 == ADAPT_PILOT && known_s34.known) begin
      level_re = known_s34.neg_re ? -amplitude : amplitude;
      level_im = known_s34.neg_im ? -amplitude : amplitude;
    end else begin
      level_re = slice(turned_s34.re, qam16_s34);
      level_im = slice(turned_s34.im, qam16_s34);
    end

    case (quadrant_q[34])
      2'd0: begin
        alpha_s35 <= level_re;
        beta_s35  <= level_im;
      end
      2'd1: begin
        alpha_s35 <= -level_im;
        beta_s35  <= level_re;
      end
      2'd2: begin
        alpha_s35 <= -level_re;
        beta_s35  <= -level_im;
      end
      default: begin
        alpha_s35 <= level_im;
        beta_s35  <= -level_re;
      end
    endcase

    cma_re_s35 <= CMA_PRODUCT_W'(symbol_q[34].re * gap_s34);
    cma_im_s35 <= CMA_PRODUCT_W'(symbol_q[34].im * gap_s34);

    cos_q[35]    <= cos_q[34];
    sin_q[35]    <= sin_q[34];
    symbol_q[35] <= symbol_q[34];
    known_flag_q[35] <= known_s34.known;
  end

  // u and v are (Re c + Im c) / 2 and (Re c - Im c) / 2 of c = z conj(known).
  always_comb begin
    case ({
      known_s34.neg_re, known_s34.neg_im
    })
      2'b00: begin
        term_u_s34 = TERM_W'(turned_s34.im);
        term_v_s34 = TERM_W'(turned_s34.re);
      end
      2'b01: begin
        term_u_s34 = TERM_W'(turned_s34.re);
        term_v_s34 = -TERM_W'(turned_s34.im);
      end
      2'b10: begin
        term_u_s34 = -TERM_W'(turned_s34.re);
        term_v_s34 = TERM_W'(turned_s34.im);
      end
      default: begin
        term_u_s34 = -TERM_W'(turned_s34.im);
        term_v_s34 = -TERM_W'(turned_s34.re);
      end
    endcase
    if (!known_s34.known) begin
      term_u_s34 = '0;
      term_v_s34 = '0;
    end
  end

  // STAGE 35: TURNING BACK, CMA ERROR
  logic signed [ROTATED_W-1:0] back_re_s36;
  logic signed [ROTATED_W-1:0] back_im_s36;
  kd_err_t cma_error_s36;

  always_ff @(posedge clk) begin
    back_re_s36 <= ROTATED_W'(alpha_s35 * cos_q[35]) - ROTATED_W'(beta_s35 * sin_q[35]);
    back_im_s36 <= ROTATED_W'(alpha_s35 * sin_q[35]) + ROTATED_W'(beta_s35 * cos_q[35]);
    cma_error_s36.re <= clamp_error(32'(cma_re_s35 + 256) >>> 9);
    cma_error_s36.im <= clamp_error(32'(cma_im_s35 + 256) >>> 9);
    symbol_q[36] <= symbol_q[35];
    known_flag_q[36] <= known_flag_q[35];
  end

  // STAGE 36: QUARTER TURN OF THE KNOWN SYMBOLS, ERROR
  always_ff @(posedge clk) begin
    logic signed [LMS_W-1:0] decided_re;
    logic signed [LMS_W-1:0] decided_im;
    logic signed [LMS_W-1:0] lms_re;
    logic signed [LMS_W-1:0] lms_im;

    case (known_flag_q[36] ? pilot_turn_s36 : 2'd0)
      2'd0: begin
        decided_re = LMS_W'(back_re_s36);
        decided_im = LMS_W'(back_im_s36);
      end
      2'd1: begin
        decided_re = -LMS_W'(back_im_s36);
        decided_im = LMS_W'(back_re_s36);
      end
      2'd2: begin
        decided_re = -LMS_W'(back_re_s36);
        decided_im = -LMS_W'(back_im_s36);
      end
      default: begin
        decided_re = LMS_W'(back_im_s36);
        decided_im = -LMS_W'(back_re_s36);
      end
    endcase
    lms_re = (decided_re + LMS_W'(4) - (LMS_W'(symbol_q[36].re) <<< 3)) >>> 3;
    lms_im = (decided_im + LMS_W'(4) - (LMS_W'(symbol_q[36].im) <<< 3)) >>> 3;

    if (mode_s36 == ADAPT_CMA || mode_s36 == ADAPT_RDE) begin
      error_s37 <= cma_error_s36;
    end else begin
      error_s37.re <= clamp_error(32'(lms_re));
      error_s37.im <= clamp_error(32'(lms_im));
    end
  end

endmodule
