// Training or pilot symbol of one lane of the gradient block, on both output pols.
module kd_adapt_known_lane
  import kd_pkg::*;
  import kd_adapt_pkg::*;
  import kd_seq_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                     clk,
    input  logic      [SF_POS_W-1:0] pos_s9,
    input  logic      [ BLOCK_W-1:0] block_s9,
    input  logic                     pos_valid_s10,
    input  logic                     swap_s10,
    input  logic                     conj_s10,
    output kd_known_t [    NPOL-1:0] known_s11
);

  localparam int TRAIN_INDEX_W = 7;
  localparam int PILOT_INDEX_W = 8;
  localparam int PILOT_FIRST = TRAIN_LEN / PILOT_SPACING;

  // STAGE 10: LANE POSITION
  logic [SF_POS_W-1:0] lane_pos_s10;

  always_ff @(posedge clk) begin
    lane_pos_s10 <= pos_s9 + SF_POS_W'(BLOCK * int'(block_s9) + LANE);
  end

  // STAGE 11: SEQUENCE LOOKUP
  logic                     training;
  logic                     pilot;
  logic [TRAIN_INDEX_W-1:0] train_index;
  logic [PILOT_INDEX_W-1:0] pilot_index;

  assign training    = lane_pos_s10 < SF_POS_W'(TRAIN_LEN);
  assign pilot       = !training && (lane_pos_s10[5:0] == '0);
  assign train_index = lane_pos_s10[TRAIN_INDEX_W-1:0];
  assign pilot_index = lane_pos_s10[SF_POS_W-1:6] - PILOT_INDEX_W'(PILOT_FIRST);

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      logic       sequence_y;
      logic [1:0] bits;

      sequence_y = (pol != 0) ^ swap_s10;
      if (training) begin
        bits = sequence_y ? TRAIN_Y[2*train_index+:2] : TRAIN_X[2*train_index+:2];
      end else begin
        bits = sequence_y ? PILOT_Y[2*pilot_index+:2] : PILOT_X[2*pilot_index+:2];
      end

      known_s11[pol].known  <= pos_valid_s10 && (training || pilot);
      known_s11[pol].neg_re <= bits[0];
      known_s11[pol].neg_im <= bits[1] ^ conj_s10;
    end
  end

endmodule
