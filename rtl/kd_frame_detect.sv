// Sliding autocorrelation between the two training halves on one equalizer output.
module kd_frame_detect
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_frame_zq_t [       P-1:0] frame_detect_zq_s1,
    input logic                        frame_detect_live_s1,    // first word after reset on
    input logic                        frame_detect_clean_s1,
    input logic         [SF_POS_W-1:0] frame_detect_stream_s1,  // stream position of lane 0
    input logic         [SF_POS_W-1:0] frame_detect_halves_end, // window end kept for the offset

    output logic                          detect_frame_peak,       // one clock
    output logic        [   SF_POS_W-1:0] detect_frame_start,      // stream position of symbol 0
    output logic signed [SQUARE_IN_W-1:0] detect_frame_halves_re,  // window at halves_end >>> 5
    output logic signed [SQUARE_IN_W-1:0] detect_frame_halves_im
);

  localparam int WORD_W = P * 2 * ZQ_W;
  localparam int DEPTH_HALF = 2 * HALF_WORDS;
  localparam int DEPTH_FULL = 4 * HALF_WORDS;
  localparam int ADDR_HALF_W = $clog2(DEPTH_HALF);
  localparam int ADDR_FULL_W = $clog2(DEPTH_FULL);
  localparam int PREFIX_STAGES = ($clog2(P) + 1) / 2;
  localparam int ARGMAX_STAGES = ($clog2(P) + 1) / 2;
  localparam int CLEAN_WORDS = 2 * HALF_WORDS + 1;
  localparam int CLEAN_W = $clog2(CLEAN_WORDS + 1);

  typedef logic signed [WINDOW_W-1:0] window_t;

  // HISTORY
  // Both delay lines are written with the word at s1 and read HALF_WORDS and 2*HALF_WORDS
  // words back, so the read data lines up with that word at s2.
  logic [ADDR_FULL_W-1:0] write_addr;
  logic [    CLEAN_W-1:0] fill_words;
  logic [     WORD_W-1:0] history_half_s2;
  logic [     WORD_W-1:0] history_full_s2;
  logic                   mask_half_s2;
  logic                   mask_full_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr   <= '0;
      fill_words   <= '0;
      mask_half_s2 <= 1'b1;
      mask_full_s2 <= 1'b1;
    end else begin
      write_addr   <= write_addr + 1'b1;
      mask_half_s2 <= fill_words < CLEAN_W'(HALF_WORDS);
      mask_full_s2 <= fill_words < CLEAN_W'(2 * HALF_WORDS);
      if (fill_words != CLEAN_W'(2 * HALF_WORDS)) begin
        fill_words <= fill_words + 1'b1;
      end
    end
  end

  kd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH_HALF)
  ) u_history_half (
      .clk      (clk),
      .ram_write(1'b1),
      .ram_waddr(write_addr[ADDR_HALF_W-1:0]),
      .ram_wdata(frame_detect_zq_s1),
      .ram_read (1'b1),
      .ram_raddr(write_addr[ADDR_HALF_W-1:0] - ADDR_HALF_W'(HALF_WORDS)),
      .ram_rdata(history_half_s2)
  );

  kd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH_FULL)
  ) u_history_full (
      .clk      (clk),
      .ram_write(1'b1),
      .ram_waddr(write_addr),
      .ram_wdata(frame_detect_zq_s1),
      .ram_read (1'b1),
      .ram_raddr(write_addr - ADDR_FULL_W'(2 * HALF_WORDS)),
      .ram_rdata(history_full_s2)
  );

  // WORD PIPELINE
  kd_frame_zq_t [P-1:0] zq_s2;

  always_ff @(posedge clk) begin
    zq_s2 <= frame_detect_zq_s1;
  end

  // CLEAN RUN
  // A window of 256 symbols ending in this word reaches back at most 2*HALF_WORDS words.
  logic [ CLEAN_W-1:0] clean_run;
  logic                live_s2;
  logic                window_clean_s2;
  logic [SF_POS_W-1:0] stream_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_run       <= '0;
      live_s2         <= 1'b0;
      window_clean_s2 <= 1'b0;
      stream_s2       <= '0;
    end else begin
      live_s2   <= frame_detect_live_s1;
      stream_s2 <= frame_detect_stream_s1;
      if (!frame_detect_clean_s1 || !frame_detect_live_s1) begin
        clean_run       <= '0;
        window_clean_s2 <= 1'b0;
      end else begin
        if (clean_run != CLEAN_W'(CLEAN_WORDS)) begin
          clean_run <= clean_run + 1'b1;
        end
        window_clean_s2 <= clean_run >= CLEAN_W'(CLEAN_WORDS - 1);
      end
    end
  end

  // LANE UPDATES
  kd_frame_zq_t [P-1:0] zq_half_s2;
  kd_frame_zq_t [P-1:0] zq_full_s2;
  window_t      [P-1:0] step_re_s4;
  window_t      [P-1:0] step_im_s4;
  window_t      [P-1:0] step_energy_s4;

  assign zq_half_s2 = history_half_s2;
  assign zq_full_s2 = history_full_s2;

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    kd_frame_detect_lane u_lane (
        .clk                       (clk),
        .detect_lane_zq_s2         (zq_s2[lane]),
        .detect_lane_half_s2       (zq_half_s2[lane]),
        .detect_lane_full_s2       (zq_full_s2[lane]),
        .detect_lane_mask_half_s2  (mask_half_s2),
        .detect_lane_mask_full_s2  (mask_full_s2),
        .lane_detect_step_re_s4    (step_re_s4[lane]),
        .lane_detect_step_im_s4    (step_im_s4[lane]),
        .lane_detect_step_energy_s4(step_energy_s4[lane])
    );
  end

  // PREFIX SUMS
  window_t [P-1:0] prefix_re;
  window_t [P-1:0] prefix_im;
  window_t [P-1:0] prefix_energy;

  kd_frame_prefix #(
      .LANES(P),
      .WIDTH(WINDOW_W)
  ) u_prefix_re (
      .clk       (clk),
      .prefix_in (step_re_s4),
      .prefix_out(prefix_re)
  );

  kd_frame_prefix #(
      .LANES(P),
      .WIDTH(WINDOW_W)
  ) u_prefix_im (
      .clk       (clk),
      .prefix_in (step_im_s4),
      .prefix_out(prefix_im)
  );

  kd_frame_prefix #(
      .LANES(P),
      .WIDTH(WINDOW_W)
  ) u_prefix_energy (
      .clk       (clk),
      .prefix_in (step_energy_s4),
      .prefix_out(prefix_energy)
  );

  // Control bits that ride along with the data stages s2 to the prefix output.
  localparam int TRACK_STAGES = 2 + PREFIX_STAGES;
  logic [TRACK_STAGES-1:0]               live_track;
  logic [TRACK_STAGES-1:0]               clean_track;
  logic [TRACK_STAGES-1:0][SF_POS_W-1:0] stream_track;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_track   <= '0;
      clean_track  <= '0;
      stream_track <= '0;
    end else begin
      live_track   <= {live_track[TRACK_STAGES-2:0], live_s2};
      clean_track  <= {clean_track[TRACK_STAGES-2:0], window_clean_s2};
      stream_track <= {stream_track[TRACK_STAGES-2:0], stream_s2};
    end
  end

  // RUNNING SUMS
  // The carry holds the windows that end on the last lane of the previous word.
  window_t                carry_re;
  window_t                carry_im;
  window_t                carry_energy;
  logic                   clean_w0;
  logic                   clean_w1;
  logic    [SF_POS_W-1:0] stream_w0;
  logic    [SF_POS_W-1:0] stream_w1;
  logic    [SF_POS_W-1:0] stream_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_re     <= '0;
      carry_im     <= '0;
      carry_energy <= '0;
      clean_w0     <= 1'b0;
      clean_w1     <= 1'b0;
      stream_w0    <= '0;
      stream_w1    <= '0;
      stream_w2    <= '0;
    end else begin
      clean_w0  <= clean_track[TRACK_STAGES-1];
      clean_w1  <= clean_w0;
      stream_w0 <= stream_track[TRACK_STAGES-1];
      stream_w1 <= stream_w0;
      stream_w2 <= stream_w1;
      if (live_track[TRACK_STAGES-1]) begin
        carry_re     <= carry_re + prefix_re[P-1];
        carry_im     <= carry_im + prefix_im[P-1];
        carry_energy <= carry_energy + prefix_energy[P-1];
      end
    end
  end

  // HALVES PICK
  // One lane of one word per superframe, where the window ends at halves_end.
  logic         pick_word;
  logic [P-1:0] pick_w0;
  logic         pick_word_w0;

  assign pick_word = stream_track[TRACK_STAGES-1][SF_POS_W-1:LANE_W]
      == frame_detect_halves_end[SF_POS_W-1:LANE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_w0      <= '0;
      pick_word_w0 <= 1'b0;
    end else begin
      pick_word_w0 <= pick_word;
      for (int lane = 0; lane < P; lane++) begin
        pick_w0[lane] <= pick_word && frame_detect_halves_end[LANE_W-1:0] == LANE_W'(lane);
      end
    end
  end

  // POSITION TESTS
  logic        [          P-1:0]                  over_w2;
  logic        [          P-1:0][MAGNITUDE_W-1:0] magnitude_w2;
  logic signed [SQUARE_IN_W-1:0]                  pick_re_w1   [P];
  logic signed [SQUARE_IN_W-1:0]                  pick_im_w1   [P];

  for (genvar lane = 0; lane < P; lane++) begin : g_test
    kd_frame_detect_test u_test (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .detect_test_carry_re     (carry_re),
        .detect_test_carry_im     (carry_im),
        .detect_test_carry_energy (carry_energy),
        .detect_test_prefix_re    (prefix_re[lane]),
        .detect_test_prefix_im    (prefix_im[lane]),
        .detect_test_prefix_energy(prefix_energy[lane]),
        .detect_test_clean_w1     (clean_w1),
        .detect_test_pick_w0      (pick_w0[lane]),
        .test_detect_over_w2      (over_w2[lane]),
        .test_detect_magnitude_w2 (magnitude_w2[lane]),
        .test_detect_pick_re_w1   (pick_re_w1[lane]),
        .test_detect_pick_im_w1   (pick_im_w1[lane])
    );
  end

  // HALVES WINDOW
  // Every lane but the picked one is zero, so the tree sum is the picked window and needs no
  // extra width.
  localparam int PICK_STAGES = ($clog2(P) + 1) / 2;

  logic signed [SQUARE_IN_W-1:0] pick_re_tree;
  logic signed [SQUARE_IN_W-1:0] pick_im_tree;
  logic        [  PICK_STAGES:0] pick_track;

  kd_frame_tree #(
      .COUNT(P),
      .IN_W (SQUARE_IN_W),
      .OUT_W(SQUARE_IN_W)
  ) u_pick_re (
      .clk     (clk),
      .tree_in (pick_re_w1),
      .tree_out(pick_re_tree)
  );

  kd_frame_tree #(
      .COUNT(P),
      .IN_W (SQUARE_IN_W),
      .OUT_W(SQUARE_IN_W)
  ) u_pick_im (
      .clk     (clk),
      .tree_in (pick_im_w1),
      .tree_out(pick_im_tree)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_track             <= '0;
      detect_frame_halves_re <= '0;
      detect_frame_halves_im <= '0;
    end else begin
      pick_track <= {pick_track[PICK_STAGES-1:0], pick_word_w0};
      if (pick_track[PICK_STAGES]) begin
        detect_frame_halves_re <= pick_re_tree;
        detect_frame_halves_im <= pick_im_tree;
      end
    end
  end

  // BEST LANE OF THE WORD
  logic                                   word_over;
  logic [  MAGNITUDE_W-1:0]               word_magnitude;
  logic [       LANE_W-1:0]               word_lane;
  logic [ARGMAX_STAGES-1:0][SF_POS_W-1:0] stream_argmax;

  kd_frame_argmax #(
      .COUNT  (P),
      .VALUE_W(MAGNITUDE_W)
  ) u_argmax (
      .clk              (clk),
      .rst_n            (rst_n),
      .argmax_valid     (over_w2),
      .argmax_value     (magnitude_w2),
      .argmax_best_valid(word_over),
      .argmax_best_value(word_magnitude),
      .argmax_best_index(word_lane)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_argmax <= '0;
    end else begin
      stream_argmax[0] <= stream_w2;
      for (int stage = 1; stage < ARGMAX_STAGES; stage++) begin
        stream_argmax[stage] <= stream_argmax[stage-1];
      end
    end
  end

  // PEAK
  // The peak is the largest over-threshold |C|^2 in the word of the first crossing and the
  // HALF_WORDS words after it. The window ends on the last training symbol. The far slope of
  // the same peak stays over threshold for up to 64 positions, so crossings are ignored for
  // HOLDOFF_WORDS after a report.
  typedef enum logic {
    PEAK_IDLE,
    PEAK_TRACK
  } peak_state_e;

  localparam int HOLDOFF_WORDS = 2 * HALF_WORDS;
  localparam int COUNT_W = $clog2(HOLDOFF_WORDS + 1);

  peak_state_e                   peak_state;
  logic        [    COUNT_W-1:0] peak_words;
  logic        [MAGNITUDE_W-1:0] peak_magnitude;
  logic        [   SF_POS_W-1:0] peak_end;
  logic        [   SF_POS_W-1:0] word_end;

  assign word_end = stream_argmax[ARGMAX_STAGES-1] + SF_POS_W'(word_lane);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_state         <= PEAK_IDLE;
      peak_words         <= '0;
      peak_magnitude     <= '0;
      peak_end           <= '0;
      detect_frame_peak  <= 1'b0;
      detect_frame_start <= '0;
    end else begin
      detect_frame_peak <= 1'b0;
      case (peak_state)
        PEAK_IDLE: begin
          if (peak_words != '0) begin
            peak_words <= peak_words - 1'b1;
          end else if (word_over) begin
            peak_state     <= PEAK_TRACK;
            peak_words     <= COUNT_W'(HALF_WORDS);
            peak_magnitude <= word_magnitude;
            peak_end       <= word_end;
          end
        end
        default: begin
          if (word_over && word_magnitude > peak_magnitude) begin
            peak_magnitude <= word_magnitude;
            peak_end       <= word_end;
          end
          peak_words <= peak_words - 1'b1;
          if (peak_words == COUNT_W'(1)) begin
            peak_state        <= PEAK_IDLE;
            peak_words        <= COUNT_W'(HOLDOFF_WORDS);
            detect_frame_peak <= 1'b1;
            if (word_over && word_magnitude > peak_magnitude) begin
              detect_frame_start <= word_end - SF_POS_W'(TRAIN_LEN - 1);
            end else begin
              detect_frame_start <= peak_end - SF_POS_W'(TRAIN_LEN - 1);
            end
          end
        end
      endcase
    end
  end

endmodule
