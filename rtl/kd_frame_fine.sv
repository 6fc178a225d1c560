// Differential training correlation against four references around an expected start.
module kd_frame_fine
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_frame_zq_t [       P-1:0] frame_fine_zq_s1,
    input logic                        frame_fine_live_s1,
    input logic                        frame_fine_clean_s1,
    input logic         [SF_POS_W-1:0] frame_fine_stream_s1,

    input logic                frame_fine_arm,     // one clock, takes the centre
    input logic                frame_fine_cancel,
    input logic [SF_POS_W-1:0] frame_fine_centre,  // expected stream position of symbol 0

    output logic                         fine_frame_done,       // one clock
    output logic                         fine_frame_clean,
    output logic                         fine_frame_over,
    output logic signed [           4:0] fine_frame_offset,     // -SPAN..+SPAN
    output logic        [           1:0] fine_frame_ref,        // [0] polarization Y, [1] conjugate
    output logic signed [FINE_SUM_W-1:0] fine_frame_metric_re,
    output logic signed [FINE_SUM_W-1:0] fine_frame_metric_im
);

  localparam int ROTATE_STAGES = ($clog2(P) + 1) / 2;
  localparam int TREE_STAGES = ($clog2(P) + 1) / 2;
  localparam int ARGMAX_STAGES = ($clog2(NMETRIC) + 1) / 2;
  localparam int COLUMNS = P + 2 * SPAN;  // lane minus candidate, shifted to 0..

  // DIFFERENTIAL PRODUCTS
  // Lane 0 takes lane P-1 of the previous word as its neighbour.
  kd_frame_zq_t                          last_s1;
  logic         [P-1:0][FINE_LANE_W-1:0] lane_s3;  // u.re, u.im, |z|^2
  logic         [P-1:0][FINE_LANE_W-1:0] lane_prev_s3;

  always_ff @(posedge clk) begin
    last_s1 <= frame_fine_zq_s1[P-1];
  end

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    kd_frame_fine_lane u_lane (
        .clk                (clk),
        .fine_lane_zq_s1    (frame_fine_zq_s1[lane]),
        .fine_lane_before_s1((lane == 0) ? last_s1 : frame_fine_zq_s1[(lane+P-1)%P]),
        .lane_fine_data_s3  (lane_s3[lane]),
        .lane_fine_prev_s3  (lane_prev_s3[lane])
    );
  end

  logic                live_s2;
  logic                live_s3;
  logic                clean_s2;
  logic                clean_s3;
  logic                clean_prev_s3;
  logic [SF_POS_W-1:0] stream_s2;
  logic [SF_POS_W-1:0] stream_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s2       <= 1'b0;
      live_s3       <= 1'b0;
      clean_s2      <= 1'b0;
      clean_s3      <= 1'b0;
      clean_prev_s3 <= 1'b0;
      stream_s2     <= '0;
      stream_s3     <= '0;
    end else begin
      live_s2       <= frame_fine_live_s1;
      live_s3       <= live_s2;
      clean_s2      <= frame_fine_clean_s1 && frame_fine_live_s1;
      clean_s3      <= clean_s2;
      clean_prev_s3 <= clean_s3;
      stream_s2     <= frame_fine_stream_s1;
      stream_s3     <= stream_s2;
    end
  end

  // WINDOW CONTROL
  // Aligned word 0 starts at stream position centre - SPAN. It is formed from the word that
  // holds that position and the one after it, so it is ready when the later one is at s3.
  typedef enum logic [1:0] {
    FINE_IDLE,
    FINE_ARMED,
    FINE_RUN
  } fine_state_e;

  fine_state_e                   state;
  logic        [   SF_POS_W-1:0] window_first;  // stream position of aligned symbol 0
  logic        [FINE_WORD_W-1:0] word_index;
  logic        [   SF_POS_W-1:0] start_stream;
  logic                          run_now;
  logic        [FINE_WORD_W-1:0] index_now;

  assign start_stream = {window_first[SF_POS_W-1:LANE_W], LANE_W'(0)} + SF_POS_W'(P);
  assign run_now = (state == FINE_RUN)
      || (state == FINE_ARMED && live_s3 && stream_s3 == start_stream);
  assign index_now = (state == FINE_RUN) ? word_index : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= FINE_IDLE;
      window_first <= '0;
      word_index   <= '0;
    end else begin
      if (frame_fine_cancel) begin
        state <= FINE_IDLE;
      end else if (frame_fine_arm) begin
        state        <= FINE_ARMED;
        window_first <= frame_fine_centre - SF_POS_W'(SPAN);
      end else if (run_now) begin
        if (index_now == FINE_WORD_W'(FINE_WORDS - 1)) begin
          state <= FINE_IDLE;
        end else begin
          state      <= FINE_RUN;
          word_index <= index_now + 1'b1;
        end
      end
    end
  end

  // REFERENCE COLUMNS
  // Lane l against candidate d uses column l - d + 2*SPAN, so one lookup per column serves
  // every candidate.
  code_t [  1:0][COLUMNS-1:0] column_s3;
  logic  [P-1:0]              energy_lane_s3;

  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      column_s3[0][column] = DIFF_X[int'(index_now)*P+column];
      column_s3[1][column] = DIFF_Y[int'(index_now)*P+column];
    end
    for (int lane = 0; lane < P; lane++) begin
      int aligned;
      aligned = int'(index_now) * P + lane;
      energy_lane_s3[lane] = aligned >= ENERGY_FIRST && aligned <= ENERGY_LAST;
    end
  end

  // ALIGNMENT
  logic [P-1:0][FINE_LANE_W-1:0] aligned_a0;

  kd_frame_rotate #(
      .LANES(P),
      .WIDTH(FINE_LANE_W)
  ) u_rotate (
      .clk         (clk),
      .rotate_in   ({lane_s3, lane_prev_s3}),
      .rotate_shift(window_first[LANE_W-1:0]),
      .rotate_out  (aligned_a0)
  );

  typedef struct packed {
    logic                     active;
    logic                     first;
    logic                     last;
    logic                     clean;
    code_t [1:0][COLUMNS-1:0] column;
    logic [P-1:0]             energy_lane;
  } control_t;

  control_t                     control_s3;
  control_t [ROTATE_STAGES-1:0] control_rotate;
  control_t                     control_a0;

  always_comb begin
    control_s3.active      = run_now;
    control_s3.first       = index_now == '0;
    control_s3.last        = index_now == FINE_WORD_W'(FINE_WORDS - 1);
    control_s3.clean       = clean_s3 && clean_prev_s3;
    control_s3.column      = column_s3;
    control_s3.energy_lane = energy_lane_s3;
  end

  // A cancel also clears the words of the window that are still in the pipeline, because their
  // result would otherwise reach the next window armed a few clocks later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_rotate <= '0;
    end else begin
      control_rotate[0] <= control_s3;
      for (int stage = 1; stage < ROTATE_STAGES; stage++) begin
        control_rotate[stage] <= control_rotate[stage-1];
      end
      if (frame_fine_cancel) begin
        for (int stage = 0; stage < ROTATE_STAGES; stage++) begin
          control_rotate[stage].active <= 1'b0;
        end
      end
    end
  end

  assign control_a0 = control_rotate[ROTATE_STAGES-1];

  // REFERENCES
  // The conjugate references step by -m, so their columns are negated once here and every
  // candidate reads them.
  logic [P-1:0][2*DIFF_W-1:0] data_a0;
  logic [P-1:0][POWER_W-1:0] power_a0;
  code_t [NREF-1:0][COLUMNS-1:0] column_a0;

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      data_a0[lane]  = aligned_a0[lane][FINE_LANE_W-1:POWER_W];
      power_a0[lane] = aligned_a0[lane][POWER_W-1:0];
    end
    for (int reference = 0; reference < NREF; reference++) begin
      for (int column = 0; column < COLUMNS; column++) begin
        code_t code;
        code = control_a0.column[reference%2][column];
        column_a0[reference][column] = (reference >= 2) ? {code[2], 2'(-code[1:0])} : code;
      end
    end
  end

  // CANDIDATES
  // Metric 4 d + r takes candidate d against reference r. Lane l of candidate d reads column
  // l - d + 2*SPAN.
  logic [TREE_STAGES-1:0] active_tree;
  logic [TREE_STAGES-1:0] first_tree;
  logic [TREE_STAGES-1:0] last_tree;
  logic [TREE_STAGES-1:0] clean_tree;

  typedef logic signed [FINE_SUM_W-1:0] sum_t;

  sum_t [NMETRIC-1:0]                 sum_re;
  sum_t [NMETRIC-1:0]                 sum_im;
  logic [NMETRIC-1:0][FINE_MAG_W-1:0] magnitude_m2;

  for (genvar candidate = 0; candidate < NCAND; candidate++) begin : g_candidate
    code_t [NREF-1:0][P-1:0] codes;
    logic [NREF-1:0][FINE_TREE_W-1:0] word_re;
    logic [NREF-1:0][FINE_TREE_W-1:0] word_im;

    for (genvar reference = 0; reference < NREF; reference++) begin : g_reference
      for (genvar lane = 0; lane < P; lane++) begin : g_lane
        assign codes[reference][lane] = column_a0[reference][lane+2*SPAN-candidate];
      end
    end

    kd_frame_fine_candidate u_candidate (
        .clk                (clk),
        .fine_candidate_data(data_a0),
        .fine_candidate_code(codes),
        .candidate_fine_re  (word_re),
        .candidate_fine_im  (word_im)
    );

    for (genvar reference = 0; reference < NREF; reference++) begin : g_metric
      kd_frame_fine_metric u_metric (
          .clk                     (clk),
          .fine_metric_word_re     (word_re[reference]),
          .fine_metric_word_im     (word_im[reference]),
          .fine_metric_add         (active_tree[TREE_STAGES-1]),
          .fine_metric_restart     (first_tree[TREE_STAGES-1]),
          .metric_fine_sum_re      (sum_re[candidate*NREF+reference]),
          .metric_fine_sum_im      (sum_im[candidate*NREF+reference]),
          .metric_fine_magnitude_m2(magnitude_m2[candidate*NREF+reference])
      );
    end
  end

  // ENERGY
  logic [FINE_ENERGY_W-1:0] sum_energy;

  kd_frame_fine_energy u_energy (
      .clk                (clk),
      .rst_n              (rst_n),
      .fine_energy_power  (power_a0),
      .fine_energy_on     (control_a0.energy_lane),
      .fine_energy_add    (active_tree[TREE_STAGES-1]),
      .fine_energy_restart(first_tree[TREE_STAGES-1]),
      .energy_fine_sum    (sum_energy)
  );

  // WINDOW END
  logic sum_clean;
  logic sum_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_tree <= '0;
      first_tree  <= '0;
      last_tree   <= '0;
      clean_tree  <= '0;
    end else if (frame_fine_cancel) begin
      active_tree <= '0;
    end else begin
      active_tree <= {active_tree[TREE_STAGES-2:0], control_a0.active};
      first_tree  <= {first_tree[TREE_STAGES-2:0], control_a0.first};
      last_tree   <= {last_tree[TREE_STAGES-2:0], control_a0.last};
      clean_tree  <= {clean_tree[TREE_STAGES-2:0], control_a0.clean};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_clean <= 1'b0;
      sum_done  <= 1'b0;
    end else begin
      sum_done <= active_tree[TREE_STAGES-1] && last_tree[TREE_STAGES-1] && !frame_fine_cancel;
      if (active_tree[TREE_STAGES-1]) begin
        sum_clean <= clean_tree[TREE_STAGES-1] && (first_tree[TREE_STAGES-1] || sum_clean);
      end
    end
  end

  logic [METRIC_INDEX_W-1:0] best_index;

  // Every candidate takes part, and the decision squares the winner itself.
  /* verilator lint_off PINCONNECTEMPTY */
  kd_frame_argmax #(
      .COUNT  (NMETRIC),
      .VALUE_W(FINE_MAG_W)
  ) u_argmax (
      .clk              (clk),
      .rst_n            (rst_n),
      .argmax_valid     ({NMETRIC{1'b1}}),
      .argmax_value     (magnitude_m2),
      .argmax_best_valid(),
      .argmax_best_value(),
      .argmax_best_index(best_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DECISION
  // The winner counts when |M >>> 3|^2 >= (F >> 6)^2, a normalized correlation of 1/2, and F
  // is over the floor. Without the floor a window of zeros passes with 0 >= 0.
  localparam int DONE_STAGES = 2 + ARGMAX_STAGES + 2;
  typedef logic signed [FINE_SQUARE_IN_W-1:0] square_in_t;
  typedef logic [2*FINE_SQUARE_IN_W-1:0] square_t;

  logic    [   DONE_STAGES-1:0] done_pipe;
  logic                         clean_hold;
  sum_t                         winner_re_d0;
  sum_t                         winner_im_d0;
  logic    [ FINE_ENERGY_W-1:0] winner_energy_d0;
  logic    [METRIC_INDEX_W-1:0] winner_index_d0;
  square_t                      square_re_d1;
  square_t                      square_im_d1;
  square_t                      square_energy_d1;
  logic                         energy_floor_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pipe  <= '0;
      clean_hold <= 1'b0;
    end else begin
      done_pipe <= frame_fine_cancel ? '0 : {done_pipe[DONE_STAGES-2:0], sum_done};
      if (sum_done) begin
        clean_hold <= sum_clean;
      end
    end
  end

  always_ff @(posedge clk) begin
    winner_re_d0 <= sum_re[best_index];
    winner_im_d0 <= sum_im[best_index];
    winner_energy_d0 <= sum_energy;
    winner_index_d0 <= best_index;
    square_re_d1     <= square_t'(square_in_t'(winner_re_d0 >>> FINE_METRIC_SHIFT)
        * square_in_t'(winner_re_d0 >>> FINE_METRIC_SHIFT));
    square_im_d1     <= square_t'(square_in_t'(winner_im_d0 >>> FINE_METRIC_SHIFT)
        * square_in_t'(winner_im_d0 >>> FINE_METRIC_SHIFT));
    square_energy_d1 <= square_t'(FINE_SQUARE_IN_W'(winner_energy_d0 >> FINE_ENERGY_SHIFT))
        * square_t'(FINE_SQUARE_IN_W'(winner_energy_d0 >> FINE_ENERGY_SHIFT));
    energy_floor_d1 <= (winner_energy_d0 >> FINE_ENERGY_SHIFT) >= FINE_ENERGY_W'(FINE_ENERGY_FLOOR);
  end

  // The argmax result is held from one window to the next, so the d0 and d1 registers keep
  // the winner until the next window ends.
  logic [METRIC_INDEX_W-1:0] winner_index_d1;
  sum_t                      winner_re_d1;
  sum_t                      winner_im_d1;

  always_ff @(posedge clk) begin
    winner_index_d1 <= winner_index_d0;
    winner_re_d1    <= winner_re_d0;
    winner_im_d1    <= winner_im_d0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_frame_done      <= 1'b0;
      fine_frame_clean     <= 1'b0;
      fine_frame_over      <= 1'b0;
      fine_frame_offset    <= '0;
      fine_frame_ref       <= '0;
      fine_frame_metric_re <= '0;
      fine_frame_metric_im <= '0;
    end else begin
      fine_frame_done <= done_pipe[DONE_STAGES-1] && !frame_fine_cancel;
      if (done_pipe[DONE_STAGES-1]) begin
        fine_frame_clean <= clean_hold;
        fine_frame_over      <= energy_floor_d1 && (2 * FINE_SQUARE_IN_W + 1)'(square_re_d1)
            + (2 * FINE_SQUARE_IN_W + 1)'(square_im_d1)
            >= (2 * FINE_SQUARE_IN_W + 1)'(square_energy_d1);
        fine_frame_offset <= 5'(int'(winner_index_d1) / NREF - SPAN);
        fine_frame_ref <= 2'(int'(winner_index_d1) % NREF);
        fine_frame_metric_re <= winner_re_d1;
        fine_frame_metric_im <= winner_im_d1;
      end
    end
  end

endmodule
