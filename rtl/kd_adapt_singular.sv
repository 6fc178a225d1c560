// Zero-lag cross-correlation of the two outputs over 64 blocks, for the singularity test.
module kd_adapt_singular
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  kd_sym_t     [NPOL-1:0][BLOCK-1:0]       symbol_s10,
    input  logic                                    measure_s10,
    input  logic                                    restart,
    output logic                                    singular_s16  // request before the restart
);

  localparam int PRODUCT_W = 2 * (SYM_W - 4) + 1;
  localparam int QUAD_W = PRODUCT_W + 2;
  localparam int WORD_W = PRODUCT_W + 4;
  localparam int WINDOW_WORDS = 64;
  localparam int COUNT_W = $clog2(WINDOW_WORDS);
  localparam int CORR_W = WORD_W + COUNT_W;  // 27 bits
  localparam int DROP = 9;
  localparam int SCALED_W = CORR_W - DROP;
  localparam int SQUARE_W = 2 * SCALED_W;
  localparam int FLOOR = 256;

  typedef struct packed {
    logic signed [CORR_W-1:0] corr_re;
    logic signed [CORR_W-1:0] corr_im;
    logic signed [CORR_W-1:0] energy_x;
    logic signed [CORR_W-1:0] energy_y;
  } sums_t;

  // STAGE 10: PRODUCTS OF THE COARSE SYMBOLS
  logic signed [PRODUCT_W-1:0] lane_product_s11[BLOCK][4];
  logic signed [PRODUCT_W-1:0] product_s11[4][BLOCK];
  logic                        live_s11;

  for (genvar lane = 0; lane < BLOCK; lane++) begin : g_lane
    kd_adapt_singular_symbol u_symbol (
        .clk         (clk),
        .symbol_x_s10(symbol_s10[0][lane]),
        .symbol_y_s10(symbol_s10[1][lane]),
        .product_s11 (lane_product_s11[lane])
    );

    for (genvar kind = 0; kind < 4; kind++) begin : g_kind
      assign product_s11[kind][lane] = lane_product_s11[lane][kind];
    end
  end

  // STAGES 11 AND 12: BLOCK SUMS
  logic signed [QUAD_W-1:0] quad_s12[4][BLOCK/4];
  logic signed [WORD_W-1:0] word_s13[4];
  logic                     live_s12;
  logic                     live_s13;

  always_ff @(posedge clk) begin
    for (int kind = 0; kind < 4; kind++) begin
      for (int quad = 0; quad < BLOCK / 4; quad++) begin
        quad_s12[kind][quad] <= QUAD_W'(product_s11[kind][4*quad])
            + QUAD_W'(product_s11[kind][4*quad+1]) + QUAD_W'(product_s11[kind][4*quad+2])
            + QUAD_W'(product_s11[kind][4*quad+3]);
      end
      word_s13[kind] <= WORD_W'(quad_s12[kind][0]) + WORD_W'(quad_s12[kind][1])
          + WORD_W'(quad_s12[kind][2]) + WORD_W'(quad_s12[kind][3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s11 <= 1'b0;
      live_s12 <= 1'b0;
      live_s13 <= 1'b0;
    end else begin
      live_s11 <= measure_s10 && !restart;
      live_s12 <= live_s11 && !restart;
      live_s13 <= live_s12 && !restart;
    end
  end

  // STAGE 13: WINDOW
  sums_t              window_q;
  sums_t              window_next;
  sums_t              final_s14;
  logic [COUNT_W-1:0] count_q;
  logic               final_valid_s14;

  always_comb begin
    window_next.corr_re  = window_q.corr_re + CORR_W'(word_s13[0]);
    window_next.corr_im  = window_q.corr_im + CORR_W'(word_s13[1]);
    window_next.energy_x = window_q.energy_x + CORR_W'(word_s13[2]);
    window_next.energy_y = window_q.energy_y + CORR_W'(word_s13[3]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q        <= '0;
      count_q         <= '0;
      final_valid_s14 <= 1'b0;
    end else if (restart) begin
      window_q        <= '0;
      count_q         <= '0;
      final_valid_s14 <= 1'b0;
    end else begin
      final_valid_s14 <= live_s13 && (count_q == COUNT_W'(WINDOW_WORDS - 1));
      if (live_s13) begin
        count_q  <= count_q + 1'b1;
        window_q <= (count_q == COUNT_W'(WINDOW_WORDS - 1)) ? '0 : window_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live_s13 && count_q == COUNT_W'(WINDOW_WORDS - 1)) begin
      final_s14 <= window_next;
    end
  end

  // STAGES 14 TO 16: DECISION
  // 2 |C'|^2 >= EX' EY' is a normalized correlation of 1/2, compared without a divide.
  logic [SQUARE_W-1:0] square_re_s15;
  logic [SQUARE_W-1:0] square_im_s15;
  logic [SQUARE_W-1:0] energy_product_s15;
  logic                energy_ok_s15;
  logic                final_valid_s15;
  logic [SQUARE_W+1:0] correlation_s16;
  logic [SQUARE_W-1:0] energy_product_s16;
  logic                energy_ok_s16;
  logic                final_valid_s16;

  always_ff @(posedge clk) begin
    logic signed [SCALED_W-1:0] corr_re;
    logic signed [SCALED_W-1:0] corr_im;
    logic        [SCALED_W-1:0] energy_x;
    logic        [SCALED_W-1:0] energy_y;

    corr_re = SCALED_W'(final_s14.corr_re >>> DROP);
    corr_im = SCALED_W'(final_s14.corr_im >>> DROP);
    energy_x = SCALED_W'(final_s14.energy_x >>> DROP);
    energy_y = SCALED_W'(final_s14.energy_y >>> DROP);
    square_re_s15 <= SQUARE_W'(corr_re * corr_re);
    square_im_s15 <= SQUARE_W'(corr_im * corr_im);
    energy_product_s15 <= SQUARE_W'(energy_x) * SQUARE_W'(energy_y);
    energy_ok_s15 <= energy_x >= SCALED_W'(FLOOR) && energy_y >= SCALED_W'(FLOOR);

    correlation_s16 <= ((SQUARE_W + 2)'(square_re_s15) + (SQUARE_W + 2)'(square_im_s15)) << 1;
    energy_product_s16 <= energy_product_s15;
    energy_ok_s16 <= energy_ok_s15;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_s15 <= 1'b0;
      final_valid_s16 <= 1'b0;
    end else begin
      final_valid_s15 <= final_valid_s14 && !restart;
      final_valid_s16 <= final_valid_s15 && !restart;
    end
  end

  // The request register sits with the reinit logic in the parent, so that the restart of its
  // own cycle does not run through this module from input to output.
  assign singular_s16 = final_valid_s16 && energy_ok_s16
      && correlation_s16 >= (SQUARE_W + 2)'(energy_product_s16);

endmodule
