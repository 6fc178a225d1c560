// Pilot quarter-turn check and cycle-slip correction of one polarization's block phases.
module kd_cpr_slip
  import kd_pkg::*;
  import kd_cpr_pkg::*;
  import kd_cpr_table_pkg::*;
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
    output kd_phase_t     [NBLOCK-1:0] slip_phase_corrected_s18,
    output logic                       slip_applied_s19
);

  localparam int COEF_W = 12;
  localparam int TURN_W = SYM_W + COEF_W + 1;

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] cosine;
    logic signed [COEF_W-1:0] sine;
  } coef_t;

  // Quadrant of a sign pair, counted counter-clockwise from the first quadrant.
  function automatic quadrant_t sign_quadrant(input logic negative_re, input logic negative_im);
    logic [1:0] signs;
    signs = {negative_re, negative_im};
    case (signs)
      2'b00:   return 2'd0;
      2'b10:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // An entry that is not present may carry a position one past the last block.
  function automatic int block_of(input logic [BLOCK_INDEX_W-1:0] position);
    return int'(position) % NBLOCK;
  endfunction

  // STAGE 16: COEFFICIENTS OF THE PILOT'S BLOCK
  kd_cpr_entry_t [NENTRY-1:0] entry_s16;
  kd_sym_t [NENTRY-1:0] symbol_s16;
  coef_t [NENTRY-1:0] coef_s16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_s16 <= '0;
    end else begin
      entry_s16 <= slip_entry_s15;
    end
  end

  always_ff @(posedge clk) begin
    symbol_s16 <= slip_symbol_s15;
    for (int entry = 0; entry < NENTRY; entry++) begin
      automatic int block = block_of(slip_entry_s15[entry].position);
      automatic logic [RAW_W-3:0] row = slip_raw_s15[block][RAW_W-1:2];
      coef_s16[entry].cosine <= OUT_COS[row];
      coef_s16[entry].sine   <= OUT_SIN[row];
    end
  end

  // STAGE 17: PILOT TURNED BY THE RAW ESTIMATE
  kd_cpr_entry_t [NENTRY-1:0] entry_s17;
  quadrant_t [NENTRY-1:0] turned_s17;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_s17 <= '0;
    end else begin
      entry_s17 <= entry_s16;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < NENTRY; entry++) begin
      automatic logic signed [TURN_W-1:0] re;
      automatic logic signed [TURN_W-1:0] im;
      re = TURN_W'(symbol_s16[entry].re) * TURN_W'(coef_s16[entry].cosine) +
          TURN_W'(symbol_s16[entry].im) * TURN_W'(coef_s16[entry].sine);
      im = TURN_W'(symbol_s16[entry].im) * TURN_W'(coef_s16[entry].cosine) -
          TURN_W'(symbol_s16[entry].re) * TURN_W'(coef_s16[entry].sine);
      turned_s17[entry] <= sign_quadrant(re[TURN_W-1], im[TURN_W-1]);
    end
  end

  // STAGE 18: AGAINST THE REFERENCE
  // Output X carries the Y sequence when swapped, and conjugation flips the second bit.
  logic [NENTRY-1:0] present_s18;
  logic [NENTRY-1:0][BLOCK_INDEX_W-1:0] position_s18;
  quadrant_t [NENTRY-1:0] offset_s18;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_s18 <= '0;
    end else begin
      for (int entry = 0; entry < NENTRY; entry++) begin
        present_s18[entry] <= entry_s17[entry].present;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < NENTRY; entry++) begin
      automatic logic swapped = slip_ref_map[1] ^ (POL != 0);
      automatic logic [1:0] bits = swapped ? entry_s17[entry].ref_y : entry_s17[entry].ref_x;
      position_s18[entry] <= entry_s17[entry].position;
      offset_s18[entry]   <= turned_s17[entry] - sign_quadrant(bits[0], bits[1] ^ slip_ref_map[0]);
    end
  end

  // AGREEMENT OF TWO PILOTS
  // Entries are in block order, so a correction reaches the later pilots of the same batch.
  quadrant_t pilot_state;  // corrections applied so far
  quadrant_t candidate;  // turn of the last pilot, 0 for none
  quadrant_t candidate_next;
  quadrant_t batch_turn;
  quadrant_t [NENTRY-1:0] turn_after;
  logic applied;

  always_comb begin
    candidate_next = candidate;
    batch_turn = '0;
    applied = 1'b0;
    for (int entry = 0; entry < NENTRY; entry++) begin
      if (slip_measure_s18 && present_s18[entry]) begin
        automatic int block = block_of(position_s18[entry]);
        automatic quadrant_t turn;
        turn = offset_s18[entry] - slip_phase_s18[block][PHASE_W-1-:QUADRANT_W] - pilot_state -
            batch_turn;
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
    if (!slip_measure_s18) begin
      candidate_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_state      <= '0;
      candidate        <= '0;
      slip_applied_s19 <= 1'b0;
    end else begin
      pilot_state      <= pilot_state + batch_turn;
      candidate        <= candidate_next;
      slip_applied_s19 <= applied;
    end
  end

  // CORRECTED PHASES
  // A correction starts with the first block after the pilot's block.
  always_comb begin
    for (int block = 0; block < NBLOCK; block++) begin
      automatic quadrant_t turn = pilot_state;
      for (int entry = 0; entry < NENTRY; entry++) begin
        if (present_s18[entry] && int'(position_s18[entry]) < block) begin
          turn = pilot_state + turn_after[entry];
        end
      end
      slip_phase_corrected_s18[block] = slip_phase_s18[block] +
          {turn, {(PHASE_W - QUADRANT_W) {1'b0}}};
    end
  end

endmodule
