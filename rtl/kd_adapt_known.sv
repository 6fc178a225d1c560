// Training and pilot symbols of the gradient block, mapped for swap and conjugation.
module kd_adapt_known
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic        [SF_POS_W-1:0]             pos_s9,
    input  logic                                   pos_valid_s9,
    input  logic        [ BLOCK_W-1:0]             block_s9,
    input  logic        [         1:0]             ref_map_s9,
    output kd_known_t   [    NPOL-1:0][BLOCK-1:0]  known_s11
);

  // STAGE 10: WORD FIELDS
  logic pos_valid_s10;
  logic swap_s10;
  logic conj_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_s10 <= 1'b0;
      swap_s10      <= 1'b0;
      conj_s10      <= 1'b0;
    end else begin
      pos_valid_s10 <= pos_valid_s9;
      swap_s10      <= ref_map_s9[1];
      conj_s10      <= ref_map_s9[0];
    end
  end

  // LANES
  kd_known_t [BLOCK-1:0][NPOL-1:0] lane_known_s11;

  for (genvar lane = 0; lane < BLOCK; lane++) begin : g_lane
    kd_adapt_known_lane #(
        .LANE(lane)
    ) u_lane (
        .clk          (clk),
        .pos_s9       (pos_s9),
        .block_s9     (block_s9),
        .pos_valid_s10(pos_valid_s10),
        .swap_s10     (swap_s10),
        .conj_s10     (conj_s10),
        .known_s11    (lane_known_s11[lane])
    );

    for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
      assign known_s11[pol][lane] = lane_known_s11[lane][pol];
    end
  end

endmodule
