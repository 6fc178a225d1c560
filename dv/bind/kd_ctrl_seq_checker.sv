// Cover points of the acquisition sequencer.
module kd_ctrl_seq_checker
  import kd_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          cfg_seq_enable,
    input logic          regs_reacquire,
    input logic          ingest_ctrl_los,
    input kd_seq_state_e state,
    input kd_seq_state_e state_next,
    input logic          exit,
    input logic          loss,
    input logic          timeout,
    input logic          retry,
    input logic          reinit,
    input logic          reinit_used_q,
    input logic          reconverge,
    input logic          reacquire_next,
    input logic          converge_seq_done,
    // Only the state and the CMA fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_seq_t       seq_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic running;
  logic cause_command;
  logic cause_loss;
  logic cause_timeout;
  logic cause_los;
  logic cause_reinit;
  logic reinit_moves;  // a reinit that changes state or restarts the time

  // RESTART CAUSES
  // Taken in the priority order of the next-state logic, so each restart has exactly one cause.
  assign running = cfg_seq_enable && !ingest_ctrl_los
      && state != SEQ_IDLE && state != SEQ_LOS_WAIT;
  assign cause_command = running && regs_reacquire;
  assign cause_loss = running && !regs_reacquire && loss;
  assign reinit_moves = reinit && (!reinit_used_q || state != SEQ_CMA);
  assign cause_reinit = running && !regs_reacquire && !loss && reinit && reinit_used_q
      && state != SEQ_CMA;
  assign cause_timeout = running && !regs_reacquire && !loss && !reinit_moves
      && !(exit && !reinit) && timeout;
  assign cause_los = cfg_seq_enable && !ingest_ctrl_los && state == SEQ_LOS_WAIT && reacquire_next;

  // STATES ENTERED
  c_seq_enter_idle :
  cover property (state_next == SEQ_IDLE && state != SEQ_IDLE);
  c_seq_enter_cd_scan :
  cover property (state_next == SEQ_CD_SCAN && state != SEQ_CD_SCAN);
  c_seq_enter_timing :
  cover property (state_next == SEQ_TIMING && state != SEQ_TIMING);
  c_seq_enter_cma :
  cover property (state_next == SEQ_CMA && state != SEQ_CMA);
  c_seq_enter_foe :
  cover property (state_next == SEQ_FOE && state != SEQ_FOE);
  c_seq_enter_frame :
  cover property (state_next == SEQ_FRAME && state != SEQ_FRAME);
  c_seq_enter_dd :
  cover property (state_next == SEQ_DD && state != SEQ_DD);
  c_seq_enter_los_wait :
  cover property (state_next == SEQ_LOS_WAIT && state != SEQ_LOS_WAIT);

  // RESTARTS
  c_seq_restart_timeout :
  cover property (cause_timeout);
  c_seq_restart_lock_loss :
  cover property (cause_loss);
  c_seq_restart_los :
  cover property (cause_los);
  c_seq_restart_command :
  cover property (cause_command);
  c_seq_restart_reinit :
  cover property (cause_reinit);

  // FOE WAITS AGAIN AFTER A MISSED CONFIRMATION
  c_seq_foe_retry :
  cover property (retry);

  // CMA AGAIN AFTER A REINIT
  c_seq_reconverge_cma :
  cover property (reconverge && state == SEQ_CMA);
  c_seq_reconverge_foe :
  cover property (reconverge && state == SEQ_FOE);
  c_seq_reconverge_frame :
  cover property (reconverge && state == SEQ_FRAME);
  c_seq_reconverge_dd :
  cover property (reconverge && state == SEQ_DD);
  c_seq_reinit_retest :
  cover property (running && !regs_reacquire && !loss && reinit && reinit_used_q
                  && state == SEQ_CMA);

  // The new row gets CMA alone, and detection stays closed until the convergence test passes
  a_seq_search_after_pass :
  assert property (seq_q.state == SEQ_CMA && seq_q.frame_search |-> $past(converge_seq_done));
  a_seq_reconverge_closed :
  assert property (reconverge |=> seq_q.state == SEQ_CMA && !seq_q.frame_search);
  a_seq_rerun_no_start :
  assert property (seq_q.state == SEQ_CMA && reinit_used_q
                   |-> !seq_q.start_pick && !seq_q.start_load && seq_q.adapt_run);

endmodule

bind kd_ctrl_seq kd_ctrl_seq_checker u_kd_ctrl_seq_checker (.*);
