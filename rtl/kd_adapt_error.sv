// Symbol errors of the gradient block for the CMA, RDE, pilot and decision-directed modes.
module kd_adapt_error
  import kd_pkg::*;
  import kd_adapt_pkg::*;
  import kd_foe_table_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  kd_sym_t        [   NPOL-1:0][BLOCK-1:0]   symbol_s10,
    input  kd_adapt_mode_e                            mode_s10,
    input  logic                                      qam16_s10,
    input  kd_known_t      [   NPOL-1:0][BLOCK-1:0]   known_s11,
    input  logic           [  NCO_W-1:0]              foe_adapt_phase,
    input  logic signed    [  NCO_W-1:0]              foe_adapt_inc,
    input  logic           [BLOCK_W-1:0]              block_s15,
    input  kd_phase_t      [   NPOL-1:0]              block_phase_s31,
    output kd_err_t        [   NPOL-1:0][BLOCK-1:0]   error_s37
);

  localparam int SYMBOL_DEPTH = 32;
  localparam int SYMBOL_ADDR_W = $clog2(SYMBOL_DEPTH);
  localparam int SYMBOL_DISTANCE = STAGE_CPR - 11;  // written in s10, read in s30
  localparam int SYMBOL_RAM_W = NPOL * BLOCK * $bits(kd_sym_t);
  localparam int COEF_W = 13;  // cos and sin up to 2048, signed
  localparam int PAIR_W = SYM_W + 1;
  localparam int PRODUCT_W = 26;
  localparam int TURN_W = 27;
  localparam int SQUARE_W = 2 * SYM_W - 1;
  localparam int MODULUS_W = 2 * SYM_W;
  localparam int GAP_W = MODULUS_W + 2;
  localparam int CMA_PRODUCT_W = 2 * ERR_W;
  localparam int TERM_W = SYM_W + 1;
  localparam int HALF_SUM_W = TERM_W + 2;
  localparam int SUM_W = TERM_W + 4;
  localparam int ROTATED_W = 16;
  localparam int LMS_W = ROTATED_W + 3;
  localparam int GROUPS = 4;  // known-symbol sums of four lanes
  localparam int TURNED_MAX = 2047;  // turned symbols keep 12-bit range whatever SYM_W is
  localparam int TURNED_MIN = -2048;

  localparam int R2_QPSK = 524288;
  localparam int R2_CMA_16QAM = 865075;
  localparam int R2_INNER = 131072;
  localparam int R2_MIDDLE = 655360;
  localparam int R2_OUTER = 1179648;
  localparam int RING_INNER_EDGE = 393216;
  localparam int RING_OUTER_EDGE = 917504;

  typedef struct packed {
    kd_adapt_mode_e mode;
    logic qam16;
  } word_mode_t;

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

  function automatic logic signed [LEVEL_W-1:0] slice(logic signed [SYM_W-1:0] value,
                                                      logic qam16);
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

  // WORD MODE
  word_mode_t word_mode_q[11:STAGE_ERROR-1];

  always_ff @(posedge clk) begin
    word_mode_q[11] <= '{mode: mode_s10, qam16: qam16_s10};
    for (int stage = 12; stage < STAGE_ERROR; stage++) begin
      word_mode_q[stage] <= word_mode_q[stage-1];
    end
  end

  kd_known_t [NPOL-1:0][BLOCK-1:0] known_q[12:STAGE_ERROR-1];

  always_ff @(posedge clk) begin
    known_q[12] <= known_s11;
    for (int stage = 13; stage < STAGE_ERROR; stage++) begin
      known_q[stage] <= known_q[stage-1];
    end
  end

  // SYMBOL DELAY LINE
  logic [SYMBOL_ADDR_W-1:0] symbol_addr_q;
  kd_sym_t [NPOL-1:0][BLOCK-1:0] symbol_s31;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_addr_q <= '0;
    end else begin
      symbol_addr_q <= symbol_addr_q + 1'b1;
    end
  end

  kd_ram_1r1w #(
      .WIDTH(SYMBOL_RAM_W),
      .DEPTH(SYMBOL_DEPTH)
  ) u_symbol_delay (
      .clk      (clk),
      .ram_write(1'b1),
      .ram_waddr(symbol_addr_q),
      .ram_wdata(symbol_s10),
      .ram_read (1'b1),
      .ram_raddr(symbol_addr_q - SYMBOL_ADDR_W'(SYMBOL_DISTANCE)),
      .ram_rdata(symbol_s31)
  );

  // LANE PHASE INDEX
  // Lane j of the word is turned by phi0 + j * inc in kd_foe; j = 16b + l here.
  logic [NCO_W-1:0] base_phase_s16;
  logic [NCO_W-1:0] lane_step_s16[BLOCK];
  logic [INDEX_W-1:0] lane_index_q[17:STAGE_CPR][BLOCK];

  always_ff @(posedge clk) begin
    base_phase_s16 <= foe_adapt_phase + NCO_W'(BLOCK * int'(block_s15)) * foe_adapt_inc
        + NCO_W'(8192);
    for (int lane = 0; lane < BLOCK; lane++) begin
      lane_step_s16[lane] <= NCO_W'(lane) * foe_adapt_inc;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BLOCK; lane++) begin
      // Only the top bits are kept, and the carry from the low bits sets their rounding.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [NCO_W-1:0] lane_phase;
      /* verilator lint_on UNUSEDSIGNAL */
      lane_phase = base_phase_s16 + lane_step_s16[lane];
      lane_index_q[17][lane] <= lane_phase[NCO_W-1-:INDEX_W];
    end
    for (int stage = 18; stage <= STAGE_CPR; stage++) begin
      lane_index_q[stage] <= lane_index_q[stage-1];
    end
  end

  // STAGE 31: CARRIER PHASE AND TABLE LOOKUP, SQUARES
  logic        [1:0] quadrant_q[32:34][NPOL][BLOCK];
  logic signed [COEF_W-1:0] cos_q[32:35][NPOL][BLOCK];
  logic signed [COEF_W-1:0] cos_sin_s32[NPOL][BLOCK];
  logic signed [COEF_W-1:0] cos_minus_sin_s32[NPOL][BLOCK];
  logic signed [COEF_W-1:0] sin_q[33:35][NPOL][BLOCK];
  kd_sym_t [NPOL-1:0][BLOCK-1:0] symbol_q[32:36];
  logic signed [PAIR_W-1:0] pair_s32[NPOL][BLOCK];
  logic [SQUARE_W-1:0] square_re_s32[NPOL][BLOCK];
  logic [SQUARE_W-1:0] square_im_s32[NPOL][BLOCK];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < BLOCK; lane++) begin
        logic [INDEX_W-1:0] index;
        index = lane_index_q[STAGE_CPR][lane] + block_phase_s31[pol];
        quadrant_q[32][pol][lane] <= index[INDEX_W-1-:2];
        cos_q[32][pol][lane] <= COEF_W'(FOE_COS[index[INDEX_W-3:0]]);
        cos_sin_s32[pol][lane] <= COEF_W'(FOE_SUM[index[INDEX_W-3:0]]);
        cos_minus_sin_s32[pol][lane] <= FOE_DIFF[index[INDEX_W-3:0]];
        pair_s32[pol][lane] <= PAIR_W'(symbol_s31[pol][lane].re)
            + PAIR_W'(symbol_s31[pol][lane].im);
        square_re_s32[pol][lane] <= SQUARE_W'(symbol_s31[pol][lane].re
            * symbol_s31[pol][lane].re);
        square_im_s32[pol][lane] <= SQUARE_W'(symbol_s31[pol][lane].im
            * symbol_s31[pol][lane].im);
      end
    end
    symbol_q[32] <= symbol_s31;
  end

  // STAGE 32: THREE MULTIPLIES, MODULUS
  logic signed [PRODUCT_W-1:0] k1_s33[NPOL][BLOCK];
  logic signed [PRODUCT_W-1:0] k2_s33[NPOL][BLOCK];
  logic signed [PRODUCT_W-1:0] k3_s33[NPOL][BLOCK];
  logic [MODULUS_W-1:0] modulus_s33[NPOL][BLOCK];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < BLOCK; lane++) begin
        k1_s33[pol][lane] <= PRODUCT_W'(cos_q[32][pol][lane] * pair_s32[pol][lane]);
        k2_s33[pol][lane] <= PRODUCT_W'(symbol_q[32][pol][lane].re * cos_sin_s32[pol][lane]);
        k3_s33[pol][lane] <= PRODUCT_W'(symbol_q[32][pol][lane].im
            * cos_minus_sin_s32[pol][lane]);
        modulus_s33[pol][lane] <= MODULUS_W'(square_re_s32[pol][lane])
            + MODULUS_W'(square_im_s32[pol][lane]);
        sin_q[33][pol][lane] <= cos_sin_s32[pol][lane] - cos_q[32][pol][lane];
      end
    end
    cos_q[33]      <= cos_q[32];
    quadrant_q[33] <= quadrant_q[32];
    symbol_q[33]   <= symbol_q[32];
  end

  // STAGE 33: TURNED SYMBOL, MODULUS ERROR
  kd_sym_t [NPOL-1:0][BLOCK-1:0] turned_s34;
  logic signed [ERR_W-1:0] gap_s34[NPOL][BLOCK];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < BLOCK; lane++) begin
        logic signed [TURN_W-1:0] real_part;
        logic signed [TURN_W-1:0] imag_part;
        logic signed [TURN_W-1:0] turned_re;
        logic signed [TURN_W-1:0] turned_im;
        logic [MODULUS_W-1:0] radius;
        logic signed [GAP_W-1:0] gap;

        real_part = TURN_W'(k1_s33[pol][lane]) - TURN_W'(k3_s33[pol][lane]);
        imag_part = TURN_W'(k1_s33[pol][lane]) - TURN_W'(k2_s33[pol][lane]);
        case (quadrant_q[33][pol][lane])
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
        turned_s34[pol][lane].re <= clamp_symbol(turned_re);
        turned_s34[pol][lane].im <= clamp_symbol(turned_im);

        if (!word_mode_q[33].qam16) begin
          radius = MODULUS_W'(R2_QPSK);
        end else if (word_mode_q[33].mode != ADAPT_RDE) begin
          radius = MODULUS_W'(R2_CMA_16QAM);
        end else if (modulus_s33[pol][lane] < MODULUS_W'(RING_INNER_EDGE)) begin
          radius = MODULUS_W'(R2_INNER);
        end else if (modulus_s33[pol][lane] < MODULUS_W'(RING_OUTER_EDGE)) begin
          radius = MODULUS_W'(R2_MIDDLE);
        end else begin
          radius = MODULUS_W'(R2_OUTER);
        end
        gap = GAP_W'(radius) - GAP_W'(modulus_s33[pol][lane]);
        gap_s34[pol][lane] <= clamp_error(32'(gap >>> 10));
      end
    end
    cos_q[34]      <= cos_q[33];
    sin_q[34]      <= sin_q[33];
    quadrant_q[34] <= quadrant_q[33];
    symbol_q[34]   <= symbol_q[33];
  end

  // STAGE 34: DECISION IN THE CARRIER FRAME, KNOWN-SYMBOL SUMS, CMA PRODUCT
  logic signed [LEVEL_W-1:0] alpha_s35[NPOL][BLOCK];
  logic signed [LEVEL_W-1:0] beta_s35[NPOL][BLOCK];
  logic signed [HALF_SUM_W-1:0] pilot_u_s35[NPOL][GROUPS];
  logic signed [HALF_SUM_W-1:0] pilot_v_s35[NPOL][GROUPS];
  logic signed [CMA_PRODUCT_W-1:0] cma_re_s35[NPOL][BLOCK];
  logic signed [CMA_PRODUCT_W-1:0] cma_im_s35[NPOL][BLOCK];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      logic signed [TERM_W-1:0] term_u[BLOCK];
      logic signed [TERM_W-1:0] term_v[BLOCK];

      for (int lane = 0; lane < BLOCK; lane++) begin
        logic signed [LEVEL_W-1:0] level_re;
        logic signed [LEVEL_W-1:0] level_im;
        logic signed [LEVEL_W-1:0] amplitude;
        kd_known_t known;
        kd_sym_t z;

        known = known_q[34][pol][lane];
        z = turned_s34[pol][lane];
        amplitude = word_mode_q[34].qam16 ? LEVEL_W'(3) : LEVEL_W'(2);
        if (word_mode_q[34].mode == ADAPT_PILOT) begin
          level_re = known.neg_re ? -amplitude : amplitude;
          level_im = known.neg_im ? -amplitude : amplitude;
        end else begin
          level_re = slice(z.re, word_mode_q[34].qam16);
          level_im = slice(z.im, word_mode_q[34].qam16);
        end

        case (quadrant_q[34][pol][lane])
          2'd0: begin
            alpha_s35[pol][lane] <= level_re;
            beta_s35[pol][lane]  <= level_im;
          end
          2'd1: begin
            alpha_s35[pol][lane] <= -level_im;
            beta_s35[pol][lane]  <= level_re;
          end
          2'd2: begin
            alpha_s35[pol][lane] <= -level_re;
            beta_s35[pol][lane]  <= -level_im;
          end
          default: begin
            alpha_s35[pol][lane] <= level_im;
            beta_s35[pol][lane]  <= -level_re;
          end
        endcase

        // u and v are (Re c + Im c) / 2 and (Re c - Im c) / 2 of c = z conj(known).
        case ({
          known.neg_re, known.neg_im
        })
          2'b00: begin
            term_u[lane] = TERM_W'(z.im);
            term_v[lane] = TERM_W'(z.re);
          end
          2'b01: begin
            term_u[lane] = TERM_W'(z.re);
            term_v[lane] = -TERM_W'(z.im);
          end
          2'b10: begin
            term_u[lane] = -TERM_W'(z.re);
            term_v[lane] = TERM_W'(z.im);
          end
          default: begin
            term_u[lane] = -TERM_W'(z.im);
            term_v[lane] = -TERM_W'(z.re);
          end
        endcase
        if (!known.known) begin
          term_u[lane] = '0;
          term_v[lane] = '0;
        end

        cma_re_s35[pol][lane] <= CMA_PRODUCT_W'(symbol_q[34][pol][lane].re * gap_s34[pol][lane]);
        cma_im_s35[pol][lane] <= CMA_PRODUCT_W'(symbol_q[34][pol][lane].im * gap_s34[pol][lane]);
      end

      for (int group = 0; group < GROUPS; group++) begin
        pilot_u_s35[pol][group] <= HALF_SUM_W'(term_u[4*group]) + HALF_SUM_W'(term_u[4*group+1])
            + HALF_SUM_W'(term_u[4*group+2]) + HALF_SUM_W'(term_u[4*group+3]);
        pilot_v_s35[pol][group] <= HALF_SUM_W'(term_v[4*group]) + HALF_SUM_W'(term_v[4*group+1])
            + HALF_SUM_W'(term_v[4*group+2]) + HALF_SUM_W'(term_v[4*group+3]);
      end
    end
    cos_q[35]      <= cos_q[34];
    sin_q[35]      <= sin_q[34];
    symbol_q[35]   <= symbol_q[34];
  end

  // STAGE 35: TURNING BACK, QUARTER-TURN SUMS, CMA ERROR
  logic signed [ROTATED_W-1:0] back_re_s36[NPOL][BLOCK];
  logic signed [ROTATED_W-1:0] back_im_s36[NPOL][BLOCK];
  logic signed [SUM_W-1:0] pilot_u_s36[NPOL];
  logic signed [SUM_W-1:0] pilot_v_s36[NPOL];
  kd_err_t [NPOL-1:0][BLOCK-1:0] cma_error_s36;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < BLOCK; lane++) begin
        back_re_s36[pol][lane] <= ROTATED_W'(alpha_s35[pol][lane] * cos_q[35][pol][lane])
            - ROTATED_W'(beta_s35[pol][lane] * sin_q[35][pol][lane]);
        back_im_s36[pol][lane] <= ROTATED_W'(alpha_s35[pol][lane] * sin_q[35][pol][lane])
            + ROTATED_W'(beta_s35[pol][lane] * cos_q[35][pol][lane]);
        cma_error_s36[pol][lane].re <= clamp_error(32'(cma_re_s35[pol][lane] + 256) >>> 9);
        cma_error_s36[pol][lane].im <= clamp_error(32'(cma_im_s35[pol][lane] + 256) >>> 9);
      end
      pilot_u_s36[pol] <= SUM_W'(pilot_u_s35[pol][0]) + SUM_W'(pilot_u_s35[pol][1])
          + SUM_W'(pilot_u_s35[pol][2]) + SUM_W'(pilot_u_s35[pol][3]);
      pilot_v_s36[pol] <= SUM_W'(pilot_v_s35[pol][0]) + SUM_W'(pilot_v_s35[pol][1])
          + SUM_W'(pilot_v_s35[pol][2]) + SUM_W'(pilot_v_s35[pol][3]);
    end
    symbol_q[36] <= symbol_q[35];
  end

  // STAGE 36: QUARTER TURN OF THE KNOWN SYMBOLS, ERROR
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      logic [1:0] pilot_turn;

      pilot_turn = 2'b00;
      if (word_mode_q[36].mode == ADAPT_PILOT) begin
        pilot_turn = {pilot_u_s36[pol] < 0, (pilot_u_s36[pol] < 0) ^ (pilot_v_s36[pol] < 0)};
      end

      for (int lane = 0; lane < BLOCK; lane++) begin
        logic signed [LMS_W-1:0] decided_re;
        logic signed [LMS_W-1:0] decided_im;
        logic signed [LMS_W-1:0] lms_re;
        logic signed [LMS_W-1:0] lms_im;

        case (pilot_turn)
          2'd0: begin
            decided_re = LMS_W'(back_re_s36[pol][lane]);
            decided_im = LMS_W'(back_im_s36[pol][lane]);
          end
          2'd1: begin
            decided_re = -LMS_W'(back_im_s36[pol][lane]);
            decided_im = LMS_W'(back_re_s36[pol][lane]);
          end
          2'd2: begin
            decided_re = -LMS_W'(back_re_s36[pol][lane]);
            decided_im = -LMS_W'(back_im_s36[pol][lane]);
          end
          default: begin
            decided_re = LMS_W'(back_im_s36[pol][lane]);
            decided_im = -LMS_W'(back_re_s36[pol][lane]);
          end
        endcase
        lms_re = (decided_re + LMS_W'(4) - (LMS_W'(symbol_q[36][pol][lane].re) <<< 3)) >>> 3;
        lms_im = (decided_im + LMS_W'(4) - (LMS_W'(symbol_q[36][pol][lane].im) <<< 3)) >>> 3;

        if (word_mode_q[36].mode == ADAPT_CMA || word_mode_q[36].mode == ADAPT_RDE) begin
          error_s37[pol][lane] <= cma_error_s36[pol][lane];
        end else if (word_mode_q[36].mode == ADAPT_PILOT && !known_q[36][pol][lane].known) begin
          error_s37[pol][lane] <= '0;
        end else begin
          error_s37[pol][lane].re <= clamp_error(32'(lms_re));
          error_s37[pol][lane].im <= clamp_error(32'(lms_im));
        end
      end
    end
  end

endmodule
