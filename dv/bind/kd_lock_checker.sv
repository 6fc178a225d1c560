// Bound assertions that tie the lock seen outside to the pilots after the initial quadrant.
module kd_lock_checker
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_sync_n,
    // Only the state is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_seq_t                     ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        frame_lock_locked,
    input logic                        frame_cpr_quadrant_valid,
    input logic [NPOL-1:0][NENTRY-1:0] cpr_lock_checked,
    input logic [NPOL-1:0][NENTRY-1:0] cpr_lock_wrong,
    input logic [NPOL-1:0]             cpr_lock_corrected,
    input logic                        lock_demap_locked,
    input logic                        lock_ctrl_locked,
    input logic                        lock_ctrl_gained,
    input logic [         2*P+1:0]     m_axis_tuser
);

  localparam int LOCK_BIT = 2 * P;
  localparam int TO_PORT = DEMAP_DEPTH + OUTPUT_DEPTH;

  // Clocks from a quadrant pulse to the first kd_cpr output word with the initial quadrant on
  // every block. A word of one block takes its phase from the next batch, so it is a clock
  // earlier at P = 16.
  localparam int QUADRANT_DEPTH = (NBLOCK > 1) ? 10 : 9;

  // The counters reset with the block, and the reset also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_sync_n);

  // CLOCKS SINCE RESET
  logic [3:0] settled;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      settled <= '0;
    end else if (settled != 4'(TO_PORT)) begin
      settled <= settled + 4'd1;
    end
  end

  // QUADRANT OF THE CURRENT LOCK
  // Age of the quadrant pulse of the lock in progress, in clocks, held at its largest value.
  localparam int AGE_MAX = 15;

  logic       quadrant_seen;
  logic [3:0] quadrant_age;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      quadrant_seen <= 1'b0;
      quadrant_age  <= '0;
    end else if (!frame_lock_locked) begin
      quadrant_seen <= 1'b0;
      quadrant_age  <= '0;
    end else if (frame_cpr_quadrant_valid) begin
      quadrant_seen <= 1'b1;
      quadrant_age  <= 4'd1;
    end else if (quadrant_seen && quadrant_age != 4'(AGE_MAX)) begin
      quadrant_age <= quadrant_age + 4'd1;
    end
  end

  // PILOT RUN MODEL
  // Pilots count from the flags that come QUADRANT_PILOT_DEPTH clocks after the pulse. Per
  // polarization the run needs LOCK_PILOTS measured pilots, none corrected and at most
  // LOCK_WRONG_MAX off their reference.
  int  run_checked[NPOL];
  int  run_wrong  [NPOL];
  logic run_counting;
  logic run_done;
  logic expected_locked;
  logic lock_was_high;

  // Under the sequencer the run also waits for STATUS.ACQUIRED in the DD state.
  logic adapt_in_dd;

  assign adapt_in_dd = ctrl_all_seq.state == SEQ_IDLE ||
      (ctrl_all_seq.state == SEQ_DD && u_ctrl.seq_acquired);
  assign run_counting = frame_lock_locked && quadrant_seen &&
      quadrant_age >= 4'(QUADRANT_PILOT_DEPTH) && adapt_in_dd;

  always_comb begin
    run_done = run_counting;
    for (int pol = 0; pol < NPOL; pol++) begin
      if (run_checked[pol] < LOCK_PILOTS) run_done = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        run_checked[pol] <= 0;
        run_wrong[pol]   <= 0;
      end
    end else begin
      automatic logic broken = |cpr_lock_corrected;
      for (int pol = 0; pol < NPOL; pol++) begin
        if (run_wrong[pol] + $countones(cpr_lock_wrong[pol]) > LOCK_WRONG_MAX) broken = 1'b1;
      end
      for (int pol = 0; pol < NPOL; pol++) begin
        if (!run_counting || broken) begin
          run_checked[pol] <= 0;
          run_wrong[pol]   <= 0;
        end else if (!run_done) begin
          run_checked[pol] <= run_checked[pol] + $countones(cpr_lock_checked[pol]);
          run_wrong[pol]   <= run_wrong[pol] + $countones(cpr_lock_wrong[pol]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      lock_was_high <= 1'b0;
    end else begin
      lock_was_high <= expected_locked;
    end
  end

  assign expected_locked = frame_lock_locked && (lock_was_high || run_done);

  // Quadrant pulses of the last clocks, bit i for i + 1 clocks before
  localparam int QUADRANT_HISTORY = QUADRANT_DEPTH + TO_PORT;

  logic [QUADRANT_HISTORY-1:0] quadrant_history;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      quadrant_history <= '0;
    end else begin
      quadrant_history <= {quadrant_history[QUADRANT_HISTORY-2:0], frame_cpr_quadrant_valid};
    end
  end

  // PILOT FLAGS
  a_same_lanes :
  assert property (cpr_lock_checked[0] == cpr_lock_checked[NPOL-1])
  else $error("pilots measured on one polarization and not on the other");

  a_wrong_is_checked :
  assert property ((cpr_lock_wrong[0] & ~cpr_lock_checked[0]) == '0 &&
                   (cpr_lock_wrong[NPOL-1] & ~cpr_lock_checked[NPOL-1]) == '0)
  else $error("pilot flagged wrong without being measured");

  // A correction needs two pilots that both disagree with the reference.
  a_corrected_on_wrong :
  assert property (cpr_lock_corrected[0] |-> |cpr_lock_wrong[0])
  else $error("correction of X without a wrong pilot");

  // LOCK AT THE DEMAPPER
  a_demap_lock :
  assert property (lock_demap_locked == expected_locked)
  else
    $error("lock at the demapper input is %0b, pilot run %0d and %0d", lock_demap_locked,
           run_checked[0], run_checked[NPOL-1]);

  // A pulse ahead of the lock would leave the pilot run closed until the next lock.
  a_quadrant_in_lock :
  assert property (frame_cpr_quadrant_valid |-> $past(frame_lock_locked))
  else $error("quadrant pulse outside kd_frame's lock");

  a_one_quadrant_per_lock :
  assert property (frame_cpr_quadrant_valid |-> !quadrant_seen)
  else $error("second quadrant pulse within one lock");

  // The run is long enough that the first locked word always carries the quadrant.
  a_rise_after_quadrant :
  assert property ($rose(lock_demap_locked) |-> quadrant_seen &&
                   quadrant_age >= 4'(QUADRANT_DEPTH))
  else $error("lock at the demapper rose %0d clocks after the quadrant pulse", quadrant_age);

  // LOCK AT THE PORT
  a_port_lock :
  assert property (settled == 4'(TO_PORT) |-> m_axis_tuser[LOCK_BIT] == $past(
      lock_demap_locked, TO_PORT
  ))
  else $error("locked bit on the port differs from the demapper input %0d clocks earlier", TO_PORT);

  a_rise_not_on_recent_quadrant :
  assert property ($rose(m_axis_tuser[LOCK_BIT]) |-> quadrant_history == '0)
  else $error("locked rose on a word that left kd_cpr before the initial quadrant");

  a_status_is_port :
  assert property (lock_ctrl_locked == m_axis_tuser[LOCK_BIT])
  else $error("STATUS.LOCKED differs from the locked bit on the port");

  a_gained_rises :
  assert property (lock_ctrl_gained |=> $rose(lock_ctrl_locked))
  else $error("LOCK_GAINED event without STATUS.LOCKED rising in the next clock");

  a_rise_has_gained :
  assert property (settled != '0 && $rose(lock_ctrl_locked) |-> $past(lock_ctrl_gained))
  else $error("STATUS.LOCKED rose without a LOCK_GAINED event");

  // COVER
  c_port_rise :
  cover property ($rose(m_axis_tuser[LOCK_BIT]));
  c_port_fall :
  cover property ($fell(m_axis_tuser[LOCK_BIT]));
  c_wrong_pilot_in_run :
  cover property (run_counting && !run_done && |cpr_lock_wrong);
  c_run_waits_for_acquired :
  cover property (frame_lock_locked && quadrant_seen && quadrant_age >= 4'(QUADRANT_PILOT_DEPTH)
                  && ctrl_all_seq.state == SEQ_DD && !u_ctrl.seq_acquired);

endmodule

bind kd_top kd_lock_checker u_kd_lock_checker (.*);
