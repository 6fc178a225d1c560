// Pipelined argmax, registered after every two levels, the lower index wins a tie.
module kd_frame_argmax #(
    parameter  int COUNT   = 16,
    parameter  int VALUE_W = 31,
    localparam int LEVELS  = $clog2(COUNT),
    localparam int PADDED  = 2 ** LEVELS,
    localparam int INDEX_W = (LEVELS > 0) ? LEVELS : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [  COUNT-1:0]              argmax_valid,
    input  logic [  COUNT-1:0][VALUE_W-1:0] argmax_value,
    output logic                            argmax_best_valid,
    output logic [VALUE_W-1:0]              argmax_best_value,
    output logic [INDEX_W-1:0]              argmax_best_index
);

  typedef struct packed {
    logic               valid;
    logic [VALUE_W-1:0] value;
    logic [INDEX_W-1:0] index;
  } entry_t;

  // LEAVES
  entry_t [PADDED-1:0] leaf;

  always_comb begin
    leaf = '0;
    for (int index = 0; index < COUNT; index++) begin
      leaf[index].valid = argmax_valid[index];
      leaf[index].value = argmax_value[index];
      leaf[index].index = INDEX_W'(index);
    end
  end

  // LEVELS
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int WIDTH = PADDED >> (level + 1);
    entry_t [2*WIDTH-1:0] operand;
    entry_t [  WIDTH-1:0] best;
    entry_t [  WIDTH-1:0] best_out;

    if (level == 0) begin : g_first
      assign operand = leaf;
    end else begin : g_next
      assign operand = g_level[level-1].best_out;
    end

    always_comb begin
      for (int index = 0; index < WIDTH; index++) begin
        if (operand[2*index+1].valid
            && (!operand[2*index].valid || operand[2*index+1].value > operand[2*index].value)) begin
          best[index] = operand[2*index+1];
        end else begin
          best[index] = operand[2*index];
        end
      end
    end

    if (level % 2 == 1 || level == LEVELS - 1) begin : g_register
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          best_out <= '0;
        end else begin
          best_out <= best;
        end
      end
    end else begin : g_wire
      assign best_out = best;
    end
  end

  assign argmax_best_valid = g_level[LEVELS-1].best_out[0].valid;
  assign argmax_best_value = g_level[LEVELS-1].best_out[0].value;
  assign argmax_best_index = g_level[LEVELS-1].best_out[0].index;

endmodule
