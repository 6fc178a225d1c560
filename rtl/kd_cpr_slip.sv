// Pilot quarter-turn check and cycle-slip correction of one polarization's block phases.
module kd_cpr_slip
  import kd_pkg::*;
  import kd_cpr_pkg::*;
#(
    parameter int POL = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kd_cpr_entry_t [NENTRY-1:0] slip_entry_s15,
    input  kd_sym_t       [NENTRY-1:0] slip_symbol_s15,
    input  kd_cpr_raw_t   [NBLOCK-1:0] slip_raw_s15,
    input  logic          [       1:0] slip_ref_map,              // {swap, conj}
    input  logic                       slip_measure_s18,
    input  kd_phase_t     [NBLOCK-1:0] slip_phase_s18,
    output kd_phase_t     [NBLOCK-1:0] slip_phase_corrected_s20,
    output logic                       slip_applied_s20,
    output logic          [NENTRY-1:0] slip_checked_s20,          // pilot measured
    output logic          [NENTRY-1:0] slip_wrong_s20             // measured off its reference
);

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  // An entry that is not present may carry a position one past the last block.
  function automatic int block_of(input logic [BLOCK_INDEX_W-1:0] position);
    return int'(position) % NBLOCK;
  endfunction

  // PILOTS
  logic      [NENTRY-1:0]                    present_s18;
  logic      [NENTRY-1:0][BLOCK_INDEX_W-1:0] position_s18;
  quadrant_t [NENTRY-1:0]                    offset_s18;

  for (genvar entry = 0; entry < NENTRY; entry++) begin : g_pilot
    kd_cpr_slip_pilot #(
        .POL(POL)
    ) u_pilot (
        .clk               (clk),
        .rst_n             (rst_n),
        .pilot_entry_s15   (slip_entry_s15[entry]),
        .pilot_symbol_s15  (slip_symbol_s15[entry]),
        .pilot_raw_s15     (slip_raw_s15),
        .pilot_ref_map     (slip_ref_map),
        .pilot_present_s18 (present_s18[entry]),
        .pilot_position_s18(position_s18[entry]),
        .pilot_offset_s18  (offset_s18[entry])
    );
  end

  // STAGE 19: PILOTS AND PHASES OF THE BATCH
  // The agreement chain takes more than half a clock, so it starts from registers of this
  // module and not at its ports.
  logic                                      measure_s19;
  logic      [NENTRY-1:0]                    present_s19;
  logic      [NENTRY-1:0][BLOCK_INDEX_W-1:0] position_s19;
  quadrant_t [NENTRY-1:0]                    offset_s19;
  kd_phase_t [NBLOCK-1:0]                    phase_s19;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_s19 <= 1'b0;
      present_s19 <= '0;
    end else begin
      measure_s19 <= slip_measure_s18;
      present_s19 <= present_s18;
    end
  end

  always_ff @(posedge clk) begin
    position_s19 <= position_s18;
    offset_s19   <= offset_s18;
    phase_s19    <= slip_phase_s18;
  end

  // AGREEMENT OF TWO PILOTS
  // Entries are in block order, so a correction reaches the later pilots of the same batch.
  quadrant_t pilot_state;  // corrections applied so far
  quadrant_t candidate;  // turn of the last pilot, 0 for none
  quadrant_t candidate_next;
  quadrant_t batch_turn;
  quadrant_t [NENTRY-1:0] turn_after;
  logic applied;
  logic [NENTRY-1:0] checked;
  logic [NENTRY-1:0] wrong;

  always_comb begin
    candidate_next = candidate;
    batch_turn = '0;
    applied = 1'b0;
    checked = '0;
    wrong = '0;
    for (int entry = 0; entry < NENTRY; entry++) begin
      if (measure_s19 && present_s19[entry]) begin
        automatic int block = block_of(position_s19[entry]);
        automatic quadrant_t turn;
        turn = offset_s19[entry] - phase_s19[block][PHASE_W-1-:QUADRANT_W] - pilot_state -
            batch_turn;
        checked[entry] = 1'b1;
        wrong[entry] = turn != '0;
        if (turn != '0 && turn == candidate_next) begin
          batch_turn = batch_turn + turn;
          applied = 1'b1;
          candidate_next = '0;
        end else begin
          candidate_next = turn;
        end
      end
      turn_after[entry] = batch_turn;
    end
    if (!measure_s19) begin
      candidate_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_state      <= '0;
      candidate        <= '0;
      slip_applied_s20 <= 1'b0;
      slip_checked_s20 <= '0;
      slip_wrong_s20   <= '0;
    end else begin
      pilot_state      <= pilot_state + batch_turn;
      candidate        <= candidate_next;
      slip_applied_s20 <= applied;
      slip_checked_s20 <= checked;
      slip_wrong_s20   <= wrong;
    end
  end

  // STAGE 20: CORRECTED PHASES
  // A correction starts with the first block after the pilot's block.
  always_ff @(posedge clk) begin
    for (int block = 0; block < NBLOCK; block++) begin
      automatic quadrant_t turn = pilot_state;
      for (int entry = 0; entry < NENTRY; entry++) begin
        if (present_s19[entry] && int'(position_s19[entry]) < block) begin
          turn = pilot_state + turn_after[entry];
        end
      end
      slip_phase_corrected_s20[block] <= phase_s19[block] + {turn, {(PHASE_W - QUADRANT_W) {1'b0}}};
    end
  end

endmodule
