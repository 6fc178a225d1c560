// Differential group delay estimated from the equalizer taps in use.
module kd_dgd
  import kd_pkg::*;
  import kd_foe_table_pkg::FOE_CORDIC_STEPS;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  kd_tap_t [ NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_dgd_taps,
    input  logic                                    adapt_dgd_taps_load,
    input  logic    [ NPOL-1:0][     2:0]           frame_dgd_align,
    output logic    [DGD_W-1:0]                     dgd_ctrl_value
);

  localparam int ENTRIES = NPOL * NPOL;  // XX, XY, YX, YY
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int PASSES = 4;  // 0 and +/-0.15, +/-0.30, +/-0.45 of the symbol rate
  localparam int FREQS = 2 * PASSES - 1;
  localparam int FREQ_W = $clog2(FREQS);
  localparam int SEGMENTS = FREQS - 1;
  localparam int SEGMENT_W = $clog2(SEGMENTS);
  localparam int PASS_STEP = 3;  // 0.15/T is 3 of 40 twiddle steps per T/2 tap
  localparam int DFT_W = TAP_W + 16 + 3;  // 15 products with Q1.14 twiddles
  localparam int MANT_W = 18;
  localparam int OPERAND_W = MANT_W + 1;  // holds the negated operand
  localparam int PROD_W = OPERAND_W + MANT_W;
  localparam int MAC_W = 2 * MANT_W + 4;
  localparam int SHIFT_W = $clog2(MAC_W);
  localparam int CORDIC_IN_W = 24;
  localparam int COORD_W = CORDIC_IN_W + 2;
  localparam int RADICAND_W = 32;
  localparam int ROOT_W = RADICAND_W / 2;
  localparam int ANGLE_IN_SHIFT = CORDIC_IN_W - 1 - ROOT_W;
  localparam int ANGLE_W = 16;  // 2*pi = 2^16
  localparam int WEIGHT_W = 2;
  localparam int ANGLE_SUM_W = ANGLE_W + 4;  // weights add up to 12
  localparam int STEPS = 15;
  localparam int STEPS_M = 12;
  localparam int COUNT_W = 8;

  // Phase lengths, the last stage of each pipeline included.
  localparam int DFT_LEN = PASSES * ENTRIES * NTAP + 3;
  localparam int MAC_M_LEN = STEPS_M + 3;
  localparam int MAC_AB_LEN = STEPS - STEPS_M + 3;
  localparam int CORDIC_LEN = FOE_CORDIC_STEPS + 1;  // load, then one step per clock
  localparam int ROOT_LEN = ROOT_W + 1;
  localparam int ROOT_HOLD_LEN = ROOT_LEN + 1;  // and the root register ahead of the CORDIC
  localparam int CORDIC_STEP_W = $clog2(FOE_CORDIC_STEPS);

  // The estimate is the weighted sum over six segments of 0.15/T of half the eigenvalue phase
  // difference, in 2^-16 turns, with weights 1, 2, 3, 3, 2, 1. The DGD is that sum times
  // T / (0.9 x 2^16), and the register counts 0.1 ps with T = 1 / (P x 384 MHz), so one step of
  // the sum is 200,000,000 / (27 P) / 2^24 register steps.
  localparam int DGD_SCALE_W = 24;
  localparam int SCALE_SHIFT = 24;
  localparam longint DGD_SCALE = (64'd200_000_000 + 64'(27 * P) / 2) / 64'(27 * P);

  typedef struct packed {
    logic signed [DFT_W-1:0] re;
    logic signed [DFT_W-1:0] im;
  } dft_t;

  typedef struct packed {
    logic signed [MANT_W-1:0] re;
    logic signed [MANT_W-1:0] im;
  } mant_t;

  typedef struct packed {
    logic signed [MAC_W-1:0] re;
    logic signed [MAC_W-1:0] im;
  } wide_t;

  typedef enum logic [3:0] {
    IDLE,
    DFT,
    NORM_W,
    MAC_M,
    NORM_P,
    MAC_AB,
    NORM_AB,
    MAGNITUDE_A,
    MAGNITUDE_B,
    ROOT,
    ANGLE,
    ACCUMULATE,
    SCALE
  } state_e;

  // MAC PROGRAM
  // Operands 0 to 3 are XX, XY, YX, YY at the lower frequency of the segment, 4 to 7 the same
  // at the upper one, then the normalized entries of M = W2 adj(W1): its trace, the difference
  // of its diagonal and its two off-diagonal entries.
  localparam int REG_A1 = 0;
  localparam int REG_B1 = 1;
  localparam int REG_C1 = 2;
  localparam int REG_D1 = 3;
  localparam int REG_A2 = 4;
  localparam int REG_B2 = 5;
  localparam int REG_C2 = 6;
  localparam int REG_D2 = 7;
  localparam int REG_TRACE = 8;
  localparam int REG_DIFF = 9;
  localparam int REG_UPPER = 10;
  localparam int REG_LOWER = 11;
  localparam int PRODUCT_REGS = 4;

  typedef enum logic [1:0] {
    OP_LOAD,
    OP_ADD,
    OP_SUB,
    OP_ADD4
  } mac_op_e;

  typedef enum logic [2:0] {
    DEST_NONE,
    DEST_TRACE,
    DEST_DIFF,
    DEST_UPPER,
    DEST_LOWER,
    DEST_A,
    DEST_B
  } mac_dest_e;

  typedef struct packed {
    logic [3:0] x;
    logic [3:0] y;
    mac_op_e    op;
    mac_dest_e  dest;
  } mac_step_t;

  // M = [[a2 d1 - b2 c1, b2 a1 - a2 b1], [c2 d1 - d2 c1, d2 a1 - c2 b1]], A = trace^2 and
  // B = diff^2 + 4 upper lower = trace^2 - 4 det M. B is formed from the small entries directly
  // and not as a difference of two large products, which would leave only the square root of
  // the rounding error for a small DGD.
  localparam mac_step_t PROGRAM[STEPS] = '{
      '{4'(REG_A2), 4'(REG_D1), OP_LOAD, DEST_NONE},
      '{4'(REG_B2), 4'(REG_C1), OP_SUB, DEST_NONE},
      '{4'(REG_C2), 4'(REG_B1), OP_ADD, DEST_NONE},
      '{4'(REG_D2), 4'(REG_A1), OP_SUB, DEST_DIFF},
      '{4'(REG_A2), 4'(REG_D1), OP_LOAD, DEST_NONE},
      '{4'(REG_B2), 4'(REG_C1), OP_SUB, DEST_NONE},
      '{4'(REG_C2), 4'(REG_B1), OP_SUB, DEST_NONE},
      '{4'(REG_D2), 4'(REG_A1), OP_ADD, DEST_TRACE},
      '{4'(REG_B2), 4'(REG_A1), OP_LOAD, DEST_NONE},
      '{4'(REG_A2), 4'(REG_B1), OP_SUB, DEST_UPPER},
      '{4'(REG_C2), 4'(REG_D1), OP_LOAD, DEST_NONE},
      '{4'(REG_D2), 4'(REG_C1), OP_SUB, DEST_LOWER},
      '{4'(REG_TRACE), 4'(REG_TRACE), OP_LOAD, DEST_A},
      '{4'(REG_DIFF), 4'(REG_DIFF), OP_LOAD, DEST_NONE},
      '{4'(REG_UPPER), 4'(REG_LOWER), OP_ADD4, DEST_B}
  };

  // NORMALIZATION
  // Returns the right shift that brings values whose OR of one's-complement magnitudes is
  // given into a signed word of width target. Small values are left as they are.
  function automatic logic [SHIFT_W-1:0] norm_shift(input logic [MAC_W-1:0] magnitude,
                                                    input int target);
    logic [SHIFT_W-1:0] shift;
    shift = '0;
    for (int bit_index = 0; bit_index < MAC_W; bit_index++) begin
      if (magnitude[bit_index] && bit_index + 2 > target) begin
        shift = SHIFT_W'(bit_index + 2 - target);
      end
    end
    return shift;
  endfunction

  function automatic logic [MAC_W-1:0] magnitude_bits(input logic signed [MAC_W-1:0] value);
    return value ^ {MAC_W{value[MAC_W-1]}};
  endfunction

  // SEQUENCER
  // A run starts when the engine is idle and a load pulse arrives or arrived while it was busy.
  state_e                 state_q;
  logic   [  COUNT_W-1:0] count_q;
  logic   [SEGMENT_W-1:0] segment_q;
  logic                   pending_q;
  logic                   start;
  logic                   last_segment;

  assign start        = state_q == IDLE && (adapt_dgd_taps_load || pending_q);
  assign last_segment = segment_q == SEGMENT_W'(SEGMENTS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= IDLE;
      count_q   <= '0;
      segment_q <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= !start && (pending_q || adapt_dgd_taps_load);
      count_q   <= count_q + 1'b1;
      case (state_q)
        IDLE: begin
          count_q   <= '0;
          segment_q <= '0;
          if (start) state_q <= DFT;
        end
        DFT: begin
          if (count_q == COUNT_W'(DFT_LEN - 1)) begin
            state_q <= NORM_W;
            count_q <= '0;
          end
        end
        NORM_W: begin
          if (count_q == COUNT_W'(1)) begin
            state_q <= MAC_M;
            count_q <= '0;
          end
        end
        MAC_M: begin
          if (count_q == COUNT_W'(MAC_M_LEN - 1)) begin
            state_q <= NORM_P;
            count_q <= '0;
          end
        end
        NORM_P: begin
          if (count_q == COUNT_W'(1)) begin
            state_q <= MAC_AB;
            count_q <= '0;
          end
        end
        MAC_AB: begin
          if (count_q == COUNT_W'(MAC_AB_LEN - 1)) begin
            state_q <= NORM_AB;
            count_q <= '0;
          end
        end
        NORM_AB: begin
          if (count_q == COUNT_W'(1)) begin
            state_q <= MAGNITUDE_A;
            count_q <= '0;
          end
        end
        MAGNITUDE_A: begin
          if (count_q == COUNT_W'(CORDIC_LEN - 1)) begin
            state_q <= MAGNITUDE_B;
            count_q <= '0;
          end
        end
        MAGNITUDE_B: begin
          if (count_q == COUNT_W'(CORDIC_LEN - 1)) begin
            state_q <= ROOT;
            count_q <= '0;
          end
        end
        ROOT: begin
          if (count_q == COUNT_W'(ROOT_HOLD_LEN - 1)) begin
            state_q <= ANGLE;
            count_q <= '0;
          end
        end
        ANGLE: begin
          if (count_q == COUNT_W'(CORDIC_LEN - 1)) begin
            state_q <= ACCUMULATE;
            count_q <= '0;
          end
        end
        ACCUMULATE: begin
          count_q <= '0;
          if (last_segment) begin
            state_q <= SCALE;
          end else begin
            state_q   <= MAC_M;
            segment_q <= segment_q + 1'b1;
          end
        end
        SCALE: begin
          if (count_q == COUNT_W'(1)) begin
            state_q <= IDLE;
            count_q <= '0;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  // DFT AT SEVEN FREQUENCIES
  logic dft_issue;
  dft_t [FREQS-1:0][ENTRIES-1:0] sum_q;

  assign dft_issue = state_q == DFT && count_q < COUNT_W'(PASSES * ENTRIES * NTAP);

  kd_dgd_dft #(
      .PASSES   (PASSES),
      .PASS_STEP(PASS_STEP),
      .DFT_W    (DFT_W)
  ) u_dft (
      .clk          (clk),
      .rst_n        (rst_n),
      .dgd_dft_start(start),
      .dgd_dft_taps (adapt_dgd_taps),
      .dgd_dft_align(frame_dgd_align),
      .dgd_dft_issue(dft_issue),
      .dft_dgd_sums (sum_q)
  );

  // BLOCK NORMALIZATION
  // Each group shares one shift, which leaves the estimate unchanged because it is a ratio. The
  // DFT sums are shifted as they are fetched, so they need no second copy.
  logic  [FREQS-1:0][MAC_W-1:0] freq_magnitude;
  logic  [MAC_W-1:0]            w_magnitude;
  logic  [MAC_W-1:0]            p_magnitude;
  logic  [MAC_W-1:0]            ab_magnitude;
  logic  [FREQS-1:0][MAC_W-1:0] freq_magnitude_q;
  wide_t                        trace_q;
  wide_t                        diff_q;
  wide_t                        upper_q;
  wide_t                        lower_q;
  wide_t                        a_q;
  wide_t                        b_q;

  always_comb begin
    w_magnitude = '0;
    for (int freq = 0; freq < FREQS; freq++) begin
      freq_magnitude[freq] = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        freq_magnitude[freq] = freq_magnitude[freq] | magnitude_bits(
            MAC_W'(sum_q[freq][entry].re)) | magnitude_bits(MAC_W'(sum_q[freq][entry].im));
      end
      w_magnitude = w_magnitude | freq_magnitude_q[freq];
    end
    p_magnitude = magnitude_bits(trace_q.re) | magnitude_bits(trace_q.im) |
        magnitude_bits(diff_q.re) | magnitude_bits(diff_q.im) | magnitude_bits(upper_q.re) |
        magnitude_bits(upper_q.im) | magnitude_bits(lower_q.re) | magnitude_bits(lower_q.im);
    ab_magnitude = magnitude_bits(a_q.re) | magnitude_bits(a_q.im) | magnitude_bits(b_q.re) |
        magnitude_bits(b_q.im);
  end

  logic [SHIFT_W-1:0] shift_w_q;
  logic [SHIFT_W-1:0] shift_q;

  always_ff @(posedge clk) begin
    if (state_q == NORM_W && count_q == '0) freq_magnitude_q <= freq_magnitude;
    if (state_q == NORM_W && count_q == COUNT_W'(1)) shift_w_q <= norm_shift(w_magnitude, MANT_W);
    if (state_q == NORM_AB) begin
      shift_q <= norm_shift(ab_magnitude, CORDIC_IN_W);
    end else begin
      shift_q <= norm_shift(p_magnitude, MANT_W);
    end
  end

  mant_t [PRODUCT_REGS-1:0] operand_q;  // trace, diff, upper, lower
  logic signed [CORDIC_IN_W-1:0] a_re_q, a_im_q, b_re_q, b_im_q;

  always_ff @(posedge clk) begin
    if (count_q == COUNT_W'(1)) begin
      if (state_q == NORM_P) begin
        operand_q[REG_TRACE-REG_TRACE].re <= MANT_W'(trace_q.re >>> shift_q);
        operand_q[REG_TRACE-REG_TRACE].im <= MANT_W'(trace_q.im >>> shift_q);
        operand_q[REG_DIFF-REG_TRACE].re  <= MANT_W'(diff_q.re >>> shift_q);
        operand_q[REG_DIFF-REG_TRACE].im  <= MANT_W'(diff_q.im >>> shift_q);
        operand_q[REG_UPPER-REG_TRACE].re <= MANT_W'(upper_q.re >>> shift_q);
        operand_q[REG_UPPER-REG_TRACE].im <= MANT_W'(upper_q.im >>> shift_q);
        operand_q[REG_LOWER-REG_TRACE].re <= MANT_W'(lower_q.re >>> shift_q);
        operand_q[REG_LOWER-REG_TRACE].im <= MANT_W'(lower_q.im >>> shift_q);
      end
      if (state_q == NORM_AB) begin
        a_re_q <= CORDIC_IN_W'(a_q.re >>> shift_q);
        a_im_q <= CORDIC_IN_W'(a_q.im >>> shift_q);
        b_re_q <= CORDIC_IN_W'(b_q.re >>> shift_q);
        b_im_q <= CORDIC_IN_W'(b_q.im >>> shift_q);
      end
    end
  end

  // COMPLEX MULTIPLY-ACCUMULATE
  logic            mac_issue;
  logic      [3:0] mac_index;
  mac_step_t       step;

  assign mac_issue = (state_q == MAC_M && count_q < COUNT_W'(STEPS_M))
      || (state_q == MAC_AB && count_q < COUNT_W'(STEPS - STEPS_M));
  assign mac_index = (state_q == MAC_AB) ? 4'(STEPS_M) + 4'(count_q) : 4'(count_q);
  assign step = PROGRAM[mac_index];

  logic valid_m1, valid_m2, valid_m3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
      valid_m3 <= 1'b0;
    end else begin
      valid_m1 <= mac_issue;
      valid_m2 <= valid_m1;
      valid_m3 <= valid_m2;
    end
  end

  // operands, DFT sums of the segment's two frequencies shifted as they are fetched
  localparam int PORTS = 2;  // x and y

  logic  [3:0] port_index  [PORTS];
  mant_t       port_operand[PORTS];

  assign port_index[0] = step.x;
  assign port_index[1] = step.y;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [FREQ_W-1:0] freq;
      dft_t              sum;
      freq = (port_index[port] < 4'(REG_A2)) ? FREQ_W'(segment_q) : FREQ_W'(segment_q) + 1'b1;
      sum  = sum_q[freq][port_index[port][ENTRY_W-1:0]];
      if (port_index[port] < 4'(REG_TRACE)) begin
        port_operand[port].re = MANT_W'(sum.re >>> shift_w_q);
        port_operand[port].im = MANT_W'(sum.im >>> shift_w_q);
      end else begin
        port_operand[port] = operand_q[2'(port_index[port]-4'(REG_TRACE))];
      end
    end
  end

  // the first operand negated for a subtraction
  logic signed [OPERAND_W-1:0] x_re_m1, x_im_m1;
  logic signed [MANT_W-1:0] y_re_m1, y_im_m1;
  mac_op_e op_m1, op_m2, op_m3;
  mac_dest_e dest_m1, dest_m2, dest_m3;

  always_ff @(posedge clk) begin
    if (step.op == OP_SUB) begin
      x_re_m1 <= -OPERAND_W'(port_operand[0].re);
      x_im_m1 <= -OPERAND_W'(port_operand[0].im);
    end else begin
      x_re_m1 <= OPERAND_W'(port_operand[0].re);
      x_im_m1 <= OPERAND_W'(port_operand[0].im);
    end
    y_re_m1 <= port_operand[1].re;
    y_im_m1 <= port_operand[1].im;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_m1   <= OP_LOAD;
      dest_m1 <= DEST_NONE;
      op_m2   <= OP_LOAD;
      dest_m2 <= DEST_NONE;
      op_m3   <= OP_LOAD;
      dest_m3 <= DEST_NONE;
    end else begin
      op_m1   <= step.op;
      dest_m1 <= step.dest;
      op_m2   <= op_m1;
      dest_m2 <= dest_m1;
      op_m3   <= op_m2;
      dest_m3 <= dest_m2;
    end
  end

  // four products, alone in their stage
  logic signed [PROD_W-1:0] rr_m2, ii_m2, ri_m2, ir_m2;

  always_ff @(posedge clk) begin
    rr_m2 <= x_re_m1 * y_re_m1;
    ii_m2 <= x_im_m1 * y_im_m1;
    ri_m2 <= x_re_m1 * y_im_m1;
    ir_m2 <= x_im_m1 * y_re_m1;
  end

  // complex product, times four for the off-diagonal term of B
  wide_t term_m3;

  always_ff @(posedge clk) begin
    term_m3.re <= (MAC_W'(rr_m2) - MAC_W'(ii_m2)) <<< ((op_m2 == OP_ADD4) ? 2 : 0);
    term_m3.im <= (MAC_W'(ri_m2) + MAC_W'(ir_m2)) <<< ((op_m2 == OP_ADD4) ? 2 : 0);
  end

  // accumulator and results
  wide_t acc_q;
  wide_t acc_next;

  always_comb begin
    if (op_m3 == OP_LOAD) begin
      acc_next = term_m3;
    end else begin
      acc_next.re = acc_q.re + term_m3.re;
      acc_next.im = acc_q.im + term_m3.im;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m3) begin
      acc_q <= acc_next;
      case (dest_m3)
        DEST_TRACE: trace_q <= acc_next;
        DEST_DIFF:  diff_q <= acc_next;
        DEST_UPPER: upper_q <= acc_next;
        DEST_LOWER: lower_q <= acc_next;
        DEST_A:     a_q <= acc_next;
        DEST_B:     b_q <= acc_next;
        default:    ;
      endcase
    end
  end

  // MAGNITUDES, ROOTS AND ANGLE
  // One CORDIC and one square root serve both magnitudes in turn. The root of K|A| runs while
  // the CORDIC works on B, and it is held while the root of K|B| runs. The CORDIC gain and the
  // shared root scaling cancel in the final angle.

  logic                            magnitude_phase;
  logic                            cordic_load;
  logic                            cordic_iterate;
  logic        [CORDIC_STEP_W-1:0] cordic_step;
  logic signed [  CORDIC_IN_W-1:0] cordic_x;
  logic signed [  CORDIC_IN_W-1:0] cordic_y;
  logic        [      COORD_W-1:0] cordic_magnitude;
  logic        [        NCO_W-1:0] cordic_angle;
  logic        [       ROOT_W-1:0] root;
  logic        [       ROOT_W-1:0] root_q;
  logic        [       ROOT_W-1:0] root_a_q;
  logic                            sqrt_load;
  logic                            sqrt_iterate;

  assign magnitude_phase = state_q == MAGNITUDE_A || state_q == MAGNITUDE_B;
  assign cordic_load     = (magnitude_phase || state_q == ANGLE) && count_q == '0;
  assign cordic_iterate  = (magnitude_phase || state_q == ANGLE) && count_q != '0;
  assign cordic_step     = CORDIC_STEP_W'(count_q - 1'b1);

  always_comb begin
    case (state_q)
      MAGNITUDE_A: begin
        cordic_x = a_re_q;
        cordic_y = a_im_q;
      end
      MAGNITUDE_B: begin
        cordic_x = b_re_q;
        cordic_y = b_im_q;
      end
      default: begin
        cordic_x = CORDIC_IN_W'({root_a_q, ANGLE_IN_SHIFT'(0)});
        cordic_y = CORDIC_IN_W'({root_q, ANGLE_IN_SHIFT'(0)});
      end
    endcase
  end

  kd_dgd_cordic #(
      .IN_W(CORDIC_IN_W)
  ) u_cordic (
      .clk                 (clk),
      .dgd_cordic_load     (cordic_load),
      .dgd_cordic_iterate  (cordic_iterate),
      .dgd_cordic_step     (cordic_step),
      .dgd_cordic_x        (cordic_x),
      .dgd_cordic_y        (cordic_y),
      .cordic_dgd_magnitude(cordic_magnitude),
      .cordic_dgd_angle    (cordic_angle)
  );

  // sqrt(K|A|) starts as the CORDIC takes B, sqrt(K|B|) once B is done. The root of A must end
  // with the CORDIC pass on B.
  if (ROOT_LEN != CORDIC_LEN) begin : g_root_length
    $error("kd_dgd: the square root and the CORDIC need the same number of clocks");
  end

  assign sqrt_load = (state_q == MAGNITUDE_B || state_q == ROOT) && count_q == '0;
  assign sqrt_iterate = (state_q == MAGNITUDE_B || state_q == ROOT) && count_q != '0
      && count_q < COUNT_W'(ROOT_LEN);

  kd_dgd_sqrt #(
      .RADICAND_W(RADICAND_W)
  ) u_sqrt (
      .clk              (clk),
      .dgd_sqrt_load    (sqrt_load),
      .dgd_sqrt_iterate (sqrt_iterate),
      .dgd_sqrt_radicand({cordic_magnitude, (RADICAND_W - COORD_W)'(0)}),
      .sqrt_dgd_root    (root)
  );

  // The root of B passes a register of its own before the CORDIC input select, so the select
  // starts from a flop on both inputs. ROOT lasts one clock longer for it.
  always_ff @(posedge clk) begin
    if (state_q == ROOT && count_q == '0) root_a_q <= root;
    root_q <= root;
  end

  // SEGMENT SUM
  // The angle of (sqrt|A|, sqrt|B|) lies in the first quadrant. A value just below zero from the
  // last CORDIC step counts as zero, and so does a segment with A and B both zero.
  logic [    ANGLE_W-1:0] angle;
  logic                   degenerate;
  logic [   WEIGHT_W-1:0] weight;
  logic [ANGLE_SUM_W-1:0] weighted;
  logic [ANGLE_SUM_W-1:0] angle_sum_q;

  assign angle = cordic_angle[NCO_W-1] ? '0 : cordic_angle[NCO_W-1-:ANGLE_W];
  assign degenerate = root_a_q == '0 && root_q == '0;
  assign weight = (segment_q < SEGMENT_W'(SEGMENTS / 2)) ? WEIGHT_W'(segment_q) + 1'b1
      : WEIGHT_W'(SEGMENT_W'(SEGMENTS) - segment_q);
  assign weighted = (weight[0] ? ANGLE_SUM_W'(angle) : '0)
      + (weight[1] ? ANGLE_SUM_W'({angle, 1'b0}) : '0);

  always_ff @(posedge clk) begin
    if (start) begin
      angle_sum_q <= '0;
    end else if (state_q == ACCUMULATE && !degenerate) begin
      angle_sum_q <= angle_sum_q + weighted;
    end
  end

  // SCALE TO 0.1 PS
  logic [ANGLE_SUM_W+DGD_SCALE_W-1:0] scaled_q;

  always_ff @(posedge clk) begin
    if (state_q == SCALE && count_q == '0) begin
      scaled_q <= angle_sum_q * DGD_SCALE_W'(DGD_SCALE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dgd_ctrl_value <= '0;
    end else if (state_q == SCALE && count_q == COUNT_W'(1)) begin
      dgd_ctrl_value <= DGD_W'((scaled_q + (ANGLE_SUM_W + DGD_SCALE_W)'(1 << (SCALE_SHIFT - 1)))
          >> SCALE_SHIFT);
    end
  end

endmodule
