// Bound assertions that tie the lock seen outside to the initial quadrant on the output words.
module kd_lock_checker
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input logic           clk,
    input logic           rst_sync_n,
    input logic           frame_lock_locked,
    input logic           frame_cpr_quadrant_valid,
    input logic           lock_demap_locked,
    input logic           lock_ctrl_locked,
    input logic           lock_ctrl_gained,
    input logic [2*P+1:0] m_axis_tuser
);

  localparam int LOCK_BIT = 2 * P;
  localparam int TO_PORT = DEMAP_DEPTH + OUTPUT_DEPTH;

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
  // Age of the quadrant pulse of the lock in progress, in clocks. A word at the kd_demap input
  // carries the quadrant once the age reaches QUADRANT_DEPTH.
  logic       quadrant_seen;
  logic [3:0] quadrant_age;
  logic       expected_locked;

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
    end else if (quadrant_seen && quadrant_age != 4'(QUADRANT_DEPTH)) begin
      quadrant_age <= quadrant_age + 4'd1;
    end
  end

  assign expected_locked = frame_lock_locked && quadrant_seen && quadrant_age == 4'(QUADRANT_DEPTH);

  // Quadrant pulses of the last clocks, bit i for i + 1 clocks before
  logic [QUADRANT_DEPTH+TO_PORT-1:0] quadrant_history;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      quadrant_history <= '0;
    end else begin
      quadrant_history <= {quadrant_history[QUADRANT_DEPTH+TO_PORT-2:0], frame_cpr_quadrant_valid};
    end
  end

  // LOCK AT THE DEMAPPER
  a_demap_lock :
  assert property (lock_demap_locked == expected_locked)
  else
    $error("lock at the demapper input is %0b, quadrant age %0d", lock_demap_locked, quadrant_age);

  // A pulse ahead of the lock would age out before the lock and leave LOCKED low.
  a_quadrant_in_lock :
  assert property (frame_cpr_quadrant_valid |-> $past(frame_lock_locked))
  else $error("quadrant pulse outside kd_frame's lock");

  a_one_quadrant_per_lock :
  assert property (frame_cpr_quadrant_valid |-> !quadrant_seen)
  else $error("second quadrant pulse within one lock");

  // LOCK AT THE PORT
  a_port_lock :
  assert property (settled == 4'(TO_PORT) |-> m_axis_tuser[LOCK_BIT] == $past(
      lock_demap_locked, TO_PORT
  ))
  else $error("locked bit on the port differs from the demapper input %0d clocks earlier", TO_PORT);

  a_rise_on_quadrant :
  assert property ($rose(m_axis_tuser[LOCK_BIT]) |-> quadrant_history[QUADRANT_DEPTH+TO_PORT-1])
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

endmodule

bind kd_top kd_lock_checker u_kd_lock_checker (.*);
