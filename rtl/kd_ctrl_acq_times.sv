// Clocks spent in each sequencer state and in the whole acquisition.
module kd_ctrl_acq_times
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input kd_seq_state_e seq_state,
    input logic          seq_times_clear,
    input logic          seq_total_clear,
    input logic          seq_acquiring,

    output logic [NUM_ACQ_STATES-1:0][ACQ_TIME_W-1:0] acq_state_times,  // CD_SCAN first
    output logic [         CNT_W-1:0]                 acq_total
);

  logic [NUM_ACQ_STATES-1:0][ACQ_TIME_W-1:0] acq_state_times_next;

  // STATE TIMES
  // No saturation is needed, because the bounds keep every state below 2**ACQ_TIME_W clocks.
  for (genvar index = 0; index < NUM_ACQ_STATES; index++) begin : g_state
    logic counting;

    assign counting = seq_acquiring && seq_state == kd_seq_state_e'(3'(SEQ_CD_SCAN) + 3'(index));

    always_comb begin
      if (seq_times_clear) begin
        acq_state_times_next[index] = '0;
      end else if (counting) begin
        acq_state_times_next[index] = acq_state_times[index] + 1'b1;
      end else begin
        acq_state_times_next[index] = acq_state_times[index];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acq_state_times[index] <= '0;
      end else if (seq_times_clear || counting) begin
        acq_state_times[index] <= acq_state_times_next[index];
      end
    end
  end

  // TOTAL
  kd_ctrl_counter u_total (
      .clk          (clk),
      .rst_n        (rst_n),
      .counter_clear(seq_total_clear),
      .counter_inc  (seq_acquiring),
      .counter_value(acq_total)
  );

endmodule
