// Training and pilot symbols of the gradient block, mapped for swap and conjugation.
module kd_adapt_known
  import kd_pkg::*;
  import kd_adapt_pkg::*;
  import kd_seq_pkg::*;
(
    input  logic                                   clk,
    input  logic        [SF_POS_W-1:0]             pos_s9,
    input  logic                                   pos_valid_s9,
    input  logic        [ BLOCK_W-1:0]             block_s9,
    input  logic        [         1:0]             ref_map_s9,
    output kd_known_t   [    NPOL-1:0][BLOCK-1:0]  known_s11
);

  localparam int TRAIN_INDEX_W = 7;
  localparam int PILOT_INDEX_W = 8;
  localparam int PILOT_FIRST = TRAIN_LEN / PILOT_SPACING;

  // STAGE 10: LANE POSITIONS
  logic [SF_POS_W-1:0] lane_pos_s10[BLOCK];
  logic                pos_valid_s10;
  logic                swap_s10;
  logic                conj_s10;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BLOCK; lane++) begin
      lane_pos_s10[lane] <= pos_s9 + SF_POS_W'(BLOCK * int'(block_s9) + lane);
    end
    pos_valid_s10 <= pos_valid_s9;
    swap_s10      <= ref_map_s9[1];
    conj_s10      <= ref_map_s9[0];
  end

  // STAGE 11: SEQUENCE LOOKUP
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < BLOCK; lane++) begin
        logic                     training;
        logic                     pilot;
        logic                     sequence_y;
        logic [TRAIN_INDEX_W-1:0] train_index;
        logic [PILOT_INDEX_W-1:0] pilot_index;
        logic [              1:0] bits;

        training    = lane_pos_s10[lane] < SF_POS_W'(TRAIN_LEN);
        pilot       = !training && (lane_pos_s10[lane][5:0] == '0);
        sequence_y  = (pol != 0) ^ swap_s10;
        train_index = lane_pos_s10[lane][TRAIN_INDEX_W-1:0];
        pilot_index = lane_pos_s10[lane][SF_POS_W-1:6] - PILOT_INDEX_W'(PILOT_FIRST);

        if (training) begin
          bits = sequence_y ? TRAIN_Y[2*train_index+:2] : TRAIN_X[2*train_index+:2];
        end else begin
          bits = sequence_y ? PILOT_Y[2*pilot_index+:2] : PILOT_X[2*pilot_index+:2];
        end

        known_s11[pol][lane].known  <= pos_valid_s10 && (training || pilot);
        known_s11[pol][lane].neg_re <= bits[0];
        known_s11[pol][lane].neg_im <= bits[1] ^ conj_s10;
      end
    end
  end

endmodule
