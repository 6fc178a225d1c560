module kd_ctrl_seq_props
  import kd_pkg::*;
#(
    parameter int ACQ_BOUND = 3200  // the bounds of two passes from CMA on, the first from CD_SCAN
) (
    input logic    clk,
    input logic    rst_n,
    input logic    ingest_ctrl_los,
    input logic    regs_reacquire,
    input logic    converge_seq_done,
    input kd_seq_t ctrl_all_seq,
    input logic    seq_acquired,
    input logic    retry,
    input logic    reconverge
);

  localparam int COUNT_W = $clog2(ACQ_BOUND + 2);

  // ENVIRONMENT
  // A command comes from an APB access phase, so two never arrive in adjacent clocks.
  logic first_q;
  logic command_q;

  initial first_q = 1'b1;

  always @(posedge clk) begin
    first_q   <= 1'b0;
    command_q <= regs_reacquire;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    if (command_q) begin
      assume (!regs_reacquire);
    end
  end

  // HELPER REGISTERS
  logic                        checking_q;
  logic                        active_q;  // an attempt has started and not yet ended
  logic          [COUNT_W-1:0] count_q;  // clocks since the first clock of the attempt
  logic                        reacquire_q;
  logic                        acquired_q;
  logic                        los_q;
  logic                        converged_q;
  kd_seq_state_e               state_q;
  logic                        attempt;
  logic                        progress;

  // A reinit after completion takes the sequencer back to CMA and starts an attempt
  assign attempt = (ctrl_all_seq.reacquire || command_q || state_q == SEQ_IDLE
                    || (acquired_q && ctrl_all_seq.state == SEQ_CMA))
                && ctrl_all_seq.state != SEQ_IDLE && ctrl_all_seq.state != SEQ_LOS_WAIT;
  assign progress = ctrl_all_seq.reacquire || seq_acquired
                 || ctrl_all_seq.state == SEQ_IDLE || ctrl_all_seq.state == SEQ_LOS_WAIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q  <= 1'b0;
      active_q    <= 1'b0;
      count_q     <= '0;
      reacquire_q <= 1'b0;
      acquired_q  <= 1'b0;
      los_q       <= 1'b0;
      converged_q <= 1'b0;
      state_q     <= SEQ_IDLE;
    end else begin
      checking_q  <= 1'b1;
      reacquire_q <= ctrl_all_seq.reacquire;
      acquired_q  <= seq_acquired;
      los_q       <= ingest_ctrl_los;
      converged_q <= converge_seq_done;
      state_q     <= ctrl_all_seq.state;
      if (attempt) begin
        active_q <= 1'b1;
        count_q  <= COUNT_W'(1);
      end else if (progress) begin
        active_q <= 1'b0;
      end else if (active_q && count_q != '1) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // PROGRESS
  // An attempt ends in completion, a reacquisition, LOS or manual mode within the sum of the
  // bounds, counting its first clock as 0.
  always_comb begin
    if (rst_n && checking_q) begin
      seq_progress_in_bound :
      assert (!(active_q && !attempt && !progress && count_q >= COUNT_W'(ACQ_BOUND)));
      seq_reacquire_one_clock : assert (!(ctrl_all_seq.reacquire && reacquire_q));
      seq_scan_start_placed :
      assert (!ctrl_all_seq.scan_start || ctrl_all_seq.state == SEQ_CD_SCAN
              || ctrl_all_seq.state == SEQ_IDLE);
      seq_freeze_follows_los : assert (ctrl_all_seq.freeze == los_q);
      seq_acquired_in_dd : assert (!seq_acquired || ctrl_all_seq.state == SEQ_DD);
      seq_search_after_pass :
      assert (!(ctrl_all_seq.state == SEQ_CMA && ctrl_all_seq.frame_search && !converged_q));
      seq_launch_pulse :
      assert (!(state_q == SEQ_IDLE && ctrl_all_seq.state != SEQ_IDLE)
              || ctrl_all_seq.reacquire || reacquire_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n && checking_q) begin
      seq_longest_attempt :
      cover (active_q && !attempt && count_q == COUNT_W'(ACQ_BOUND) && seq_acquired);
      seq_forced_retry : cover (ctrl_all_seq.scan_forced && ctrl_all_seq.state == SEQ_CD_SCAN);
      seq_foe_retry : cover (retry);
      seq_reconverge : cover (reconverge);
      seq_reconverge_after_lock : cover (reconverge && seq_acquired);
    end
  end

endmodule

bind kd_ctrl_seq kd_ctrl_seq_props #(
    .ACQ_BOUND(CD_SCAN_BOUND + TIMING_BOUND + CMA_BOUND + FOE_BOUND + FOE_RETRY + FRAME_BOUND
               + DD_BOUND + REINIT_BOUND + FOE_BOUND + FOE_RETRY + FRAME_BOUND + DD_BOUND)
) u_kd_ctrl_seq_props (.*);
