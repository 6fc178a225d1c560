// Training energy of the fine search, summed across the lanes and over the window.
module kd_frame_fine_energy
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [            P-1:0][POWER_W-1:0] fine_energy_power,    // |z|^2 per aligned lane
    input  logic [            P-1:0]              fine_energy_on,
    input  logic                                  fine_energy_add,
    input  logic                                  fine_energy_restart,
    output logic [FINE_ENERGY_W-1:0]              energy_fine_sum
);

  localparam int ENERGY_TREE_W = FINE_ENERGY_IN_W + LANE_W;

  // LANE SUMS
  // The lane select is registered before the tree so that it ends at a flop of this module. The
  // sum therefore closes one clock after the metrics, which the decision waits for anyway.
  logic signed [FINE_ENERGY_IN_W-1:0] term_q[P];
  logic signed [   ENERGY_TREE_W-1:0] word;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < P; lane++) begin
      term_q[lane] <= fine_energy_on[lane] ? FINE_ENERGY_IN_W'(fine_energy_power[lane]) : '0;
    end
  end

  kd_frame_tree #(
      .COUNT(P),
      .IN_W (FINE_ENERGY_IN_W)
  ) u_tree (
      .clk     (clk),
      .tree_in (term_q),
      .tree_out(word)
  );

  // ACCUMULATION
  logic add_q;
  logic restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_q     <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      add_q     <= fine_energy_add;
      restart_q <= fine_energy_restart;
    end
  end

  always_ff @(posedge clk) begin
    if (add_q) begin
      energy_fine_sum <= (restart_q ? '0 : energy_fine_sum) + FINE_ENERGY_W'(word);
    end
  end

endmodule
