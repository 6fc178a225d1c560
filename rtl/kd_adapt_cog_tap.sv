// Energy of one tap position on each row, weighted by its distance from the row centres.
module kd_adapt_cog_tap
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    localparam int SQUARE_W   = 2 * TAP_W - 1,          // |tap|^2 per component, at most 2047^2
    localparam int ROW_W      = ENERGY_W - 2,           // one row, four squares
    localparam int DISTANCE_W = 5,                      // tap distance from a row centre, -14 .. 14
    localparam int WEIGHT_W   = ROW_W + DISTANCE_W + 1
) (
    input  logic                                   clk,
    input  logic signed [DISTANCE_W-1:0]           tap_offset,       // constant, tap - 7
    input  kd_tap_t     [      NPOL-1:0][NPOL-1:0] taps,
    input  logic signed [DISTANCE_W-1:0]           row_centre_next[NPOL],
    output logic signed [  WEIGHT_W-1:0]           weight_row_c3[NPOL],
    output logic signed [  WEIGHT_W-1:0]           weight_all_c3,
    output logic signed [  WEIGHT_W-1:0]           weight_x_c3,
    output logic        [     ROW_W-1:0]           energy_c3    [NPOL]
);

  // STAGE 1: SQUARES
  logic [NPOL-1:0][NPOL-1:0][1:0][SQUARE_W-1:0] square_c1;

  always_ff @(posedge clk) begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        square_c1[out_pol][in_pol][0] <= SQUARE_W'(
            taps[out_pol][in_pol].re * taps[out_pol][in_pol].re);
        square_c1[out_pol][in_pol][1] <= SQUARE_W'(
            taps[out_pol][in_pol].im * taps[out_pol][in_pol].im);
      end
    end
  end

  // STAGE 2: ROW ENERGY, DISTANCES
  // The distances are taken from the centres that the rows hold in the next cycle, so the
  // weights of stage 3 start from registers of this module.
  logic [NPOL-1:0][ROW_W-1:0] row_energy_c2;
  logic signed [DISTANCE_W-1:0] distance_c2[NPOL];
  logic signed [DISTANCE_W-1:0] offset_c2;

  always_ff @(posedge clk) begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      row_energy_c2[out_pol] <= ROW_W'(square_c1[out_pol][0][0])
          + ROW_W'(square_c1[out_pol][0][1]) + ROW_W'(square_c1[out_pol][1][0])
          + ROW_W'(square_c1[out_pol][1][1]);
      distance_c2[out_pol] <= tap_offset - row_centre_next[out_pol];
    end
    offset_c2 <= tap_offset;
  end

  // STAGE 3: WEIGHTS
  // Each row is weighted by the distance from its own centre, a 5 x 24 product, and the two rows
  // are added for the steer. The X row is also weighted from tap 7 for the mirror.
  always_ff @(posedge clk) begin
    logic signed [WEIGHT_W-1:0] weight[NPOL];
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      weight[out_pol] = WEIGHT_W'(distance_c2[out_pol])
          * WEIGHT_W'($signed({1'b0, row_energy_c2[out_pol]}));
      weight_row_c3[out_pol] <= weight[out_pol];
      energy_c3[out_pol] <= row_energy_c2[out_pol];
    end
    weight_all_c3 <= weight[0] + weight[1];
    weight_x_c3   <= WEIGHT_W'(offset_c2) * WEIGHT_W'($signed({1'b0, row_energy_c2[0]}));
  end

endmodule
