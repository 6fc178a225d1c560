// Pipelined adder tree, registered after every two levels.
module kd_frame_tree #(
    parameter  int COUNT  = 16,
    parameter  int IN_W   = 11,
    parameter  int OUT_W  = IN_W + $clog2(COUNT),
    localparam int LEVELS = $clog2(COUNT),
    localparam int PADDED = 2 ** LEVELS
) (
    input  logic                              clk,
    input  logic signed [ IN_W-1:0] tree_in [COUNT],
    output logic signed [OUT_W-1:0] tree_out
);

  // LEAVES
  logic signed [OUT_W-1:0] leaf[PADDED];

  always_comb begin
    for (int index = 0; index < PADDED; index++) begin
      leaf[index] = (index < COUNT) ? OUT_W'(tree_in[index]) : '0;
    end
  end

  // LEVELS
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int WIDTH = PADDED >> (level + 1);
    logic signed [OUT_W-1:0] sum    [  WIDTH];
    logic signed [OUT_W-1:0] operand[2*WIDTH];

    if (level == 0) begin : g_first
      assign operand = leaf;
    end else begin : g_next
      assign operand = g_level[level-1].sum_out;
    end

    always_comb begin
      for (int index = 0; index < WIDTH; index++) begin
        sum[index] = operand[2*index] + operand[2*index+1];
      end
    end

    logic signed [OUT_W-1:0] sum_out[WIDTH];

    if (level % 2 == 1 || level == LEVELS - 1) begin : g_register
      always_ff @(posedge clk) begin
        sum_out <= sum;
      end
    end else begin : g_wire
      assign sum_out = sum;
    end
  end

  if (LEVELS == 0) begin : g_single
    assign tree_out = leaf[0];
  end else begin : g_root
    assign tree_out = g_level[LEVELS-1].sum_out[0];
  end

endmodule
