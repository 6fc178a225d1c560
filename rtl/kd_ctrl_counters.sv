// Event and saturation counters of the monitor space.
module kd_ctrl_counters
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic counter_clear,

    input logic [ 7:0] cpr_ctrl_slips,
    input logic        adapt_ctrl_reinit,
    input logic        seq_reacquire,
    input logic [15:0] ingest_ctrl_clips,
    input logic        frame_ctrl_lock_lost,
    input logic        ingest_ctrl_sat,
    input logic        cdcomp_ctrl_sat,
    input logic        timing_ctrl_sat,
    input logic        mimo_ctrl_sat,
    input logic        adapt_ctrl_sat,
    input logic        foe_ctrl_sat,
    input logic        cpr_ctrl_sat,

    output logic [NUM_COUNTERS-1:0][CNT_W-1:0] counters
);

  localparam int INC_W = 16;

  logic [NUM_COUNTERS-1:0][INC_W-1:0] increments;

  // INCREMENTS
  // Single-bit events are widened, and synthesis drops the constant upper bits.
  always_comb begin
    increments                  = '0;
    increments[CNT_SLIPS]       = INC_W'(cpr_ctrl_slips);
    increments[CNT_REINITS]     = INC_W'(adapt_ctrl_reinit);
    increments[CNT_REACQS]      = INC_W'(seq_reacquire);
    increments[CNT_CLIPS]       = ingest_ctrl_clips;
    increments[CNT_LOCK_LOSSES] = INC_W'(frame_ctrl_lock_lost);
    increments[CNT_SAT_INGEST]  = INC_W'(ingest_ctrl_sat);
    increments[CNT_SAT_CDCOMP]  = INC_W'(cdcomp_ctrl_sat);
    increments[CNT_SAT_TIMING]  = INC_W'(timing_ctrl_sat);
    increments[CNT_SAT_MIMO]    = INC_W'(mimo_ctrl_sat);
    increments[CNT_SAT_ADAPT]   = INC_W'(adapt_ctrl_sat);
    increments[CNT_SAT_FOE]     = INC_W'(foe_ctrl_sat);
    increments[CNT_SAT_CPR]     = INC_W'(cpr_ctrl_sat);
  end

  // COUNTERS
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    kd_ctrl_counter #(
        .INC_W(INC_W)
    ) u_counter (
        .clk          (clk),
        .rst_n        (rst_n),
        .counter_clear(counter_clear),
        .counter_inc  (increments[index]),
        .counter_value(counters[index])
    );
  end

endmodule
