// Decimating 2x2 butterfly equalizer with a per-polarization symbol aligner at its output.
module kd_mimo
  import kd_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  kd_smp_t [    NPOL-1:0][  T2-1:0]           timing_mimo_data,
    input  kd_sb_t                                     timing_mimo_sb,
    // No committed field acts in the equalizer, and the marker only passes through.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kd_cfg_t                                    ctrl_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kd_tap_t [    NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    input  logic                                       adapt_mimo_taps_load,
    input  logic    [SF_POS_W-1:0]                     frame_mimo_pos,
    input  logic                                       frame_mimo_pos_valid,
    input  logic    [    NPOL-1:0][     2:0]           frame_mimo_align,
    output kd_sym_t [    NPOL-1:0][   P-1:0]           mimo_foe_data,
    output kd_sb_t                                     mimo_foe_sb,
    output logic                                       mimo_ctrl_sat
);

  localparam int HISTORY = NTAP - 2;  // T/2 samples kept from the previous word
  localparam int WINDOW = HISTORY + T2;
  localparam int CENTRE = NTAP / 2;
  localparam int SUM_W = SMP_W + 1;
  localparam int TAP_SUM_W = TAP_W + 1;
  localparam int TAP_ONE = 1 << (TAP_W - 2);  // 1.0 in Q1.10
  localparam int ALIGN_W = 3;
  localparam int ALIGN_MAX = 2;
  localparam int ALIGN_KEEP = 2 * ALIGN_MAX;  // symbols kept from the previous word
  localparam int SAT_GROUP = 16;
  localparam int SAT_GROUPS = NPOL * P / SAT_GROUP;

  // Stage numbers of the path, s1 (input register) to s9 (output register).
  localparam int STAGE_SUM = 6;
  localparam int STAGE_ALIGN = 7;

  kd_sb_t sb_q[1:MIMO_DEPTH];

  // INPUT WINDOW
  // Positions 0 to HISTORY-1 hold the tail of the previous word, the rest the current word.
  // The window and the tap set are packed so that the symbol slices take plain part-selects.
  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [SUM_W-1:0] sample_sum_t;
  typedef logic signed [TAP_W-1:0] tap_part_t;
  typedef logic signed [TAP_SUM_W-1:0] tap_sum_t;

  sample_t     [NPOL-1:0][     T2-1:0] current_re_s1;
  sample_sum_t [NPOL-1:0][     T2-1:0] current_sum_s1;
  sample_sum_t [NPOL-1:0][     T2-1:0] current_diff_s1;
  sample_t     [NPOL-1:0][HISTORY-1:0] history_re_s1;
  sample_sum_t [NPOL-1:0][HISTORY-1:0] history_sum_s1;
  sample_sum_t [NPOL-1:0][HISTORY-1:0] history_diff_s1;
  sample_t     [NPOL-1:0][ WINDOW-1:0] window_re_s1;
  sample_sum_t [NPOL-1:0][ WINDOW-1:0] window_sum_s1;
  sample_sum_t [NPOL-1:0][ WINDOW-1:0] window_diff_s1;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar index = 0; index < T2; index++) begin : g_sample
      kd_mimo_sample u_sample (
          .clk           (clk),
          .sample        (timing_mimo_data[pol][index]),
          .sample_re_s1  (current_re_s1[pol][index]),
          .sample_sum_s1 (current_sum_s1[pol][index]),
          .sample_diff_s1(current_diff_s1[pol][index])
      );
    end

    assign window_re_s1[pol]   = {current_re_s1[pol], history_re_s1[pol]};
    assign window_sum_s1[pol]  = {current_sum_s1[pol], history_sum_s1[pol]};
    assign window_diff_s1[pol] = {current_diff_s1[pol], history_diff_s1[pol]};
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      history_re_s1[pol]   <= current_re_s1[pol][T2-1-:HISTORY];
      history_sum_s1[pol]  <= current_sum_s1[pol][T2-1-:HISTORY];
      history_diff_s1[pol] <= current_diff_s1[pol][T2-1-:HISTORY];
    end
  end

  // TAPS IN USE
  // The set is taken whole in the cycle of the load pulse, so the word on the input in that
  // cycle is the first one multiplied by it.
  tap_part_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] tap_re_q;
  tap_part_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] tap_im_q;
  tap_sum_t  [NPOL-1:0][NPOL-1:0][NTAP-1:0] tap_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            tap_re_q[out_pol][in_pol][tap] <=
                (out_pol == in_pol && tap == CENTRE) ? TAP_W'(TAP_ONE) : '0;
            tap_im_q[out_pol][in_pol][tap] <= '0;
            tap_sum_q[out_pol][in_pol][tap] <=
                (out_pol == in_pol && tap == CENTRE) ? TAP_SUM_W'(TAP_ONE) : '0;
          end
        end
      end
    end else if (adapt_mimo_taps_load) begin
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            tap_re_q[out_pol][in_pol][tap] <= adapt_mimo_taps[out_pol][in_pol][tap].re;
            tap_im_q[out_pol][in_pol][tap] <= adapt_mimo_taps[out_pol][in_pol][tap].im;
            tap_sum_q[out_pol][in_pol][tap] <=
                TAP_SUM_W'(adapt_mimo_taps[out_pol][in_pol][tap].re)
                + TAP_SUM_W'(adapt_mimo_taps[out_pol][in_pol][tap].im);
          end
        end
      end
    end
  end

  // BUTTERFLY
  // Output symbol j multiplies tap t with window position 2j + 14 - t, that is T/2 sample
  // 2j + 1 - t of the current word, so the centre tap sits on sample 2j - 6. Its slice takes
  // window positions 2j to 2j + 14 of both input pols.
  kd_sym_t [NPOL-1:0][P-1:0] symbol_s6;
  logic    [NPOL-1:0][P-1:0] symbol_sat_s6;

  for (genvar out_pol = 0; out_pol < NPOL; out_pol++) begin : g_out
    for (genvar lane = 0; lane < P; lane++) begin : g_lane
      kd_mimo_symbol u_symbol (
          .clk           (clk),
          .sample_re_s1  ({window_re_s1[1][2*lane+:NTAP], window_re_s1[0][2*lane+:NTAP]}),
          .sample_sum_s1 ({window_sum_s1[1][2*lane+:NTAP], window_sum_s1[0][2*lane+:NTAP]}),
          .sample_diff_s1({window_diff_s1[1][2*lane+:NTAP], window_diff_s1[0][2*lane+:NTAP]}),
          .tap_re        (tap_re_q[out_pol]),
          .tap_im        (tap_im_q[out_pol]),
          .tap_sum       (tap_sum_q[out_pol]),
          .symbol_s6     (symbol_s6[out_pol][lane]),
          .sat_s6        (symbol_sat_s6[out_pol][lane])
      );
    end
  end

  // ALIGNER
  // Lane j of pol r takes filter output j - 2 - align[r], which reaches back into the last
  // four symbols of the previous word. Settings outside -2..+2 are clamped.
  kd_sym_t [NPOL-1:0][ALIGN_KEEP-1:0] symbol_tail_s6;  // previous word, last four symbols
  logic clean_tail_s6;
  logic signed [NPOL-1:0][ALIGN_W-1:0] align_q;
  kd_sym_t [NPOL-1:0][ALIGN_KEEP+P-1:0] align_source;
  kd_sym_t [NPOL-1:0][P-1:0] aligned_s7;
  kd_sym_t [NPOL-1:0][P-1:0] aligned_s8;
  logic align_uses_tail;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      symbol_tail_s6[pol] <= symbol_s6[pol][P-1-:ALIGN_KEEP];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_tail_s6 <= 1'b0;
      for (int pol = 0; pol < NPOL; pol++) begin
        align_q[pol] <= '0;
      end
    end else begin
      clean_tail_s6 <= sb_q[STAGE_SUM].clean;
      for (int pol = 0; pol < NPOL; pol++) begin
        if ($signed(frame_mimo_align[pol]) > ALIGN_W'(ALIGN_MAX)) begin
          align_q[pol] <= ALIGN_W'(ALIGN_MAX);
        end else if ($signed(frame_mimo_align[pol]) < ALIGN_W'(-ALIGN_MAX)) begin
          align_q[pol] <= ALIGN_W'(-ALIGN_MAX);
        end else begin
          align_q[pol] <= $signed(frame_mimo_align[pol]);
        end
      end
    end
  end

  assign align_uses_tail = (align_q[0] != ALIGN_W'(-ALIGN_MAX))
      || (align_q[1] != ALIGN_W'(-ALIGN_MAX));

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      align_source[pol] = {symbol_s6[pol], symbol_tail_s6[pol]};
    end
  end

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_align
    for (genvar lane = 0; lane < P; lane++) begin : g_lane
      kd_mimo_align u_align (
          .clk       (clk),
          .align     (align_q[pol]),
          .source_s6 (align_source[pol][lane+:ALIGN_KEEP+1]),
          .aligned_s7(aligned_s7[pol][lane])
      );
    end
  end

  always_ff @(posedge clk) begin
    aligned_s8    <= aligned_s7;
    mimo_foe_data <= aligned_s8;
  end

  // SATURATION EVENT
  // Flags count only in clean words, which also keeps unknown history after reset away from
  // the counter.
  logic [SAT_GROUPS-1:0] sat_group_s7;
  logic                  sat_s8;
  logic [    NPOL*P-1:0] symbol_sat_flat_s6;

  assign symbol_sat_flat_s6 = symbol_sat_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_group_s7  <= '0;
      sat_s8        <= 1'b0;
      mimo_ctrl_sat <= 1'b0;
    end else begin
      for (int group = 0; group < SAT_GROUPS; group++) begin
        sat_group_s7[group] <= sb_q[STAGE_SUM].clean
            && (|symbol_sat_flat_s6[group*SAT_GROUP+:SAT_GROUP]);
      end
      sat_s8        <= |sat_group_s7;
      mimo_ctrl_sat <= sat_s8;
    end
  end

  // SIDEBAND
  // A filter word uses its own input word and the tail of the one before. The aligned word
  // also uses the previous filter word unless both pols sit at -2.
  logic input_clean_q;  // clean bit of the previous input word

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_clean_q <= 1'b0;
      for (int stage = 1; stage <= MIMO_DEPTH; stage++) begin
        sb_q[stage] <= SB_IDLE;
      end
    end else begin
      input_clean_q <= timing_mimo_sb.clean;

      sb_q[1]       <= timing_mimo_sb;
      sb_q[1].clean <= timing_mimo_sb.clean && input_clean_q;

      for (int stage = 2; stage <= MIMO_DEPTH; stage++) begin
        sb_q[stage] <= sb_q[stage-1];
      end

      sb_q[STAGE_ALIGN].clean <= sb_q[STAGE_ALIGN-1].clean && (clean_tail_s6 || !align_uses_tail);

      sb_q[MIMO_DEPTH].pos <= frame_mimo_pos;
      sb_q[MIMO_DEPTH].pos_valid <= frame_mimo_pos_valid;
    end
  end

  assign mimo_foe_sb = sb_q[MIMO_DEPTH];

endmodule
