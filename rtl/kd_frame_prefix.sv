// Inclusive prefix sum across lanes, registered after every two levels.
module kd_frame_prefix #(
    parameter  int LANES  = 16,
    parameter  int WIDTH  = 22,
    localparam int LEVELS = $clog2(LANES)
) (
    input  logic                        clk,
    input  logic [LANES-1:0][WIDTH-1:0] prefix_in,
    output logic [LANES-1:0][WIDTH-1:0] prefix_out
);

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int STRIDE = 2 ** level;
    logic [LANES-1:0][WIDTH-1:0] operand;
    logic [LANES-1:0][WIDTH-1:0] sum;
    logic [LANES-1:0][WIDTH-1:0] sum_out;

    if (level == 0) begin : g_first
      assign operand = prefix_in;
    end else begin : g_next
      assign operand = g_level[level-1].sum_out;
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        sum[lane] = (lane >= STRIDE) ? operand[lane] + operand[lane-STRIDE] : operand[lane];
      end
    end

    if (level % 2 == 1 || level == LEVELS - 1) begin : g_register
      always_ff @(posedge clk) begin
        sum_out <= sum;
      end
    end else begin : g_wire
      assign sum_out = sum;
    end
  end

  assign prefix_out = g_level[LEVELS-1].sum_out;

endmodule
