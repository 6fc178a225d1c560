// Acquisition sequencer outputs.
module kd_ctrl_seq
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_reacquire,
    input logic regs_counter_clear,
    input logic ingest_ctrl_los,

    output kd_seq_t ctrl_all_seq,
    output logic    seq_reacquire  // reacquisition started, for the counter and irq
);

  localparam kd_seq_t SEQ_RESET = '{
      state: SEQ_IDLE,
      freeze: 1'b0,
      reacquire: 1'b0,
      scan_start: 1'b0,
      scan_forced: 1'b0,
      timing_track: 1'b1,
      adapt_run: 1'b1,
      adapt_mode: ADAPT_CMA,
      foe_track: 1'b1,
      frame_search: 1'b1,
      counter_clear: 1'b0
  };

  kd_seq_t seq_next;
  kd_seq_t seq_q;

  // MANUAL CONTROL
  always_comb begin
    seq_next               = SEQ_RESET;
    seq_next.freeze        = ingest_ctrl_los;
    seq_next.reacquire     = regs_reacquire;
    seq_next.counter_clear = regs_counter_clear;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= SEQ_RESET;
    end else begin
      seq_q <= seq_next;
    end
  end

  assign ctrl_all_seq  = seq_q;
  assign seq_reacquire = seq_q.reacquire;

endmodule
