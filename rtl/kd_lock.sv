// Superframe lock as the output stream and the registers show it.
module kd_lock
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the state is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_seq_t ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    ctrl_lock_acquired,

    input  logic                        frame_lock_locked,
    input  logic                        frame_lock_quadrant_valid,
    input  logic [NPOL-1:0][NENTRY-1:0] cpr_lock_checked,
    input  logic [NPOL-1:0][NENTRY-1:0] cpr_lock_wrong,
    input  logic [NPOL-1:0]             cpr_lock_corrected,
    output logic                        lock_demap_locked,

    input  logic demap_lock_locked,  // locked bit of the beat leaving kd_demap
    output logic lock_ctrl_locked,
    output logic lock_ctrl_gained
);

  localparam int COUNT_W = $clog2(LOCK_PILOTS + NENTRY + 1);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t ones(input logic [NENTRY-1:0] flags);
    count_t total = '0;
    for (int entry = 0; entry < NENTRY; entry++) begin
      total = total + count_t'(flags[entry]);
    end
    return total;
  endfunction

  // QUADRANT ARRIVAL
  // The pilot flags of the first batch that carries the initial quadrant come
  // QUADRANT_PILOT_DEPTH clocks after the pulse.
  logic [QUADRANT_PILOT_DEPTH-1:1] quadrant_stage;
  logic                            pilots_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrant_stage <= '0;
    end else begin
      quadrant_stage <= {quadrant_stage[QUADRANT_PILOT_DEPTH-2:1], frame_lock_quadrant_valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots_open <= 1'b0;
    end else if (!frame_lock_locked) begin
      pilots_open <= 1'b0;
    end else if (quadrant_stage[QUADRANT_PILOT_DEPTH-1]) begin
      pilots_open <= 1'b1;
    end
  end

  // RUN START
  // Under the sequencer the run counts from STATUS.ACQUIRED. Manual operation has no such step,
  // and the run alone decides.
  logic run_open;

  assign run_open = ctrl_all_seq.state == SEQ_IDLE ||
      (ctrl_all_seq.state == SEQ_DD && ctrl_lock_acquired);

  // PILOT RUN
  // A correction or too many wrong pilots on either polarization starts the run again.
  count_t [NPOL-1:0] checked_count;
  count_t [NPOL-1:0] checked_sum;
  count_t [NPOL-1:0] wrong_count;
  count_t [NPOL-1:0] wrong_sum;
  logic              run_broken;
  logic              run_done;
  logic              pilots_agreed;

  always_comb begin
    run_broken = |cpr_lock_corrected;
    run_done   = 1'b1;
    for (int pol = 0; pol < NPOL; pol++) begin
      checked_sum[pol] = checked_count[pol] + ones(cpr_lock_checked[pol]);
      wrong_sum[pol]   = wrong_count[pol] + ones(cpr_lock_wrong[pol]);
      if (wrong_sum[pol] > count_t'(LOCK_WRONG_MAX)) begin
        run_broken = 1'b1;
      end
      if (checked_count[pol] < count_t'(LOCK_PILOTS)) begin
        run_done = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_count <= '0;
      wrong_count   <= '0;
    end else if (!pilots_open || !run_open || run_broken) begin
      checked_count <= '0;
      wrong_count   <= '0;
    end else if (!run_done) begin
      checked_count <= checked_sum;
      wrong_count   <= wrong_sum;
    end
  end

  assign pilots_agreed = pilots_open && run_open && run_done;

  // LOCK AT THE DEMAPPER
  // Once raised, the lock is held until kd_frame loses it, and the next lock waits for a run of
  // its own.
  logic lock_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_held <= 1'b0;
    end else begin
      lock_held <= lock_demap_locked;
    end
  end

  assign lock_demap_locked = frame_lock_locked && (lock_held || pilots_agreed);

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
