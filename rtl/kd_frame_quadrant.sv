// Training correlation at the phase-search output, for the initial quadrant.
module kd_frame_quadrant
  import kd_pkg::*;
  import kd_seq_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t [P-1:0] cpr_quadrant_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_sb_t          cpr_quadrant_sb,      // tag and commit are not used
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            frame_quadrant_hold,  // loss of signal
    input logic            frame_quadrant_pol,   // reference polarization, 1 = Y
    input logic            frame_quadrant_conj,

    output logic                         quadrant_frame_done,    // one clock
    output logic                         quadrant_frame_clean,
    output logic        [           1:0] quadrant_frame_value
);

  localparam int TERM_W = SYM_W + 1;
  localparam int TREE_W = TERM_W + LANE_W;
  localparam int TREE_STAGES = ($clog2(P) + 1) / 2;
  localparam int TABLE_W = 2 * TRAIN_HALF;

  // REFERENCE AND MASK
  // Lane l holds superframe symbol pos + l, so the training table is rotated by pos.
  logic [2*TABLE_W-1:0] table_twice;
  logic [      2*P-1:0] reference_bits;
  logic [        P-1:0] in_training;
  logic                 has_first;
  logic                 has_last;

  always_comb begin
    table_twice    = frame_quadrant_pol ? {TRAIN_Y, TRAIN_Y} : {TRAIN_X, TRAIN_X};
    reference_bits = (2 * P)'(table_twice >> (2 * cpr_quadrant_sb.pos[6:0]));
    has_first      = 1'b0;
    has_last       = 1'b0;
    for (int lane = 0; lane < P; lane++) begin
      logic [SF_POS_W-1:0] symbol;
      symbol            = cpr_quadrant_sb.pos + SF_POS_W'(lane);
      in_training[lane] = cpr_quadrant_sb.pos_valid && symbol < SF_POS_W'(TRAIN_LEN);
      if (cpr_quadrant_sb.pos_valid && symbol == '0) begin
        has_first = 1'b1;
      end
      if (cpr_quadrant_sb.pos_valid && symbol == SF_POS_W'(TRAIN_LEN - 1)) begin
        has_last = 1'b1;
      end
    end
  end

  // LANE INPUT REGISTERS
  // The terms are formed behind these flops, so the position decode ends at a register of this
  // module and not at a lane port.
  kd_sym_t [P-1:0] symbol_q1;
  logic [2*P-1:0] reference_bits_q1;
  logic [P-1:0] in_training_q1;
  logic conj_q1;

  always_ff @(posedge clk) begin
    symbol_q1         <= cpr_quadrant_data;
    reference_bits_q1 <= reference_bits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_training_q1 <= '0;
      conj_q1        <= 1'b0;
    end else begin
      in_training_q1 <= in_training;
      conj_q1        <= frame_quadrant_conj;
    end
  end

  // TERMS
  logic signed [TERM_W-1:0] term_re_q1[P];
  logic signed [TERM_W-1:0] term_im_q1[P];

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    kd_frame_quadrant_lane u_lane (
        .quadrant_lane_symbol_q1  (symbol_q1[lane]),
        .quadrant_lane_bits_q1    (reference_bits_q1[2*lane+:2]),
        .quadrant_lane_training_q1(in_training_q1[lane]),
        .quadrant_lane_conj_q1    (conj_q1),
        .lane_quadrant_re_q1      (term_re_q1[lane]),
        .lane_quadrant_im_q1      (term_im_q1[lane])
    );
  end

  logic signed [TREE_W-1:0] word_re;
  logic signed [TREE_W-1:0] word_im;

  kd_frame_tree #(
      .COUNT(P),
      .IN_W (TERM_W)
  ) u_tree_re (
      .clk     (clk),
      .tree_in (term_re_q1),
      .tree_out(word_re)
  );

  kd_frame_tree #(
      .COUNT(P),
      .IN_W (TERM_W)
  ) u_tree_im (
      .clk     (clk),
      .tree_in (term_im_q1),
      .tree_out(word_im)
  );

  // ACCUMULATION
  // The window opens on the word with symbol 0 and closes on the word with symbol 255.
  logic                         sum_add;
  logic                         sum_restart;
  logic                         sum_done;
  logic                         sum_clean;
  logic signed [QUAD_SUM_W-1:0] sum_re;
  logic signed [QUAD_SUM_W-1:0] sum_im;

  // WINDOW FLAGS
  // The first clock of the window's flag delay is taken here, so the position compares end at a
  // register of this module and not at a port of the window.
  logic flag_active_q;
  logic flag_first_q;
  logic flag_last_q;
  logic flag_clean_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_active_q <= 1'b0;
      flag_first_q  <= 1'b0;
      flag_last_q   <= 1'b0;
      flag_clean_q  <= 1'b0;
    end else begin
      flag_active_q <= |in_training;
      flag_first_q  <= has_first;
      flag_last_q   <= has_last;
      flag_clean_q  <= cpr_quadrant_sb.valid && cpr_quadrant_sb.clean && !frame_quadrant_hold;
    end
  end

  kd_frame_window #(
      .DELAY(TREE_STAGES)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_active   (flag_active_q),
      .window_first    (flag_first_q),
      .window_last     (flag_last_q),
      .window_clean    (flag_clean_q),
      .window_add      (sum_add),
      .window_restart  (sum_restart),
      .window_done     (sum_done),
      .window_all_clean(sum_clean)
  );

  always_ff @(posedge clk) begin
    if (sum_add) begin
      sum_re <= (sum_restart ? '0 : sum_re) + QUAD_SUM_W'(word_re);
      sum_im <= (sum_restart ? '0 : sum_im) + QUAD_SUM_W'(word_im);
    end
  end

  // DECISION
  // Quadrant q means the training shows up turned by q * 90 degrees.
  logic [QUAD_SUM_W-1:0] abs_re;
  logic [QUAD_SUM_W-1:0] abs_im;

  assign abs_re = sum_re[QUAD_SUM_W-1] ? QUAD_SUM_W'(-sum_re) : QUAD_SUM_W'(sum_re);
  assign abs_im = sum_im[QUAD_SUM_W-1] ? QUAD_SUM_W'(-sum_im) : QUAD_SUM_W'(sum_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrant_frame_done  <= 1'b0;
      quadrant_frame_clean <= 1'b0;
      quadrant_frame_value <= '0;
    end else begin
      quadrant_frame_done <= sum_done;
      if (sum_done) begin
        quadrant_frame_clean <= sum_clean;
        if (abs_re >= abs_im) begin
          quadrant_frame_value <= sum_re[QUAD_SUM_W-1] ? 2'd2 : 2'd0;
        end else begin
          quadrant_frame_value <= sum_im[QUAD_SUM_W-1] ? 2'd3 : 2'd1;
        end
      end
    end
  end

endmodule
