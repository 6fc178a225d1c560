// Bound assertions for kd_frame.
module kd_frame_checker
  import kd_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    // Data values are checked by the testbench reference, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_sym_t     [    NPOL-1:0][      P-1:0] mimo_frame_data,
    input kd_sb_t                                  mimo_frame_sb,
    input kd_sym_t     [    NPOL-1:0][      P-1:0] cpr_frame_data,
    input kd_sb_t                                  cpr_frame_sb,
    input kd_cfg_t                                 ctrl_all_cfg,
    input kd_seq_t                                 ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [SF_POS_W-1:0]              frame_mimo_pos,
    input logic                                    frame_mimo_pos_valid,
    input logic        [    NPOL-1:0][        2:0] frame_mimo_align,
    input logic signed [   NCO_W-1:0]              frame_foe_coarse_inc,
    input logic                                    frame_foe_coarse_valid,
    input logic        [         1:0]              frame_cpr_ref_map,
    input logic        [    NPOL-1:0][        1:0] frame_cpr_quadrant,
    input logic                                    frame_cpr_quadrant_valid,
    input logic                                    frame_demap_swap,
    input logic                                    frame_demap_conj,
    input logic        [    NPOL-1:0][SCALE_W-1:0] frame_demap_scale,
    input logic                                    frame_demap_locked,
    input logic                                    frame_adapt_same_pol,
    input logic                                    frame_ctrl_lock_lost,
    input logic                                    frame_ctrl_lock_gained,
    input logic                                    frame_ctrl_detected,
    input logic        [    NPOL-1:0][  SNR_W-1:0] frame_ctrl_snr,
    input logic                                    agree_loss,
    input logic                                    reinit_search,
    input logic        [    NPOL-1:0]              fine_arm,
    input logic                                    fine_cancel,
    input logic        [    NPOL-1:0]              fine_done,
    input logic        [    NPOL-1:0]              fine_over,
    input logic signed [kd_frame_pkg::FINE_SUM_W-1:0] fine_metric_re[NPOL],
    input logic signed [kd_frame_pkg::FINE_SUM_W-1:0] fine_metric_im[NPOL]
);

  // The history below resets with the unit and also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HISTORY
  // Clocks since the position became valid and since lock was gained, saturating.
  localparam int COUNT_W = 24;

  logic [COUNT_W-1:0] pos_valid_clocks;
  logic [COUNT_W-1:0] locked_clocks;
  logic               started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_clocks <= '0;
      locked_clocks    <= '0;
      started          <= 1'b0;
    end else begin
      started <= 1'b1;
      if (!frame_mimo_pos_valid) begin
        pos_valid_clocks <= '0;
      end else if (!(&pos_valid_clocks)) begin
        pos_valid_clocks <= pos_valid_clocks + 1'b1;
      end
      if (!frame_demap_locked) begin
        locked_clocks <= '0;
      end else if (!(&locked_clocks)) begin
        locked_clocks <= locked_clocks + 1'b1;
      end
    end
  end

  // POSITION
  a_pos_advances :
  assert property (started && frame_mimo_pos_valid && $past(
      frame_mimo_pos_valid
  ) |-> frame_mimo_pos == $past(
      frame_mimo_pos
  ) + SF_POS_W'(P))
  else $error("kd_frame: position did not advance by P");

  a_locked_has_pos :
  assert property (frame_demap_locked |-> frame_mimo_pos_valid)
  else $error("kd_frame: locked without a valid position");

  a_align_range :
  assert property ($signed(
      frame_mimo_align[0]
  ) >= -3'sd2 && $signed(
      frame_mimo_align[0]
  ) <= 3'sd2 && $signed(
      frame_mimo_align[1]
  ) >= -3'sd2 && $signed(
      frame_mimo_align[1]
  ) <= 3'sd2)
  else $error("kd_frame: aligner setting outside -2..+2");

  a_align_steady :
  assert property (started && frame_mimo_pos_valid && $past(
      frame_mimo_pos_valid
  ) |-> frame_mimo_align == $past(
      frame_mimo_align
  ))
  else $error("kd_frame: aligner moved while the position was valid");

  // LOCK
  a_gained_is_rise :
  assert property (started |-> frame_ctrl_lock_gained == (frame_demap_locked && !$past(
      frame_demap_locked
  )))
  else $error("kd_frame: lock_gained does not match the rise of locked");

  a_lost_is_fall :
  assert property (started && frame_ctrl_lock_lost |-> !frame_demap_locked && $past(
      frame_demap_locked
  ))
  else $error("kd_frame: lock_lost without a fall of locked");

  a_fall_has_cause :
  assert property (started && !frame_demap_locked && $past(
      frame_demap_locked
  ) |-> frame_ctrl_lock_lost || $past(
      ctrl_all_seq.reacquire
  ))
  else $error("kd_frame: lock fell without loss or reacquire");

  // A second confirmation is one training after the first, which also set the position.
  a_gain_after_two :
  assert property (frame_ctrl_lock_gained |-> pos_valid_clocks >= COUNT_W'(SF_WORDS - 2 * TRAIN_LEN / P))
  else $error("kd_frame: lock gained less than a superframe after the first confirmation");

  // Four misses in a row take at least three superframes after the lock. Two bad pilot groups
  // in a row take at least the 64 pilots of the second group in LOCKED, a quarter superframe.
  // A reinit of the Y row ends a lock at once.
  a_loss_after_four :
  assert property (frame_ctrl_lock_lost |-> $past(locked_clocks) >= COUNT_W'(3 * SF_WORDS) ||
      ($past(agree_loss) && $past(locked_clocks) >= COUNT_W'(SF_WORDS / 4)) || $past(reinit_search))
  else $error("kd_frame: lock lost sooner than four misses or two bad pilot groups allow");

  c_reinit_in_lock :
  cover property (reinit_search && frame_demap_locked);

  // PULSES
  a_gained_pulse :
  assert property (frame_ctrl_lock_gained |=> !frame_ctrl_lock_gained)
  else $error("kd_frame: lock_gained longer than one clock");

  a_lost_pulse :
  assert property (frame_ctrl_lock_lost |=> !frame_ctrl_lock_lost)
  else $error("kd_frame: lock_lost longer than one clock");

  a_coarse_pulse :
  assert property (frame_foe_coarse_valid |=> !frame_foe_coarse_valid)
  else $error("kd_frame: coarse_valid longer than one clock");

  a_quadrant_pulse :
  assert property (frame_cpr_quadrant_valid |=> !frame_cpr_quadrant_valid)
  else $error("kd_frame: quadrant_valid longer than one clock");

  a_quadrant_when_locked :
  assert property (frame_cpr_quadrant_valid |-> frame_demap_locked)
  else $error("kd_frame: quadrant given without lock");

  // MAP
  a_ref_map :
  assert property (frame_cpr_ref_map == {frame_demap_swap, frame_demap_conj})
  else $error("kd_frame: reference map differs from the demap swap and conj");

  // NOISE ESTIMATE
  // The next word at the CPR output holds a superframe start.
  logic start_next;

  assign start_next = cpr_frame_sb.pos_valid
      && cpr_frame_sb.pos > SF_POS_W'(SF_SYMBOLS - 2 * P)
      && cpr_frame_sb.pos <= SF_POS_W'(SF_SYMBOLS - P);

  a_scale_at_start :
  assert property (started && (frame_demap_scale != $past(
      frame_demap_scale
  ) || frame_ctrl_snr != $past(
      frame_ctrl_snr
  )) |-> $past(
      start_next && frame_demap_locked
  ))
  else $error("kd_frame: scale or SNR changed away from a superframe start");

  a_same_pol_pulse :
  assert property (frame_adapt_same_pol |=> !frame_adapt_same_pol)
  else $error("kd_frame: same_pol longer than one clock");

  // DETECTED
  a_detected_with_pos :
  assert property (frame_mimo_pos_valid |-> frame_ctrl_detected)
  else $error("kd_frame: position valid without detection");

  a_detected_drops :
  assert property (started && (frame_ctrl_lock_lost || $past(
      ctrl_all_seq.reacquire
  )) |-> !frame_ctrl_detected)
  else $error("kd_frame: detected held after a loss or a reacquire");

  // KNOWN VALUES
  a_known :
  assert property (!$isunknown(
      {
        frame_mimo_pos,
        frame_mimo_pos_valid,
        frame_mimo_align,
        frame_foe_coarse_inc,
        frame_foe_coarse_valid,
        frame_cpr_ref_map,
        frame_cpr_quadrant,
        frame_cpr_quadrant_valid,
        frame_demap_swap,
        frame_demap_conj,
        frame_demap_scale,
        frame_demap_locked,
        frame_adapt_same_pol,
        frame_ctrl_lock_lost,
        frame_ctrl_lock_gained,
        frame_ctrl_detected,
        frame_ctrl_snr
      }
  ))
  else $error("kd_frame: unknown value on an output");

  // FINE RESULTS
  // A result belongs to a window armed after the last cancel, and the window cannot report before
  // its words have passed, so a result a few clocks after an arm is one left from a cancel.
  localparam int FINE_MIN_CLOCKS = kd_frame_pkg::FINE_WORDS + 8;
  localparam int SINCE_W = $clog2(FINE_MIN_CLOCKS + 1);

  logic [NPOL-1:0]              fine_armed;
  logic [NPOL-1:0][SINCE_W-1:0] fine_since;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_armed <= '0;
      fine_since <= '0;
    end else begin
      for (int pol = 0; pol < NPOL; pol++) begin
        if (fine_arm[pol]) begin
          fine_armed[pol] <= 1'b1;
          fine_since[pol] <= '0;
        end else begin
          if (fine_cancel || fine_done[pol]) fine_armed[pol] <= 1'b0;
          if (fine_since[pol] != SINCE_W'(FINE_MIN_CLOCKS)) fine_since[pol] <= fine_since[pol] + 1'b1;
        end
      end
    end
  end

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_fine
    a_fine_result_armed :
    assert property (fine_done[pol] |-> fine_armed[pol] && fine_since[pol] == SINCE_W'(FINE_MIN_CLOCKS))
    else $error("kd_frame: fine result %0d without a window armed since the last cancel", pol);

    a_fine_zero_under :
    assert property (fine_done[pol] && fine_metric_re[pol] == '0 && fine_metric_im[pol] == '0
        |-> !fine_over[pol])
    else $error("kd_frame: fine result %0d over threshold with a zero metric", pol);
  end

endmodule

bind kd_frame kd_frame_checker u_kd_frame_checker (.*);
