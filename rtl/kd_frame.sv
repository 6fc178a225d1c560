// Superframe search, position counter and lock with swap and conjugation resolved.
module kd_frame
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t [NPOL-1:0][P-1:0] mimo_frame_data,
    // Only valid and clean are read at the MIMO output, the position is our own.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_sb_t                    mimo_frame_sb,
    input kd_sym_t [NPOL-1:0][P-1:0] cpr_frame_data,
    input kd_sb_t                    cpr_frame_sb,
    // Only the modulation is read from the configuration.
    input kd_cfg_t                   ctrl_all_cfg,
    input kd_seq_t                   ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      adapt_frame_reinit,

    output logic [SF_POS_W-1:0]      frame_mimo_pos,
    output logic                     frame_mimo_pos_valid,
    output logic [    NPOL-1:0][2:0] frame_mimo_align,

    output logic signed [NCO_W-1:0] frame_foe_coarse_inc,
    output logic                    frame_foe_coarse_valid,

    output logic [     1:0]      frame_cpr_ref_map,
    output logic [NPOL-1:0][1:0] frame_cpr_quadrant,
    output logic                 frame_cpr_quadrant_valid,

    output logic                         frame_demap_swap,
    output logic                         frame_demap_conj,
    output logic [NPOL-1:0][SCALE_W-1:0] frame_demap_scale,
    output logic                         frame_demap_locked,
    output logic                         frame_adapt_same_pol,
    output logic                         frame_ctrl_lock_lost,
    output logic                         frame_ctrl_lock_gained,
    output logic                         frame_ctrl_detected,
    output logic [NPOL-1:0][  SNR_W-1:0] frame_ctrl_snr
);

  localparam int MISS_LIMIT = 4;
  localparam int PAIR_WORDS = HALF_WORDS + 2;  // detector reports of one training
  localparam int MAX_SKEW = 4;  // output start difference the aligner can take up
  localparam int AGE_W = $clog2(PAIR_WORDS + 1);
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(16'h0100);

  typedef logic [SF_POS_W-1:0] pos_t;
  typedef logic signed [SF_POS_W-1:0] signed_pos_t;

  // STREAM POSITION
  // Free-running position of lane 0 of the word at the MIMO output. Every search result and
  // expected training start is kept in this count.
  pos_t stream_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_s0 <= '0;
    end else begin
      stream_s0 <= stream_s0 + pos_t'(P);
    end
  end

  // QUANTIZED INPUT
  // LOS counts as not clean.
  kd_frame_zq_t [NPOL-1:0][P-1:0] zq_s1;
  logic                           live_s1;
  logic                           clean_s1;
  pos_t                           stream_s1;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_quantize
    for (genvar lane = 0; lane < P; lane++) begin : g_lane
      kd_frame_quantize u_quantize (
          .clk                 (clk),
          .mimo_quantize_valid (mimo_frame_sb.valid),
          .mimo_quantize_symbol(mimo_frame_data[pol][lane]),
          .quantize_frame_zq_s1(zq_s1[pol][lane])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s1   <= 1'b0;
      clean_s1  <= 1'b0;
      stream_s1 <= '0;
    end else begin
      live_s1   <= 1'b1;
      clean_s1  <= mimo_frame_sb.valid && mimo_frame_sb.clean && !ctrl_all_seq.freeze;
      stream_s1 <= stream_s0;
    end
  end

  // PER-OUTPUT SEARCH
  logic        [NPOL-1:0]                 peak;
  pos_t        [NPOL-1:0]                 peak_start;
  pos_t        [NPOL-1:0]                 halves_end;
  logic signed [SQUARE_IN_W-1:0] halves_re     [NPOL];
  logic signed [SQUARE_IN_W-1:0] halves_im     [NPOL];
  logic        [NPOL-1:0]                 fine_arm;
  logic                                   fine_cancel;
  pos_t        [NPOL-1:0]                 fine_centre;
  logic        [NPOL-1:0]                 fine_done;
  logic        [NPOL-1:0]                 fine_clean;
  logic        [NPOL-1:0]                 fine_over;
  logic signed [           4:0] fine_offset   [NPOL];
  logic        [NPOL-1:0][           1:0] fine_ref;
  logic signed [FINE_SUM_W-1:0] fine_metric_re[NPOL];
  logic signed [FINE_SUM_W-1:0] fine_metric_im[NPOL];
  logic        [NPOL-1:0]                 quadrant_done;
  logic        [NPOL-1:0]                 quadrant_clean;
  logic        [NPOL-1:0][           1:0] quadrant_value;
  logic        [NPOL-1:0]                 pilot_done;
  logic        [NPOL-1:0]                 pilot_clean;
  logic        [NPOL-1:0][ NOISE_R_W-1:0] pilot_corner;
  logic        [NPOL-1:0][ NOISE_S_W-1:0] pilot_magnitude;
  logic        [NPOL-1:0][ NOISE_E_W-1:0] pilot_energy;
  logic        [NPOL-1:0][PILOT_SLOTS-1:0][1:0] pilot_turn;
  // Both outputs see one sideband, so the pilot flags and clean bit of output 0 stand for both.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NPOL-1:0][PILOT_SLOTS-1:0]      pilot_present;
  logic        [NPOL-1:0]                       pilot_word_clean;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    kd_frame_detect u_detect (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .frame_detect_zq_s1     (zq_s1[pol]),
        .frame_detect_live_s1   (live_s1),
        .frame_detect_clean_s1  (clean_s1),
        .frame_detect_stream_s1 (stream_s1),
        .frame_detect_halves_end(halves_end[pol]),
        .detect_frame_peak      (peak[pol]),
        .detect_frame_start     (peak_start[pol]),
        .detect_frame_halves_re (halves_re[pol]),
        .detect_frame_halves_im (halves_im[pol])
    );

    kd_frame_fine u_fine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .frame_fine_zq_s1    (zq_s1[pol]),
        .frame_fine_live_s1  (live_s1),
        .frame_fine_clean_s1 (clean_s1),
        .frame_fine_stream_s1(stream_s1),
        .frame_fine_arm      (fine_arm[pol]),
        .frame_fine_cancel   (fine_cancel),
        .frame_fine_centre   (fine_centre[pol]),
        .fine_frame_done     (fine_done[pol]),
        .fine_frame_clean    (fine_clean[pol]),
        .fine_frame_over     (fine_over[pol]),
        .fine_frame_offset   (fine_offset[pol]),
        .fine_frame_ref      (fine_ref[pol]),
        .fine_frame_metric_re(fine_metric_re[pol]),
        .fine_frame_metric_im(fine_metric_im[pol])
    );

    kd_frame_quadrant u_quadrant (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cpr_quadrant_data   (cpr_frame_data[pol]),
        .cpr_quadrant_sb     (cpr_frame_sb),
        .frame_quadrant_hold (ctrl_all_seq.freeze),
        .frame_quadrant_pol  (frame_demap_swap ^ 1'(pol)),
        .frame_quadrant_conj (frame_demap_conj),
        .quadrant_frame_done  (quadrant_done[pol]),
        .quadrant_frame_clean (quadrant_clean[pol]),
        .quadrant_frame_value (quadrant_value[pol])
    );

    kd_frame_pilot u_pilot (
        .clk               (clk),
        .rst_n             (rst_n),
        .cpr_pilot_data    (cpr_frame_data[pol]),
        .cpr_pilot_sb      (cpr_frame_sb),
        .frame_pilot_hold  (ctrl_all_seq.freeze),
        .frame_pilot_pol   (frame_demap_swap ^ 1'(pol)),
        .frame_pilot_conj  (frame_demap_conj),
        .pilot_frame_done  (pilot_done[pol]),
        .pilot_frame_clean (pilot_clean[pol]),
        .pilot_frame_corner(pilot_corner[pol]),
        .pilot_frame_magnitude(pilot_magnitude[pol]),
        .pilot_frame_energy(pilot_energy[pol]),
        .pilot_frame_present_s3(pilot_present[pol]),
        .pilot_frame_turn_s3   (pilot_turn[pol]),
        .pilot_frame_clean_s3  (pilot_word_clean[pol])
    );
  end

  // PAIRING
  // Both outputs must report a peak within PAIR_WORDS words of each other, with starts no
  // more than SPAN symbols apart.
  logic        [NPOL-1:0]            pair_seen;
  pos_t        [NPOL-1:0]            pair_start;
  logic        [NPOL-1:0][AGE_W-1:0] pair_age;
  signed_pos_t                       pair_skew;
  logic                              pair_ready;
  logic                              pair_close;

  assign pair_skew  = signed_pos_t'(pair_start[0] - pair_start[1]);
  assign pair_ready = &pair_seen;
  assign pair_close = pair_skew <= signed_pos_t'(SPAN) && pair_skew >= -signed_pos_t'(SPAN);

  // FINE RESULTS
  // Both windows report once per training, possibly a word apart.
  logic        [NPOL-1:0] result_seen;
  logic                   result_ready;
  logic                   result_clean;
  logic                   result_over;
  pos_t                   found_start_q;  // output X
  signed_pos_t            found_skew_q;
  logic                   skew_close_q;
  pos_t                   position_base_q;
  logic                   first_good;
  logic                   confirm_good;
  logic signed [     2:0] align_y_next;
  logic signed [     2:0] align_x_next;
  pos_t                   origin_next;
  pos_t                   position_next;

  assign result_ready = &result_seen;
  assign result_clean = &fine_clean;
  assign result_over  = &fine_over;

  // The starts and their skew are registered a clock ahead of the decision. A fine result holds
  // from its done pulse and result_ready rises a clock after the later one, so the registers hold
  // final values when the decision reads them. The position base is taken a clock early, so it
  // carries one more P.
  always_ff @(posedge clk or negedge rst_n) begin
    pos_t        start_x;
    signed_pos_t skew;
    if (!rst_n) begin
      found_start_q   <= '0;
      found_skew_q    <= '0;
      skew_close_q    <= 1'b0;
      position_base_q <= '0;
    end else begin
      start_x = fine_centre[0] + pos_t'(signed_pos_t'(fine_offset[0]));
      skew = signed_pos_t'(fine_centre[0] - fine_centre[1])
          + (signed_pos_t'(fine_offset[0]) - signed_pos_t'(fine_offset[1]));
      found_start_q   <= start_x;
      found_skew_q    <= skew;
      skew_close_q    <= skew <= signed_pos_t'(MAX_SKEW) && skew >= -signed_pos_t'(MAX_SKEW);
      position_base_q <= stream_s0 + pos_t'(3 * P) - start_x;
    end
  end

  always_comb begin
    first_good = result_over && fine_ref[0][0] != fine_ref[1][0]
        && fine_ref[0][1] == fine_ref[1][1] && skew_close_q;
    confirm_good = result_over && fine_offset[0] == '0 && fine_offset[1] == '0
        && fine_ref[0] == {frame_demap_conj, frame_demap_swap}
        && fine_ref[1] == {frame_demap_conj, !frame_demap_swap};
    // Y is delayed by ceil(skew / 2) and X takes the rest, so both starts land on one origin.
    align_y_next = 3'((found_skew_q + signed_pos_t'(1)) >>> 1);
    align_x_next = align_y_next - 3'(found_skew_q);
    origin_next = found_start_q + pos_t'(signed_pos_t'(align_x_next));
    position_next = position_base_q - pos_t'(signed_pos_t'(align_x_next));
  end

  // LOCK STATE
  typedef enum logic [1:0] {
    LOCK_SEARCH,
    LOCK_FINE,
    LOCK_CONFIRM,
    LOCK_LOCKED
  } lock_state_e;

  lock_state_e       lock_state;
  logic        [1:0] misses;
  logic              quadrant_pending;
  logic              cordic_start;

  // PILOT AGREEMENT
  logic              cfg_mode_16qam;
  logic              agree_bad;
  logic              agree_miss;
  logic              agree_settled;
  logic              agree_enable;
  logic              agree_fail;  // in CONFIRM
  logic              agree_loss;  // in LOCKED

  kd_frame_agree u_agree (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_agree_confirm   (lock_state == LOCK_CONFIRM),
      .frame_agree_locked    (lock_state == LOCK_LOCKED),
      .frame_agree_settle    (frame_foe_coarse_valid || frame_cpr_quadrant_valid),
      .frame_agree_reacquire (ctrl_all_seq.reacquire),
      .frame_agree_qam       (cfg_mode_16qam),
      .frame_agree_present_s3(pilot_present[0]),
      .frame_agree_turn_s3   (pilot_turn),
      .frame_agree_clean_s3  (pilot_word_clean[0]),
      .agree_frame_bad       (agree_bad),
      .agree_frame_miss      (agree_miss),
      .agree_frame_settled   (agree_settled)
  );

  assign agree_enable = agree_settled && !frame_foe_coarse_valid && !frame_cpr_quadrant_valid &&
      !ctrl_all_seq.reacquire;
  assign agree_fail = lock_state == LOCK_CONFIRM && agree_enable && agree_bad;
  assign agree_loss = lock_state == LOCK_LOCKED && agree_enable && agree_bad && agree_miss;

  // A reinitialized Y row invalidates every training found on the old one, so the search starts
  // again and a lock is lost.
  logic reinit_search;

  assign reinit_search = adapt_frame_reinit && lock_state != LOCK_SEARCH
      && !ctrl_all_seq.reacquire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state             <= LOCK_SEARCH;
      misses                 <= '0;
      quadrant_pending       <= 1'b0;
      pair_seen              <= '0;
      pair_start             <= '0;
      pair_age               <= '0;
      result_seen            <= '0;
      fine_arm               <= '0;
      fine_centre            <= '0;
      cordic_start           <= 1'b0;
      frame_mimo_pos         <= '0;
      frame_mimo_pos_valid   <= 1'b0;
      frame_mimo_align       <= '0;
      frame_demap_swap       <= 1'b0;
      frame_demap_conj       <= 1'b0;
      frame_demap_locked     <= 1'b0;
      frame_ctrl_lock_gained <= 1'b0;
      frame_ctrl_lock_lost   <= 1'b0;
    end else begin
      fine_arm               <= '0;
      cordic_start           <= 1'b0;
      frame_ctrl_lock_gained <= 1'b0;
      frame_ctrl_lock_lost   <= 1'b0;
      frame_mimo_pos         <= frame_mimo_pos + pos_t'(P);

      // Fine results of both outputs
      for (int pol = 0; pol < NPOL; pol++) begin
        if (fine_done[pol]) begin
          result_seen[pol] <= 1'b1;
        end
      end

      // Detector reports, only while searching
      for (int pol = 0; pol < NPOL; pol++) begin
        if (lock_state != LOCK_SEARCH || !ctrl_all_seq.frame_search) begin
          pair_seen[pol] <= 1'b0;
        end else if (peak[pol]) begin
          pair_seen[pol]  <= 1'b1;
          pair_start[pol] <= peak_start[pol];
          pair_age[pol]   <= '0;
        end else if (pair_seen[pol]) begin
          pair_age[pol] <= pair_age[pol] + 1'b1;
          if (pair_age[pol] == AGE_W'(PAIR_WORDS)) begin
            pair_seen[pol] <= 1'b0;
          end
        end
      end

      if (ctrl_all_seq.reacquire) begin
        lock_state           <= LOCK_SEARCH;
        misses               <= '0;
        quadrant_pending     <= 1'b0;
        pair_seen            <= '0;
        result_seen          <= '0;
        frame_mimo_pos_valid <= 1'b0;
        frame_mimo_align     <= '0;
        frame_demap_locked   <= 1'b0;
      end else if (reinit_search) begin
        lock_state           <= LOCK_SEARCH;
        misses               <= '0;
        quadrant_pending     <= 1'b0;
        result_seen          <= '0;
        frame_mimo_pos_valid <= 1'b0;
        frame_mimo_align     <= '0;
        frame_demap_locked   <= 1'b0;
        frame_ctrl_lock_lost <= lock_state == LOCK_LOCKED;
      end else begin
        case (lock_state)
          LOCK_SEARCH: begin
            result_seen <= '0;
            if (pair_ready && !(|peak)) begin
              pair_seen <= '0;
              if (pair_close) begin
                lock_state  <= LOCK_FINE;
                fine_arm    <= '1;
                fine_centre <= pair_start;
              end
            end
          end

          LOCK_FINE: begin
            if (result_ready) begin
              result_seen <= '0;
              if (!result_clean) begin
                fine_arm <= '1;
              end else if (first_good) begin
                lock_state           <= LOCK_CONFIRM;
                fine_arm             <= '1;
                fine_centre          <= {origin_next, origin_next};
                cordic_start         <= 1'b1;
                frame_mimo_pos       <= position_next;
                frame_mimo_pos_valid <= 1'b1;
                frame_mimo_align[0]  <= align_x_next;
                frame_mimo_align[1]  <= align_y_next;
                frame_demap_swap     <= fine_ref[0][0];
                frame_demap_conj     <= fine_ref[0][1];
              end else begin
                lock_state <= LOCK_SEARCH;
              end
            end
          end

          LOCK_CONFIRM: begin
            if (agree_fail) begin
              lock_state           <= LOCK_SEARCH;
              result_seen          <= '0;
              frame_mimo_pos_valid <= 1'b0;
              frame_mimo_align     <= '0;
            end else if (result_ready) begin
              result_seen <= '0;
              if (!result_clean) begin
                fine_arm <= '1;
              end else if (confirm_good) begin
                lock_state             <= LOCK_LOCKED;
                misses                 <= '0;
                quadrant_pending       <= 1'b1;
                fine_arm               <= '1;
                frame_demap_locked     <= 1'b1;
                frame_ctrl_lock_gained <= 1'b1;
              end else begin
                lock_state           <= LOCK_SEARCH;
                frame_mimo_pos_valid <= 1'b0;
                frame_mimo_align     <= '0;
              end
            end
          end

          default: begin
            if (quadrant_pending && (&quadrant_done) && (&quadrant_clean)) begin
              quadrant_pending <= 1'b0;
            end
            if (agree_loss) begin
              lock_state           <= LOCK_SEARCH;
              misses               <= '0;
              result_seen          <= '0;
              quadrant_pending     <= 1'b0;
              frame_mimo_pos_valid <= 1'b0;
              frame_mimo_align     <= '0;
              frame_demap_locked   <= 1'b0;
              frame_ctrl_lock_lost <= 1'b1;
            end else if (result_ready) begin
              result_seen <= '0;
              if (!result_clean) begin
                fine_arm <= '1;
              end else if (confirm_good) begin
                misses   <= '0;
                fine_arm <= '1;
              end else if (misses == 2'(MISS_LIMIT - 1)) begin
                lock_state           <= LOCK_SEARCH;
                misses               <= '0;
                quadrant_pending     <= 1'b0;
                frame_mimo_pos_valid <= 1'b0;
                frame_mimo_align     <= '0;
                frame_demap_locked   <= 1'b0;
                frame_ctrl_lock_lost <= 1'b1;
              end else begin
                misses   <= misses + 1'b1;
                fine_arm <= '1;
              end
            end
          end
        endcase
      end
    end
  end

  // FINE CANCEL
  // Registered so that the verdict gates end at a flop of this module. kd_frame_fine drops its
  // window a clock later than the failure, and a result of that window can still leave it in that
  // clock, but the unit is in SEARCH by then and ignores it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_cancel <= 1'b0;
    end else begin
      fine_cancel <= ctrl_all_seq.reacquire || agree_fail || agree_loss || reinit_search;
    end
  end

  // COARSE OFFSET
  // The differential correlation gives the phase step over +/-pi but moves with the crosstalk
  // of an equalizer that has not settled. The halves window gives 128 steps modulo 2*pi, and a
  // static equalizer repeats the training with period 128 whatever it mixes, so that angle
  // carries no such bias. The step picks the turn of the halves angle, which holds while the
  // step is within pi/128 of the offset. Both angles take the one CORDIC on successive clocks.
  localparam int HALF_SHIFT = $clog2(TRAIN_HALF);

  typedef logic [NCO_W-1:0] angle_t;

  logic                          cordic_halves;
  logic                          cordic_done;
  logic signed [      NCO_W-1:0] cordic_angle;
  logic signed [CORDIC_IN_W-1:0] cordic_re;
  logic signed [CORDIC_IN_W-1:0] cordic_im;
  logic                          step_valid;
  angle_t                        step_angle;
  logic                          residual_valid;
  angle_t                        residual;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halves_end <= '0;
    end else begin
      for (int pol = 0; pol < NPOL; pol++) begin
        halves_end[pol] <= fine_centre[pol] + pos_t'(TRAIN_LEN - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_start) begin
      cordic_re <= CORDIC_IN_W'(halves_re[0]) + CORDIC_IN_W'(halves_re[1]);
      cordic_im <= CORDIC_IN_W'(halves_im[0]) + CORDIC_IN_W'(halves_im[1]);
    end else begin
      cordic_re <= CORDIC_IN_W'(fine_metric_re[0]) + CORDIC_IN_W'(fine_metric_re[1]);
      cordic_im <= CORDIC_IN_W'(fine_metric_im[0]) + CORDIC_IN_W'(fine_metric_im[1]);
    end
  end

  kd_frame_cordic u_cordic (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_cordic_start(cordic_start || cordic_halves),
      .frame_cordic_re   (cordic_re),
      .frame_cordic_im   (cordic_im),
      .cordic_frame_done (cordic_done),
      .cordic_frame_angle(cordic_angle)
  );

  // Step angle first, halves angle on the next clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_halves  <= 1'b0;
      step_valid     <= 1'b0;
      step_angle     <= '0;
      residual_valid <= 1'b0;
      residual       <= '0;
    end else begin
      cordic_halves  <= cordic_start;
      step_valid     <= cordic_done && !step_valid;
      residual_valid <= cordic_done && step_valid;
      if (cordic_done && !step_valid) begin
        step_angle <= cordic_angle;
      end
      if (cordic_done && step_valid) begin
        residual <= cordic_angle - (step_angle << HALF_SHIFT);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_foe_coarse_inc   <= '0;
      frame_foe_coarse_valid <= 1'b0;
    end else begin
      frame_foe_coarse_valid <= residual_valid && !ctrl_all_seq.reacquire;
      if (residual_valid) begin
        frame_foe_coarse_inc <= step_angle + angle_t'($signed(residual) >>> HALF_SHIFT);
      end
    end
  end

  // INITIAL QUADRANT
  // Taken from the first clean training at the phase-search output once locked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cpr_quadrant       <= '0;
      frame_cpr_quadrant_valid <= 1'b0;
    end else begin
      frame_cpr_quadrant_valid <= 1'b0;
      if (lock_state == LOCK_LOCKED && quadrant_pending && (&quadrant_done) && (&quadrant_clean)
          && !ctrl_all_seq.reacquire) begin
        frame_cpr_quadrant       <= quadrant_value;
        frame_cpr_quadrant_valid <= 1'b1;
      end
    end
  end

  assign frame_cpr_ref_map   = {frame_demap_swap, frame_demap_conj};
  assign frame_ctrl_detected = lock_state != LOCK_SEARCH;

  // SAME POLARIZATION
  // Both outputs over threshold on references of one polarization.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_adapt_same_pol <= 1'b0;
    end else begin
      frame_adapt_same_pol <= lock_state != LOCK_SEARCH && result_ready && result_clean
          && result_over && fine_ref[0][0] == fine_ref[1][0] && !ctrl_all_seq.reacquire;
    end
  end

  // NOISE ESTIMATE
  // Pilots only, because the training symbols sit among corner points in 16QAM and see more ISI
  // than the data. A superframe counts only when the quadrant was set before its training and
  // lock held to its last pilot.
  logic                                   train_ready;
  logic                                   noise_start;
  logic        [NPOL-1:0][ NOISE_R_W-1:0] known_corner;
  logic        [NPOL-1:0][ NOISE_S_W-1:0] known_magnitude;
  logic        [NPOL-1:0][ NOISE_E_W-1:0] known_energy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mode_16qam <= kd_regs_pkg::CFG_RESET.mode_16qam;
      train_ready    <= 1'b0;
      noise_start    <= 1'b0;
    end else begin
      if (cpr_frame_sb.commit) begin
        cfg_mode_16qam <= ctrl_all_cfg.mode_16qam;
      end
      noise_start <= train_ready && (&pilot_done) && (&pilot_clean)
          && lock_state == LOCK_LOCKED && !ctrl_all_seq.reacquire;
      if (lock_state != LOCK_LOCKED || ctrl_all_seq.reacquire) begin
        train_ready <= 1'b0;
      end else if (&quadrant_done) begin
        train_ready <= (&quadrant_clean) && !quadrant_pending;
      end else if (&pilot_done) begin
        train_ready <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      known_corner[pol]    <= pilot_corner[pol];
      known_magnitude[pol] <= pilot_magnitude[pol];
      known_energy[pol]    <= pilot_energy[pol];
    end
  end

  logic [NPOL-1:0]               noise_done;
  logic [NPOL-1:0][SCALE_W-1:0] noise_scale;
  logic [NPOL-1:0][  SNR_W-1:0] noise_snr;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_noise
    kd_frame_noise u_noise (
        .clk               (clk),
        .rst_n             (rst_n),
        .frame_noise_start (noise_start),
        .frame_noise_corner(known_corner[pol]),
        .frame_noise_magnitude(known_magnitude[pol]),
        .frame_noise_energy(known_energy[pol]),
        .frame_noise_qam   (cfg_mode_16qam),
        .noise_frame_done  (noise_done[pol]),
        .noise_frame_scale (noise_scale[pol]),
        .noise_frame_snr   (noise_snr[pol])
    );
  end

  // SCALE AND SNR UPDATE
  // A result is held until the word at the CPR output before a superframe start, so the new
  // values reach kd_demap with the word that holds symbol 0.
  logic                         staged;
  logic [NPOL-1:0][SCALE_W-1:0] staged_scale;
  logic [NPOL-1:0][  SNR_W-1:0] staged_snr;
  logic                         start_next;

  assign start_next = cpr_frame_sb.pos_valid && cpr_frame_sb.pos > SF_POS_W'(SF_SYMBOLS - 2 * P)
      && cpr_frame_sb.pos <= SF_POS_W'(SF_SYMBOLS - P);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged            <= 1'b0;
      frame_demap_scale <= {NPOL{SCALE_ONE}};
      frame_ctrl_snr    <= '0;
    end else begin
      if (lock_state != LOCK_LOCKED) begin
        staged <= 1'b0;
      end else if (&noise_done) begin
        staged <= 1'b1;
      end else if (staged && start_next) begin
        staged            <= 1'b0;
        frame_demap_scale <= staged_scale;
        frame_ctrl_snr[0] <= staged_snr[frame_demap_swap];
        frame_ctrl_snr[1] <= staged_snr[!frame_demap_swap];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (&noise_done) begin
      staged_scale <= noise_scale;
      staged_snr   <= noise_snr;
    end
  end

endmodule
