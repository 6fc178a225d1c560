// Training energy of the fine search, summed across the lanes and over the window.
module kd_frame_fine_energy
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input  logic                                  clk,
    input  logic [            P-1:0][POWER_W-1:0] fine_energy_power,    // |z|^2 per aligned lane
    input  logic [            P-1:0]              fine_energy_on,
    input  logic                                  fine_energy_add,
    input  logic                                  fine_energy_restart,
    output logic [FINE_ENERGY_W-1:0]              energy_fine_sum
);

  localparam int ENERGY_TREE_W = FINE_ENERGY_IN_W + LANE_W;

  // LANE SUMS
  logic signed [FINE_ENERGY_IN_W-1:0] term [P];
  logic signed [   ENERGY_TREE_W-1:0] word;

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      term[lane] = fine_energy_on[lane] ? FINE_ENERGY_IN_W'(fine_energy_power[lane]) : '0;
    end
  end

  kd_frame_tree #(
      .COUNT(P),
      .IN_W (FINE_ENERGY_IN_W)
  ) u_tree (
      .clk     (clk),
      .tree_in (term),
      .tree_out(word)
  );

  // ACCUMULATION
  always_ff @(posedge clk) begin
    if (fine_energy_add) begin
      energy_fine_sum <= (fine_energy_restart ? '0 : energy_fine_sum) + FINE_ENERGY_W'(word);
    end
  end

endmodule
