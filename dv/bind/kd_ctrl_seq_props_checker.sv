module kd_ctrl_seq_props_checker
  import kd_pkg::*;
#(
    parameter int ACQ_BOUND = 3200
) (
    input logic    clk,
    input logic    rst_n,
    input logic    ingest_ctrl_los,
    input logic    regs_reacquire,
    input kd_seq_t ctrl_all_seq,
    input logic    seq_acquired
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic          command_q;
  logic          acquired_q;
  kd_seq_state_e state_q;
  logic          attempt;
  logic          progress;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q  <= 1'b0;
      acquired_q <= 1'b0;
      state_q    <= SEQ_IDLE;
    end else begin
      command_q  <= regs_reacquire;
      acquired_q <= seq_acquired;
      state_q    <= ctrl_all_seq.state;
    end
  end

  // A reinit after completion takes the sequencer back to CMA and starts an attempt
  assign attempt = (ctrl_all_seq.reacquire || command_q || state_q == SEQ_IDLE
                    || (acquired_q && ctrl_all_seq.state == SEQ_CMA))
                && ctrl_all_seq.state != SEQ_IDLE && ctrl_all_seq.state != SEQ_LOS_WAIT;
  assign progress = ctrl_all_seq.reacquire || seq_acquired
                 || ctrl_all_seq.state == SEQ_IDLE || ctrl_all_seq.state == SEQ_LOS_WAIT;

  // PROGRESS
  seq_progress_in_bound :
  assert property (attempt |-> ##[1:ACQ_BOUND] progress);

  // OUTPUT RULES
  seq_scan_start_placed :
  assert property (ctrl_all_seq.scan_start |->
                   ctrl_all_seq.state == SEQ_CD_SCAN || ctrl_all_seq.state == SEQ_IDLE);

  seq_freeze_follows_los :
  assert property (ctrl_all_seq.freeze == $past(ingest_ctrl_los));

  seq_acquired_in_dd :
  assert property (seq_acquired |-> ctrl_all_seq.state == SEQ_DD);

  // A launch pulses unless a command pulse of the clock before already stands for it
  seq_launch_pulse :
  assert property (state_q == SEQ_IDLE && ctrl_all_seq.state != SEQ_IDLE
                   |-> ctrl_all_seq.reacquire || $past(ctrl_all_seq.reacquire));

endmodule

bind kd_ctrl_seq kd_ctrl_seq_props_checker #(
    .ACQ_BOUND(CD_SCAN_BOUND + TIMING_BOUND + CMA_BOUND + FOE_BOUND + FOE_RETRY + FRAME_BOUND
               + DD_BOUND + REINIT_BOUND + FOE_BOUND + FOE_RETRY + FRAME_BOUND + DD_BOUND)
) u_kd_ctrl_seq_props_checker (.*);
