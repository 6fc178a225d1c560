// Bound checks of kd_timing: sideband depth, clean rule and the control word.
module kd_timing_checker
  import kd_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker takes every port of the unit
    input logic                               clk,
    input logic                               rst_n,
    input kd_smp_t     [    NPOL-1:0][ S-1:0] cdcomp_timing_data,
    input kd_sb_t                             cdcomp_timing_sb,
    input kd_bin_t     [    NPOL-1:0][ N-1:0] cdcomp_timing_bins,
    input kd_sb_t                             cdcomp_timing_bins_sb,
    input kd_cfg_t                            ctrl_all_cfg,
    input kd_seq_t                            ctrl_all_seq,
    input logic signed [   COG_W-1:0]         adapt_timing_cog,
    input kd_smp_t     [    NPOL-1:0][T2-1:0] timing_mimo_data,
    input kd_sb_t                             timing_mimo_sb,
    input logic        [METRIC_W-1:0]         timing_cdcomp_metric,
    input logic                               timing_cdcomp_metric_valid,
    input logic signed [CLKCTL_W-1:0]         timing_synth_clkctl,
    input logic                               timing_ctrl_locked,
    input logic                               timing_ctrl_sat,
    // Internal new-set delay line and run condition, connected by name through the bind
    input logic        [20+256/P-1:0]         timing_new_set_q,
    input logic                               timing_loop_run
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int METRIC_DEPTH = 22;  // bins to metric
  localparam int WINDOW = 256 / P;  // blocks behind one metric word
  localparam int BINS_HISTORY = METRIC_DEPTH + WINDOW - 1;
  localparam int NEW_SET_DELAY = 20 + WINDOW;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // INPUT HISTORY
  // Entry k holds the input of k + 1 clocks ago, and a cleared entry is never checked.
  kd_sb_t [  TIMING_DEPTH:0] check_sb;
  logic   [  TIMING_DEPTH:0] check_sb_ready;
  logic   [BINS_HISTORY-1:0] check_bins_clean;
  logic   [BINS_HISTORY-1:0] check_bins_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_sb         <= '0;
      check_sb_ready   <= '0;
      check_bins_clean <= '0;
      check_bins_ready <= '0;
    end else begin
      check_sb <= {check_sb[TIMING_DEPTH-1:0], cdcomp_timing_sb};
      check_sb_ready <= {check_sb_ready[TIMING_DEPTH-1:0], 1'b1};
      check_bins_clean <= {
        check_bins_clean[BINS_HISTORY-2:0],
        cdcomp_timing_bins_sb.valid & cdcomp_timing_bins_sb.clean
      };
      check_bins_ready <= {check_bins_ready[BINS_HISTORY-2:0], 1'b1};
    end
  end

  // SIDEBAND DEPTH
  /* verilator lint_off UNUSEDSIGNAL */  // clean is checked on its own below
  kd_sb_t check_expect_sb;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    check_expect_sb       = check_sb[TIMING_DEPTH-1];
    check_expect_sb.clean = 1'b0;
  end

  a_sideband_depth :
  assert property (check_sb_ready[TIMING_DEPTH-1] |->
      {timing_mimo_sb.valid, timing_mimo_sb.tag, timing_mimo_sb.commit, timing_mimo_sb.pos_valid,
       timing_mimo_sb.pos} == {check_expect_sb.valid, check_expect_sb.tag, check_expect_sb.commit,
                               check_expect_sb.pos_valid, check_expect_sb.pos});

  // CLEAN RULE
  // An output word depends on its own input word and the one before.
  a_clean_rule :
  assert property (check_sb_ready[TIMING_DEPTH] |->
      timing_mimo_sb.clean == (check_sb[TIMING_DEPTH-1].clean && check_sb[TIMING_DEPTH].clean));

  a_clean_valid :
  assert property (timing_mimo_sb.clean |-> timing_mimo_sb.valid);

  // A metric word needs every block of its window clean.
  a_metric_clean :
  assert property (check_bins_ready[BINS_HISTORY-1] |->
      timing_cdcomp_metric_valid == &check_bins_clean[BINS_HISTORY-1:METRIC_DEPTH-1]);

  // CONTROL WORD
  a_clkctl_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> timing_synth_clkctl == '0);

  a_clkctl_known :
  assert property (!$isunknown(timing_synth_clkctl));
  a_outputs_known :
  assert property (!$isunknown(
      {timing_mimo_sb, timing_cdcomp_metric_valid, timing_ctrl_locked, timing_ctrl_sat}
  ));

  // RESTART
  // The loop forms its restart inside, so the checker takes the rule of the unit note.
  logic timing_loop_restart;

  assign timing_loop_restart = ctrl_all_seq.reacquire
      | (timing_new_set_q[NEW_SET_DELAY-1] & ~timing_ctrl_locked);

  // The word holds while the sequencer freezes the loops, unless a restart overrides the freeze.
  a_clkctl_freeze :
  assert property ($past(
      ctrl_all_seq.freeze, 3
  ) && $past(
      ctrl_all_seq.freeze, 2
  ) && $past(
      ctrl_all_seq.freeze
  ) && ctrl_all_seq.freeze && !$past(
      timing_loop_restart, 3
  ) && !$past(
      timing_loop_restart, 2
  ) && !$past(
      timing_loop_restart
  ) |-> $stable(
      timing_synth_clkctl
  ));

  // A restart returns the loop to its reset state.
  a_restart_word :
  assert property (timing_loop_restart |-> ##2 timing_synth_clkctl == '0);

  a_restart_unlocks :
  assert property (timing_loop_restart |=> !timing_ctrl_locked);

  // STOP
  // A stopped loop (TIMING_ENABLE low or timing_track low) holds its word and drops its lock.
  logic timing_loop_stop;

  assign timing_loop_stop = ~timing_loop_restart & ~ctrl_all_seq.freeze & ~timing_loop_run;

  a_stop_holds_word :
  assert property ($past(timing_loop_stop) && timing_loop_stop |=> $stable(timing_synth_clkctl));

  a_stop_unlocks :
  assert property (timing_loop_stop |=> !timing_ctrl_locked);

endmodule

bind kd_timing kd_timing_checker u_kd_timing_checker (.*);
