// Bound assertions for kd_mimo.
module kd_mimo_checker
  import kd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    // Data values and configuration are checked by the testbench reference, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_smp_t [    NPOL-1:0][  T2-1:0]           timing_mimo_data,
    input kd_cfg_t                                    ctrl_all_cfg,
    // The pos fields arriving from kd_timing are ignored by the unit.
    input kd_sb_t                                     timing_mimo_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input kd_tap_t [    NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    input logic                                       adapt_mimo_taps_load,
    input logic    [SF_POS_W-1:0]                     frame_mimo_pos,
    input logic                                       frame_mimo_pos_valid,
    input logic    [    NPOL-1:0][     2:0]           frame_mimo_align,
    input kd_sym_t [    NPOL-1:0][   P-1:0]           mimo_foe_data,
    input kd_sb_t                                     mimo_foe_sb,
    input logic                                       mimo_ctrl_sat
);

  // The settle counter resets with the unit, and the same reset disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // History older than the last reset is not compared.
  localparam int SETTLE = MIMO_DEPTH + 2;
  localparam int ALIGN_DELAY = 4;  // frame_mimo_align to the word it first applies to

  int unsigned run_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles <= 0;
    end else if (run_cycles < SETTLE) begin
      run_cycles <= run_cycles + 1;
    end
  end

  // SIDEBAND DEPTH
  a_valid_depth :
  assert property (run_cycles >= MIMO_DEPTH |-> mimo_foe_sb.valid == $past(
      timing_mimo_sb.valid, MIMO_DEPTH
  ))
  else $error("kd_mimo: valid is not delayed by MIMO_DEPTH");

  a_tag_depth :
  assert property (run_cycles >= MIMO_DEPTH |-> mimo_foe_sb.tag == $past(
      timing_mimo_sb.tag, MIMO_DEPTH
  ))
  else $error("kd_mimo: tag is not delayed by MIMO_DEPTH");

  a_commit_depth :
  assert property (run_cycles >= MIMO_DEPTH |-> mimo_foe_sb.commit == $past(
      timing_mimo_sb.commit, MIMO_DEPTH
  ))
  else $error("kd_mimo: commit is not delayed by MIMO_DEPTH");

  a_idle_before_first_word :
  assert property (run_cycles < MIMO_DEPTH
                   |-> !mimo_foe_sb.valid && !mimo_foe_sb.clean && !mimo_foe_sb.tag
                       && !mimo_foe_sb.commit)
  else $error("kd_mimo: sideband left reset before the first word arrived");

  // POSITION STAMP
  a_pos_stamp :
  assert property (run_cycles >= 1 |-> mimo_foe_sb.pos_valid == $past(
      frame_mimo_pos_valid
  ) && mimo_foe_sb.pos == $past(
      frame_mimo_pos
  ))
  else $error("kd_mimo: pos is not the frame position of the previous cycle");

  // CLEAN RULE
  // Filter word: its own input word and the previous one. The aligner adds the previous
  // filter word unless both pols sit at -2 (or below, clamped).
  logic [MIMO_DEPTH+2:1] input_clean_history;  // bit k: input clean bit k cycles ago
  logic [ ALIGN_DELAY:1] align_low_history;  // both pols at -2 or below

  always_ff @(posedge clk) begin
    input_clean_history <= {input_clean_history[MIMO_DEPTH+1:1], timing_mimo_sb.clean};
    align_low_history <= {
      align_low_history[ALIGN_DELAY-1:1],
      ($signed(frame_mimo_align[0]) <= -2) && ($signed(frame_mimo_align[1]) <= -2)
    };
  end

  logic filter_clean;
  logic previous_filter_clean;
  logic expected_clean;

  assign filter_clean = input_clean_history[MIMO_DEPTH] && input_clean_history[MIMO_DEPTH+1];
  assign previous_filter_clean = input_clean_history[MIMO_DEPTH+1]
      && input_clean_history[MIMO_DEPTH+2];
  assign expected_clean = filter_clean && (align_low_history[ALIGN_DELAY] || previous_filter_clean);

  a_clean_rule :
  assert property (run_cycles >= SETTLE |-> mimo_foe_sb.clean == expected_clean)
  else $error("kd_mimo: clean is not the AND of the input words used");

  a_clean_needs_valid :
  assert property (mimo_foe_sb.clean |-> mimo_foe_sb.valid)
  else $error("kd_mimo: clean word that is not valid");

  // SATURATION EVENT
  a_sat_only_clean :
  assert property (run_cycles >= SETTLE && mimo_ctrl_sat |-> filter_clean)
  else $error("kd_mimo: saturation reported for a word that is not clean");

  // NO UNKNOWNS
  a_sb_known :
  assert property (!$isunknown(mimo_foe_sb) && !$isunknown(mimo_ctrl_sat))
  else $error("kd_mimo: unknown sideband or saturation event");

  a_data_known :
  assert property (mimo_foe_sb.clean |-> !$isunknown(mimo_foe_data))
  else $error("kd_mimo: unknown data in a clean word");

  a_taps_known_at_load :
  assert property (adapt_mimo_taps_load |-> !$isunknown(adapt_mimo_taps))
  else $error("kd_mimo: unknown taps offered with a load");


  // COVER POINTS
  logic align_clamped;

  assign align_clamped = ($signed(frame_mimo_align[0]) > 3'sd2)
      || ($signed(frame_mimo_align[0]) < -3'sd2)
      || ($signed(frame_mimo_align[1]) > 3'sd2)
      || ($signed(frame_mimo_align[1]) < -3'sd2);

  c_taps_load :
  cover property (adapt_mimo_taps_load);
  c_align_clamped :
  cover property (align_clamped);
  c_clean_lost_to_tail :
  cover property (run_cycles >= SETTLE && filter_clean && !expected_clean);
  c_saturation :
  cover property (mimo_ctrl_sat);

endmodule

bind kd_mimo kd_mimo_checker u_kd_mimo_checker (.*);
