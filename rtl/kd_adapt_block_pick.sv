// One element of the gradient block, picked from its candidates in every block of the word.
module kd_adapt_block_pick
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    parameter int WIDTH   = 1,
    parameter int LENGTH  = 1,
    parameter int SPACING = 1,  // elements from one block to the next
    parameter int FIRST   = 0   // element of block 0
) (
    input  logic [ LENGTH-1:0][WIDTH-1:0] source,
    // The reduced build has one block, and the index is then always 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [BLOCK_W-1:0]            block,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  WIDTH-1:0]            picked
);

  always_comb begin
    picked = source[FIRST];
    for (int index = 1; index < NBLOCK; index++) begin
      if (block == BLOCK_W'(index)) begin
        picked = source[SPACING*index+FIRST];
      end
    end
  end

endmodule
