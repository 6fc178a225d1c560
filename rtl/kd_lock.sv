// Superframe lock as the output stream and the registers show it.
module kd_lock
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic frame_lock_locked,
    input  logic frame_lock_quadrant_valid,
    output logic lock_demap_locked,

    input  logic demap_lock_locked,  // locked bit of the beat leaving kd_demap
    output logic lock_ctrl_locked,
    output logic lock_ctrl_gained
);

  // QUADRANT ARRIVAL
  // The pulse is carried for as many clocks as kd_cpr needs to put the quadrant on every block
  // of a word at its output, so arrival marks that first word at the kd_demap input.
  logic [QUADRANT_DEPTH:1] quadrant_stage;
  logic                    quadrant_arrival;
  logic                    quadrant_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrant_stage <= '0;
    end else begin
      quadrant_stage <= {quadrant_stage[QUADRANT_DEPTH-1:1], frame_lock_quadrant_valid};
    end
  end

  assign quadrant_arrival = quadrant_stage[QUADRANT_DEPTH];

  // LOCK AT THE DEMAPPER
  // A loss of lock clears the held quadrant, so the next lock waits for its own quadrant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrant_held <= 1'b0;
    end else begin
      quadrant_held <= lock_demap_locked;
    end
  end

  assign lock_demap_locked = frame_lock_locked && (quadrant_held || quadrant_arrival);

  // LOCK AT THE PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_ctrl_locked <= 1'b0;
    end else begin
      lock_ctrl_locked <= demap_lock_locked;
    end
  end

  assign lock_ctrl_gained = demap_lock_locked && !lock_ctrl_locked;

endmodule
