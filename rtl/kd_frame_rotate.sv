// Lane rotation across two words, registered after every two mux levels.
module kd_frame_rotate #(
    parameter  int LANES  = 16,
    parameter  int WIDTH  = 34,
    localparam int LEVELS = $clog2(LANES)
) (
    input  logic                          clk,
    input  logic [2*LANES-1:0][WIDTH-1:0] rotate_in,     // older word in the low lanes
    input  logic [ LEVELS-1:0]            rotate_shift,
    output logic [  LANES-1:0][WIDTH-1:0] rotate_out
);

  // Lane j of the output is input lane j + shift. Each level moves by one bit of the shift and
  // keeps only the lanes later levels can still reach.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int STRIDE = 2 ** (LEVELS - 1 - level);
    localparam int IN_LANES = LANES + 2 * STRIDE;
    localparam int OUT_LANES = (level == LEVELS - 1) ? LANES : LANES + STRIDE;
    logic [ IN_LANES-1:0][WIDTH-1:0] operand;
    logic [OUT_LANES-1:0][WIDTH-1:0] moved;
    logic [OUT_LANES-1:0][WIDTH-1:0] moved_out;
    logic [   LEVELS-1:0]            shift;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   LEVELS-1:0]            shift_out;  // the last level has no user
    /* verilator lint_on UNUSEDSIGNAL */

    if (level == 0) begin : g_first
      assign operand = rotate_in[IN_LANES-1:0];
      assign shift   = rotate_shift;
    end else begin : g_next
      assign operand = g_level[level-1].moved_out;
      assign shift   = g_level[level-1].shift_out;
    end

    always_comb begin
      for (int lane = 0; lane < OUT_LANES; lane++) begin
        moved[lane] = shift[LEVELS-1-level] ? operand[lane+STRIDE] : operand[lane];
      end
    end

    if (level % 2 == 1 || level == LEVELS - 1) begin : g_register
      always_ff @(posedge clk) begin
        moved_out <= moved;
        shift_out <= shift;
      end
    end else begin : g_wire
      assign moved_out = moved;
      assign shift_out = shift;
    end
  end

  assign rotate_out = g_level[LEVELS-1].moved_out;

endmodule
