// Sizes, types and known-symbol tables of the superframe search.
package kd_frame_pkg;

  import kd_pkg::*;
  import kd_seq_pkg::*;

  // QUANTIZED SYMBOLS
  localparam int ZQ_W = 6;  // z / 64, rounded and saturated
  localparam int ZQ_SHIFT = 6;
  localparam int PRODUCT_W = 2 * ZQ_W + 2;  // one component of a * conj(b)
  localparam int POWER_W = 2 * ZQ_W;  // |a|^2, at most 2048

  typedef struct packed {
    logic signed [ZQ_W-1:0] re;
    logic signed [ZQ_W-1:0] im;
  } kd_frame_zq_t;

  // AUTOCORRELATION
  localparam int HALF_WORDS = TRAIN_HALF / P;  // words in one training half
  localparam int WINDOW_W = 22;  // modular window sums
  localparam int SQUARE_IN_W = 15;  // window sums >>> 5 before squaring
  localparam int SQUARE_SHIFT = 5;
  localparam int MAGNITUDE_W = 2 * SQUARE_IN_W + 1;
  localparam int DETECT_SHIFT = 4;  // 16 |C|^2 >= E^2, normalized correlation 1/2
  localparam int DETECT_ENERGY_FLOOR = 64;  // E' of a mean |zq|^2 of 8
  localparam int LANE_W = $clog2(P);

  // FINE SEARCH
  localparam int SPAN = 8;  // +/- symbols around the expected start
  localparam int NCAND = 2 * SPAN + 1;
  localparam int NREF = 4;  // X, Y, conj X, conj Y
  localparam int NMETRIC = NCAND * NREF;
  localparam int METRIC_INDEX_W = $clog2(NMETRIC);
  localparam int FINE_LEN = TRAIN_LEN + 2 * SPAN;  // aligned symbols 0..271
  localparam int FINE_WORDS = (FINE_LEN - 1) / P + 1;
  localparam int FINE_WORD_W = $clog2(FINE_WORDS + 1);
  localparam int DIFF_W = 11;  // z(n) conj(z(n-1)) >>> 2
  localparam int DIFF_SHIFT = 2;
  localparam int FINE_SUM_W = 20;
  localparam int FINE_ENERGY_W = 21;
  localparam int FINE_MAG_W = FINE_SUM_W + 1;
  localparam int FINE_METRIC_SHIFT = 3;
  localparam int FINE_ENERGY_SHIFT = 6;
  localparam int FINE_ENERGY_FLOOR = 32;  // F >> 6 of a mean |zq|^2 of 8
  localparam int FINE_SQUARE_IN_W = 16;
  localparam int ENERGY_FIRST = SPAN + 1;  // aligned index of k = 1 at offset 0
  localparam int ENERGY_LAST = SPAN + TRAIN_LEN - 1;
  localparam int CODE_LEN = FINE_WORDS * P + 2 * SPAN;
  localparam int FINE_LANE_W = 2 * DIFF_W + POWER_W;  // u.re, u.im, |z|^2
  localparam int FINE_TREE_W = DIFF_W + LANE_W;  // one metric summed over a word
  localparam int FINE_ENERGY_IN_W = POWER_W + 1;

  // QUADRANT
  localparam int QUAD_SUM_W = 24;

  // NOISE ESTIMATE
  // Every sum saturates. One superframe of pilots at the symbol clamp stays below each maximum:
  // 252 x 5,760 for R, 252 x 4,073 for S and 252 x 16,588,800 for E.
  localparam int NOISE_TERM_W = SYM_W + 1;  // Re(c conj(u))
  localparam int ENERGY_TERM_W = 2 * SYM_W + 1;  // |c|^2, signed for the adder tree
  localparam int PILOT_ROOT_W = 12;  // root of a pilot energy below 2^24
  localparam int NOISE_R_W = 21;  // corner sum R
  localparam int NOISE_S_W = 20;  // magnitude sum S
  localparam int NOISE_E_W = 32;  // energy sum E
  localparam int NOISE_W = 42;  // 504 E
  localparam int MANT_W = 16;  // normalized mantissa, 1.15
  localparam int EXP_W = $clog2(NOISE_W);
  localparam int RECIP_W = 18;  // reciprocal, 1.17
  localparam int PILOT_SLOTS = P >= PILOT_SPACING ? P / PILOT_SPACING : 1;
  localparam int PILOT_INDEX_W = 8;

  // PILOT AGREEMENT
  localparam int AGREE_GROUP = 64;  // pilots per verdict
  localparam int AGREE_CHANGE_MAX = 16;  // turn changes a QPSK group of a right link may hold
  localparam int AGREE_LONE_MAX = 15;  // lone pilots a 16QAM group of a right link may hold
  localparam int AGREE_SETTLE = 64;  // clocks from a coarse offset or quadrant to the CPR output
  localparam logic [15:0] SCALE_FACTOR = 16'd15876;  // 504^2 / 16
  localparam logic [15:0] SNR_QAM_FACTOR = 16'd36409;  // 5/9 in 0.16

  // 1 / (1 + (i + 0.5) / 16) in 1.17, the Newton start for a mantissa in [1 + i/16, 1 + (i+1)/16)
  localparam logic [15:0][RECIP_W-1:0] RECIP_SEED = {
    18'd66576,
    18'd68759,
    18'd71090,
    18'd73584,
    18'd76260,
    18'd79138,
    18'd82241,
    18'd85598,
    18'd89241,
    18'd93207,
    18'd97542,
    18'd102300,
    18'd107546,
    18'd113360,
    18'd119837,
    18'd127100
  };

  function automatic logic signed [ENERGY_TERM_W-1:0] symbol_energy(input kd_sym_t value);
    logic signed [ENERGY_TERM_W-1:0] re;
    logic signed [ENERGY_TERM_W-1:0] im;
    re = ENERGY_TERM_W'(value.re);
    im = ENERGY_TERM_W'(value.im);
    return re * re + im * im;
  endfunction

  // |Re(c)| + |Im(c)|, the projection on the corner of the quadrant that c is in
  function automatic logic signed [NOISE_TERM_W-1:0] corner_term(input kd_sym_t value);
    logic signed [NOISE_TERM_W-1:0] re;
    logic signed [NOISE_TERM_W-1:0] im;
    re = NOISE_TERM_W'(value.re);
    im = NOISE_TERM_W'(value.im);
    return (re < 0 ? -re : re) + (im < 0 ? -im : im);
  endfunction

  // Re(c conj(u)) for u = (1 - 2 c0) + j (1 - 2 c1), or its conjugate
  function automatic logic signed [NOISE_TERM_W-1:0] known_term(input kd_sym_t value,
                                                                 input logic [1:0] bits,
                                                                 input logic conj);
    logic signed [NOISE_TERM_W-1:0] re;
    logic signed [NOISE_TERM_W-1:0] im;
    re = NOISE_TERM_W'(value.re);
    im = NOISE_TERM_W'(value.im);
    return (bits[0] ? -re : re) + ((bits[1] ^ conj) ? -im : im);
  endfunction

  // CORDIC
  localparam int CORDIC_IN_W = FINE_SUM_W + 1;
  localparam int CORDIC_W = CORDIC_IN_W + 3;
  localparam int CORDIC_STEPS = 18;
  localparam int CORDIC_STAGES = CORDIC_STEPS / 2;

  // atan(2^-i) in NCO units, 2*pi = 2^24
  localparam logic [CORDIC_STEPS-1:0][NCO_W-1:0] CORDIC_ATAN = {
    24'd20,
    24'd41,
    24'd81,
    24'd163,
    24'd326,
    24'd652,
    24'd1304,
    24'd2608,
    24'd5215,
    24'd10430,
    24'd20860,
    24'd41718,
    24'd83416,
    24'd166669,
    24'd332050,
    24'd654136,
    24'd1238021,
    24'd2097152
  };

  // TRAINING TABLES
  typedef logic [2:0] code_t;  // valid, quadrant step
  typedef code_t [CODE_LEN-1:0] code_table_t;

  // Quadrant of training symbol k: 0 for (+,+), 1 for (-,+), 2 for (-,-), 3 for (+,-).
  // Quadrant of a sign pair, counted counter-clockwise from the first quadrant.
  function automatic logic [1:0] sign_quadrant(input logic negative_re, input logic negative_im);
    case ({negative_re, negative_im})
      2'b00:   return 2'd0;
      2'b10:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [1:0] train_quadrant(input logic pol, input int k);
    int index;
    index = k % TRAIN_HALF;
    return pol ? sign_quadrant(TRAIN_Y[2*index], TRAIN_Y[2*index+1]) :
        sign_quadrant(TRAIN_X[2*index], TRAIN_X[2*index+1]);
  endfunction

  // Entry t holds the differential reference of training index k = t - 2*SPAN.
  function automatic code_table_t diff_table(input logic pol);
    code_table_t table_out;
    for (int entry = 0; entry < CODE_LEN; entry++) begin
      int k;
      k = entry - 2 * SPAN;
      if (k >= 1 && k < TRAIN_LEN) begin
        table_out[entry] = {1'b1, 2'(train_quadrant(pol, k) - train_quadrant(pol, k - 1))};
      end else begin
        table_out[entry] = '0;
      end
    end
    return table_out;
  endfunction

  localparam code_table_t DIFF_X = diff_table(1'b0);
  localparam code_table_t DIFF_Y = diff_table(1'b1);

endpackage
