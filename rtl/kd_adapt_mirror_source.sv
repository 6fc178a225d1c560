// Source row of the Y-row reinit: the X row with the curvature of its common phase reversed.
module kd_adapt_mirror_source
  import kd_pkg::*;
  import kd_adapt_pkg::*;
  import kd_adapt_mirror_table_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  kd_tap_t [NPOL-1:0][NTAP-1:0] row,     // X row in use
    output kd_tap_t [NPOL-1:0][NTAP-1:0] source
);

  localparam int BINS = 16;
  localparam int LANES = 8;
  localparam int GROUPS = 4;  // lane groups: taps 0 .. 7 and 8 .. 14 of each entry
  localparam int STEPS = MIRROR_KERNEL_HALF + 1;
  localparam int LANE_A_W = TAP_W + 1;
  localparam int LANE_P_W = LANE_A_W + TAP_W + 1;
  localparam int QUAD_W = LANE_P_W + 2;
  localparam int BIN_ACC_W = QUAD_W + 2;
  localparam int DFT_W = 16;
  localparam int BIN_SHIFT = 12;
  localparam int PAIR_W = 22;
  localparam int PAIR_ACC_W = DFT_W * 2 + 3;
  localparam int PAIR_SHIFT = 8;
  localparam int TERM_W = PAIR_W * 2 + 2;
  localparam int CURVE_SHIFT = 8;
  localparam int SUM_W = 40;
  localparam int CORDIC_W = 42;
  localparam int CORDIC_STEPS = 14;
  localparam int ANGLE_W = 17;
  localparam int ANGLE_QUARTER = 16384;
  localparam int INDEX_SHIFT = 7;
  localparam int KERNEL_INDEX_W = 8;
  localparam int CONV_W = 30;
  localparam int TAP_MAX = 2047;

  // Cycle schedule. The lanes compute the bins of the estimate in the first round and filter the
  // row in the second, both from the row taken at phase 0. The filter uses the kernel index of the
  // cycle before, because the estimate of its own row ends after the filter has to start.
  localparam int ROUND = 74;
  localparam int CYCLE = 2 * ROUND;
  localparam int CYCLE_W = $clog2(CYCLE);
  localparam int PHASE_DFT_FIRST = 1;  // bins 0 .. 15, then 0 and 1 again, a group per clock
  localparam int PHASE_DFT_LAST = PHASE_DFT_FIRST + (BINS + 2) * GROUPS - 1;
  localparam int PHASE_INDEX = ROUND;
  localparam int PHASE_CONV_FIRST = PHASE_INDEX + 1;  // a kernel word per clock
  localparam int PHASE_CONV_LAST = PHASE_CONV_FIRST + GROUPS * STEPS - 1;
  localparam int PHASE_SOURCE = PHASE_CONV_LAST + 2;

  typedef logic signed [LANE_A_W-1:0] lane_a_part_t;
  typedef logic signed [TAP_W-1:0] lane_b_part_t;
  typedef logic signed [TAP_W-1:0] tap_part_t;
  typedef logic signed [LANE_P_W-1:0] lane_p_part_t;
  typedef logic signed [QUAD_W-1:0] quad_part_t;
  typedef logic signed [DFT_W-1:0] bin_part_t;
  typedef logic signed [DFT_W*2-1:0] pair_product_t;
  typedef logic signed [PAIR_ACC_W-1:0] pair_acc_t;
  typedef logic signed [PAIR_W-1:0] pair_part_t;
  typedef logic signed [PAIR_W*2-1:0] term_product_t;
  typedef logic signed [TERM_W-1:0] term_part_t;
  typedef logic signed [SUM_W-1:0] sum_part_t;
  typedef logic signed [CORDIC_W-1:0] cordic_part_t;
  typedef logic signed [CONV_W-1:0] conv_part_t;

  typedef struct packed {
    lane_a_part_t re;
    lane_a_part_t im;
  } lane_a_t;

  typedef struct packed {
    lane_b_part_t re;
    lane_b_part_t im;
  } lane_b_t;

  typedef struct packed {
    lane_p_part_t re;
    lane_p_part_t im;
  } lane_p_t;

  typedef struct packed {
    quad_part_t re;
    quad_part_t im;
  } quad_t;

  typedef struct packed {
    bin_part_t re;
    bin_part_t im;
  } bin_t;

  typedef struct packed {
    pair_part_t re;
    pair_part_t im;
  } pair_t;

  typedef struct packed {
    logic       dft;
    logic       conv;
    logic [1:0] group;
    logic [3:0] step;  // kernel tap n of a filter step
  } lane_tag_t;

  // ATAN TABLE
  // This and the twiddle table are nested in cases of four so that synthesis keeps them as logic.
  function automatic logic signed [ANGLE_W-1:0] cordic_atan(input logic [3:0] step);
    logic [13:0] angle;
    unique case (step[3:2])
      2'd0: begin
        unique case (step[1:0])
          2'd0: angle = 14'd8192;
          2'd1: angle = 14'd4836;
          2'd2: angle = 14'd2555;
          default: angle = 14'd1297;
        endcase
      end
      2'd1: begin
        unique case (step[1:0])
          2'd0: angle = 14'd651;
          2'd1: angle = 14'd326;
          2'd2: angle = 14'd163;
          default: angle = 14'd81;
        endcase
      end
      2'd2: begin
        unique case (step[1:0])
          2'd0: angle = 14'd41;
          2'd1: angle = 14'd20;
          2'd2: angle = 14'd10;
          default: angle = 14'd5;
        endcase
      end
      default: angle = step[1:0] == 2'd0 ? 14'd3 : 14'd1;
    endcase
    return ANGLE_W'(angle);
  endfunction

  // cos(2 pi k / 16) in Q1.10, from the quarter turn of k and its place in the quarter
  function automatic lane_b_part_t twiddle_cos(input logic [3:0] k);
    lane_b_part_t cosine;
    lane_b_part_t sine;
    unique case (k[1:0])
      2'd0: begin
        cosine = TAP_W'(1024);
        sine   = TAP_W'(0);
      end
      2'd1: begin
        cosine = TAP_W'(946);
        sine   = TAP_W'(392);
      end
      2'd2: begin
        cosine = TAP_W'(724);
        sine   = TAP_W'(724);
      end
      default: begin
        cosine = TAP_W'(392);
        sine   = TAP_W'(946);
      end
    endcase
    unique case (k[3:2])
      2'd0: return cosine;
      2'd1: return -sine;
      2'd2: return -cosine;
      default: return sine;
    endcase
  endfunction

  // PHASE COUNTER
  logic [CYCLE_W-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (phase_q == CYCLE_W'(CYCLE - 1)) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // ROW SNAPSHOT
  kd_tap_t [NPOL-1:0][NTAP-1:0] row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (phase_q == '0) begin
      row_q <= row;
    end
  end

  // STEP COUNTERS
  logic       dft_run;
  logic [5:0] dft_step;
  logic [3:0] dft_bin;
  logic [1:0] dft_group;
  logic       conv_run;
  logic       conv_group_end;
  logic [3:0] conv_step_q;
  logic [1:0] conv_group_q;

  assign dft_run = phase_q >= CYCLE_W'(PHASE_DFT_FIRST) && phase_q <= CYCLE_W'(PHASE_DFT_LAST);
  assign dft_step = 6'(phase_q - CYCLE_W'(PHASE_DFT_FIRST));  // bins 16 and 17 wrap to 0 and 1
  assign dft_bin = dft_step[5:2];
  assign dft_group = dft_step[1:0];
  assign conv_run = phase_q >= CYCLE_W'(PHASE_CONV_FIRST) && phase_q <= CYCLE_W'(PHASE_CONV_LAST);
  assign conv_group_end = conv_step_q == 4'(STEPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_step_q  <= '0;
      conv_group_q <= '0;
    end else if (phase_q == CYCLE_W'(PHASE_INDEX)) begin
      conv_step_q  <= '0;
      conv_group_q <= '0;
    end else if (conv_run) begin
      conv_step_q  <= conv_group_end ? '0 : conv_step_q + 1'b1;
      conv_group_q <= conv_group_end ? conv_group_q + 1'b1 : conv_group_q;
    end
  end

  // KERNEL INDEX
  // Taken at the start of the filter round from the angle that the last estimate left.
  logic signed [ANGLE_W-1:0]           angle_q;
  logic signed [ANGLE_W-INDEX_SHIFT:0] index_full;
  logic signed [KERNEL_INDEX_W-1:0]    index_q;
  logic        [KERNEL_INDEX_W-2:0]    index_size;

  assign index_full = (ANGLE_W-INDEX_SHIFT+1)'((angle_q + ANGLE_W'(1 << (INDEX_SHIFT - 1))) >>> INDEX_SHIFT);
  assign index_size = index_q[KERNEL_INDEX_W-1] ? (KERNEL_INDEX_W-1)'(-index_q)
      : (KERNEL_INDEX_W-1)'(index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (phase_q == CYCLE_W'(PHASE_INDEX)) begin
      if (index_full > (ANGLE_W-INDEX_SHIFT+1)'(MIRROR_INDEX_MAX)) begin
        index_q <= KERNEL_INDEX_W'(MIRROR_INDEX_MAX);
      end else if (index_full < -(ANGLE_W-INDEX_SHIFT+1)'(MIRROR_INDEX_MAX)) begin
        index_q <= -KERNEL_INDEX_W'(MIRROR_INDEX_MAX);
      end else begin
        index_q <= KERNEL_INDEX_W'(index_full);
      end
    end
  end

  // FILTER LINES
  // The down line holds x[t - n] and the up line x[t + n] of the entry in filter, for the kernel
  // tap n of the step. Each group reloads them from the snapshot at the last step of the one
  // before.
  kd_tap_t [NTAP-1:0] line_down_q;
  kd_tap_t [NTAP-1:0] line_up_q;
  logic               line_load;
  logic               line_entry;

  assign line_load  = phase_q == CYCLE_W'(PHASE_INDEX) || (conv_run && conv_group_end);
  assign line_entry = phase_q != CYCLE_W'(PHASE_INDEX) && (conv_group_q[0] ^ conv_group_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_down_q <= '0;
      line_up_q   <= '0;
    end else if (line_load) begin
      line_down_q <= row_q[line_entry];
      line_up_q   <= row_q[line_entry];
    end else if (conv_run) begin
      line_down_q <= {line_down_q[NTAP-2:0], kd_tap_t'('0)};
      line_up_q   <= {kd_tap_t'('0), line_up_q[NTAP-1:1]};
    end
  end

  // LANE OPERANDS
  // A bin step multiplies row taps by twiddles, and a filter step multiplies the sums of the two
  // lines by the kernel word, which is read once per step.
  lane_a_t   [LANES-1:0] lane_a_q;
  lane_b_t   [LANES-1:0] lane_b_q;
  lane_tag_t             lane_tag_q;
  mirror_kernel_t        kernel_word;

  assign kernel_word = mirror_kernel(index_size, conv_step_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_a_q   <= '0;
      lane_b_q   <= '0;
      lane_tag_q <= '0;
    end else begin
      lane_tag_q.dft   <= dft_run;
      lane_tag_q.conv  <= conv_run;
      lane_tag_q.group <= dft_run ? dft_group : conv_group_q;
      lane_tag_q.step  <= conv_step_q;
      if (dft_run) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int tap;
          logic [3:0] k;
          tap = int'(dft_group[0]) * LANES + lane;
          k   = 4'(dft_bin * 4'(tap));
          if (tap < NTAP) begin
            lane_a_q[lane].re <= LANE_A_W'(row_q[dft_group[1]][tap].re);
            lane_a_q[lane].im <= LANE_A_W'(row_q[dft_group[1]][tap].im);
          end else begin
            lane_a_q[lane] <= '0;
          end
          lane_b_q[lane].re <= twiddle_cos(k);
          lane_b_q[lane].im <= -twiddle_cos(k - 4'd4);
        end
      end else if (conv_run) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int tap;
          tap = int'(conv_group_q[0]) * LANES + lane;
          if (tap >= NTAP) begin
            lane_a_q[lane] <= '0;
          end else if (conv_step_q == '0) begin
            lane_a_q[lane].re <= LANE_A_W'(line_down_q[tap].re);
            lane_a_q[lane].im <= LANE_A_W'(line_down_q[tap].im);
          end else begin
            lane_a_q[lane].re <= LANE_A_W'(line_down_q[tap].re) + LANE_A_W'(line_up_q[tap].re);
            lane_a_q[lane].im <= LANE_A_W'(line_down_q[tap].im) + LANE_A_W'(line_up_q[tap].im);
          end
          lane_b_q[lane].re <= kernel_word.re;
          lane_b_q[lane].im <= index_q[KERNEL_INDEX_W-1] ? -kernel_word.im : kernel_word.im;
        end
      end
    end
  end

  // LANE PRODUCTS
  lane_p_t   [LANES-1:0] lane_product_q;
  lane_tag_t             product_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_product_q <= '0;
      product_tag_q  <= '0;
    end else begin
      product_tag_q <= lane_tag_q;
      if (lane_tag_q.dft || lane_tag_q.conv) begin
        for (int lane = 0; lane < LANES; lane++) begin
          lane_product_q[lane].re <= LANE_P_W'(lane_a_q[lane].re * lane_b_q[lane].re)
              - LANE_P_W'(lane_a_q[lane].im * lane_b_q[lane].im);
          lane_product_q[lane].im <= LANE_P_W'(lane_a_q[lane].re * lane_b_q[lane].im)
              + LANE_P_W'(lane_a_q[lane].im * lane_b_q[lane].re);
        end
      end
    end
  end

  // BINS
  // Each group's eight products are summed in two halves, then the two groups of an entry make
  // its bin. The bins of both entries leave together, with the pair before them.
  quad_t [1:0]               quad_q;
  logic                      quad_dft_q;
  logic [1:0]                quad_group_q;
  logic signed [BIN_ACC_W-1:0] bin_acc_re_q;
  logic signed [BIN_ACC_W-1:0] bin_acc_im_q;
  logic signed [BIN_ACC_W-1:0] bin_sum_re;
  logic signed [BIN_ACC_W-1:0] bin_sum_im;
  bin_t                      bin_first_q;  // entry 0 of the bin in progress
  bin_t [NPOL-1:0]           bin_q;
  bin_t [NPOL-1:0]           bin_last_q;
  logic                      bin_valid_q;
  logic [4:0]                bin_count_q;  // bins done in this cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_q       <= '0;
      quad_dft_q   <= 1'b0;
      quad_group_q <= '0;
    end else begin
      quad_dft_q   <= product_tag_q.dft;
      quad_group_q <= product_tag_q.group;
      if (product_tag_q.dft) begin
        for (int half = 0; half < 2; half++) begin
          quad_part_t sum_re;
          quad_part_t sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int lane = 0; lane < LANES / 2; lane++) begin
            sum_re += QUAD_W'(lane_product_q[half*LANES/2+lane].re);
            sum_im += QUAD_W'(lane_product_q[half*LANES/2+lane].im);
          end
          quad_q[half].re <= sum_re;
          quad_q[half].im <= sum_im;
        end
      end
    end
  end

  assign bin_sum_re = bin_acc_re_q + BIN_ACC_W'(quad_q[0].re) + BIN_ACC_W'(quad_q[1].re);
  assign bin_sum_im = bin_acc_im_q + BIN_ACC_W'(quad_q[0].im) + BIN_ACC_W'(quad_q[1].im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_acc_re_q <= '0;
      bin_acc_im_q <= '0;
      bin_first_q  <= '0;
      bin_q        <= '0;
      bin_last_q   <= '0;
      bin_valid_q  <= 1'b0;
      bin_count_q  <= '0;
    end else begin
      bin_valid_q <= quad_dft_q && quad_group_q == 2'd3;
      if (phase_q == '0) begin
        bin_count_q <= '0;
      end else if (bin_valid_q) begin
        bin_count_q <= bin_count_q + 1'b1;
      end
      if (quad_dft_q) begin
        if (!quad_group_q[0]) begin
          bin_acc_re_q <= BIN_ACC_W'(quad_q[0].re) + BIN_ACC_W'(quad_q[1].re);
          bin_acc_im_q <= BIN_ACC_W'(quad_q[0].im) + BIN_ACC_W'(quad_q[1].im);
        end else if (!quad_group_q[1]) begin
          bin_first_q.re <= DFT_W'(bin_sum_re >>> BIN_SHIFT);
          bin_first_q.im <= DFT_W'(bin_sum_im >>> BIN_SHIFT);
        end else begin
          bin_last_q     <= bin_q;
          bin_q[0]       <= bin_first_q;
          bin_q[1].re    <= DFT_W'(bin_sum_re >>> BIN_SHIFT);
          bin_q[1].im    <= DFT_W'(bin_sum_im >>> BIN_SHIFT);
        end
      end
    end
  end

  // NEIGHBOUR PRODUCTS
  // C(m) = sum over the row of H(m) conj(H(m+1)), two products a clock over four clocks.
  logic [3:0]    pair_step;  // one-hot, entry then real or imaginary part
  logic [2:0]    pair_step_q;
  logic [3:0]    pair_product_step_q;
  bin_part_t     pair_a_left;
  bin_part_t     pair_a_right;
  bin_part_t     pair_b_left;
  bin_part_t     pair_b_right;
  pair_product_t pair_product_a_q;
  pair_product_t pair_product_b_q;
  pair_acc_t     pair_re_acc_q;
  pair_acc_t     pair_im_acc_q;
  pair_t         pair_q;
  pair_t         pair_last_q;
  logic          pair_valid_q;
  logic [4:0]    pair_count_q;

  // The four steps start in the clock that the bins arrive, because the next bins replace them
  // four clocks later.
  assign pair_step = {pair_step_q, bin_valid_q && bin_count_q != '0};

  // Real parts in steps 0 and 2, imaginary parts in steps 1 and 3
  always_comb begin
    bin_t older;
    bin_t newer;
    older = bin_last_q[pair_step[2] || pair_step[3]];
    newer = bin_q[pair_step[2] || pair_step[3]];
    pair_a_right = newer.re;
    pair_b_right = newer.im;
    if (pair_step[0] || pair_step[2]) begin
      pair_a_left = older.re;
      pair_b_left = older.im;
    end else begin
      pair_a_left = older.im;
      pair_b_left = older.re;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_step_q         <= '0;
      pair_product_step_q <= '0;
      pair_product_a_q    <= '0;
      pair_product_b_q    <= '0;
    end else begin
      pair_step_q         <= pair_step[2:0];
      pair_product_step_q <= pair_step;
      if (pair_step != '0) begin
        pair_product_a_q <= pair_a_left * pair_a_right;
        pair_product_b_q <= pair_b_left * pair_b_right;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_re_acc_q <= '0;
      pair_im_acc_q <= '0;
      pair_q        <= '0;
      pair_last_q   <= '0;
      pair_valid_q  <= 1'b0;
      pair_count_q  <= '0;
    end else begin
      pair_valid_q <= pair_product_step_q[3];
      if (phase_q == '0) begin
        pair_count_q <= '0;
      end else if (pair_valid_q) begin
        pair_count_q <= pair_count_q + 1'b1;
      end
      if (pair_product_step_q[0]) begin
        pair_re_acc_q <= PAIR_ACC_W'(pair_product_a_q) + PAIR_ACC_W'(pair_product_b_q);
      end
      if (pair_product_step_q[1]) begin
        pair_im_acc_q <= PAIR_ACC_W'(pair_product_a_q) - PAIR_ACC_W'(pair_product_b_q);
      end
      if (pair_product_step_q[2]) begin
        pair_last_q.re <= pair_q.re;
        pair_q.re <= PAIR_W'((pair_re_acc_q + PAIR_ACC_W'(pair_product_a_q)
            + PAIR_ACC_W'(pair_product_b_q)) >>> PAIR_SHIFT);
      end
      if (pair_product_step_q[3]) begin
        pair_last_q.im <= pair_q.im;
        pair_q.im <= PAIR_W'((pair_im_acc_q + PAIR_ACC_W'(pair_product_a_q)
            - PAIR_ACC_W'(pair_product_b_q)) >>> PAIR_SHIFT);
      end
    end
  end

  // CURVATURE SUM
  // S = sum of C(m) conj(C(m+1)) over the 16 bins, restarted at phase 0.
  logic [1:0]    term_step;  // one-hot, real then imaginary part
  logic          term_step_q;
  logic [1:0]    term_product_step_q;
  logic [1:0]    term_add_step_q;
  pair_part_t    term_a_left;
  pair_part_t    term_b_left;
  term_product_t term_product_a_q;
  term_product_t term_product_b_q;
  term_part_t    term_q;
  sum_part_t     sum_re_q;
  sum_part_t     sum_im_q;
  logic          sum_done_q;

  assign term_step = {term_step_q, pair_valid_q && pair_count_q != '0};
  assign term_a_left = term_step[0] ? pair_last_q.re : pair_last_q.im;
  assign term_b_left = term_step[0] ? pair_last_q.im : pair_last_q.re;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_step_q         <= 1'b0;
      term_product_step_q <= '0;
      term_add_step_q     <= '0;
      term_product_a_q    <= '0;
      term_product_b_q    <= '0;
      term_q              <= '0;
      sum_re_q            <= '0;
      sum_im_q            <= '0;
      sum_done_q          <= 1'b0;
    end else begin
      term_step_q         <= term_step[0];
      term_product_step_q <= term_step;
      term_add_step_q     <= term_product_step_q;
      sum_done_q          <= term_add_step_q[1] && pair_count_q == 5'(BINS + 1);

      if (term_step != '0) begin
        term_product_a_q <= term_a_left * pair_q.re;
        term_product_b_q <= term_b_left * pair_q.im;
      end

      if (term_product_step_q[0]) begin
        term_q <= TERM_W'(term_product_a_q) + TERM_W'(term_product_b_q);
      end else if (term_product_step_q[1]) begin
        term_q <= TERM_W'(term_product_a_q) - TERM_W'(term_product_b_q);
      end

      if (phase_q == '0) begin
        sum_re_q <= '0;
        sum_im_q <= '0;
      end else if (term_add_step_q[0]) begin
        sum_re_q <= sum_re_q + SUM_W'(term_q >>> CURVE_SHIFT);
      end else if (term_add_step_q[1]) begin
        sum_im_q <= sum_im_q + SUM_W'(term_q >>> CURVE_SHIFT);
      end
    end
  end

  // ANGLE
  // Vectoring CORDIC, one step per clock, angle in 2^-16 turns.
  logic         cordic_run_q;
  logic [3:0]   cordic_step_q;
  cordic_part_t cordic_x_q;
  cordic_part_t cordic_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_run_q  <= 1'b0;
      cordic_step_q <= '0;
      cordic_x_q    <= '0;
      cordic_y_q    <= '0;
      angle_q       <= '0;
    end else if (sum_done_q) begin
      cordic_run_q  <= 1'b1;
      cordic_step_q <= '0;
      if (!sum_re_q[SUM_W-1]) begin
        cordic_x_q <= CORDIC_W'(sum_re_q);
        cordic_y_q <= CORDIC_W'(sum_im_q);
        angle_q    <= '0;
      end else if (!sum_im_q[SUM_W-1]) begin
        cordic_x_q <= CORDIC_W'(sum_im_q);
        cordic_y_q <= -CORDIC_W'(sum_re_q);
        angle_q    <= ANGLE_W'(ANGLE_QUARTER);
      end else begin
        cordic_x_q <= -CORDIC_W'(sum_im_q);
        cordic_y_q <= CORDIC_W'(sum_re_q);
        angle_q    <= -ANGLE_W'(ANGLE_QUARTER);
      end
    end else if (cordic_run_q) begin
      cordic_run_q  <= cordic_step_q != 4'(CORDIC_STEPS - 1);
      cordic_step_q <= cordic_step_q + 1'b1;
      if (!cordic_y_q[CORDIC_W-1]) begin
        cordic_x_q <= cordic_x_q + (cordic_y_q >>> cordic_step_q);
        cordic_y_q <= cordic_y_q - (cordic_x_q >>> cordic_step_q);
        angle_q    <= angle_q + cordic_atan(cordic_step_q);
      end else begin
        cordic_x_q <= cordic_x_q - (cordic_y_q >>> cordic_step_q);
        cordic_y_q <= cordic_y_q + (cordic_x_q >>> cordic_step_q);
        angle_q    <= angle_q - cordic_atan(cordic_step_q);
      end
    end
  end

  // FILTER SUMS
  // Each lane sums its output tap over the 15 kernel words of a group, starting from half an LSB
  // of the result, and the last step rounds and clamps it to +/-2047 so the mirror can negate
  // every tap.
  conv_part_t [LANES-1:0]      conv_re_q;
  conv_part_t [LANES-1:0]      conv_im_q;
  kd_tap_t    [LANES-1:0]      conv_tap;
  kd_tap_t    [GROUPS-2:0][LANES-1:0] result_q;

  function automatic tap_part_t clamp_tap(input conv_part_t value);
    conv_part_t shifted;
    shifted = value >>> (TAP_W - 2);
    if (shifted > CONV_W'(TAP_MAX)) return TAP_W'(TAP_MAX);
    if (shifted < -CONV_W'(TAP_MAX)) return -TAP_W'(TAP_MAX);
    return TAP_W'(shifted);
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      conv_tap[lane].re = clamp_tap(conv_re_q[lane] + CONV_W'(lane_product_q[lane].re));
      conv_tap[lane].im = clamp_tap(conv_im_q[lane] + CONV_W'(lane_product_q[lane].im));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_re_q <= '0;
      conv_im_q <= '0;
      result_q  <= '0;
    end else if (product_tag_q.conv) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (product_tag_q.step == '0) begin
          conv_re_q[lane] <= CONV_W'(lane_product_q[lane].re) + CONV_W'(TAP_ONE / 2);
          conv_im_q[lane] <= CONV_W'(lane_product_q[lane].im) + CONV_W'(TAP_ONE / 2);
        end else begin
          conv_re_q[lane] <= conv_re_q[lane] + CONV_W'(lane_product_q[lane].re);
          conv_im_q[lane] <= conv_im_q[lane] + CONV_W'(lane_product_q[lane].im);
        end
      end
      if (product_tag_q.step == 4'(STEPS - 1) && product_tag_q.group != 2'(GROUPS - 1)) begin
        result_q[product_tag_q.group] <= conv_tap;
      end
    end
  end

  // SOURCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NPOL; entry++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          source[entry][tap].re <= (entry == 0 && tap == CENTRE) ? TAP_W'(TAP_ONE) : '0;
          source[entry][tap].im <= '0;
        end
      end
    end else if (phase_q == CYCLE_W'(PHASE_SOURCE)) begin
      for (int entry = 0; entry < NPOL; entry++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          source[entry][tap] <= entry == NPOL - 1 && tap >= LANES ? conv_tap[tap-LANES]
              : result_q[entry*2+tap/LANES][tap%LANES];
        end
      end
    end
  end

endmodule
