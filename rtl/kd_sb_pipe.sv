// Sideband delay line that matches a unit's data depth.
module kd_sb_pipe
  import kd_pkg::*;
#(
  parameter int DEPTH = 1
) (
  input  logic   clk,
  input  logic   rst_n,
  input  kd_sb_t sb_in,
  output kd_sb_t sb_out
);

  kd_sb_t [DEPTH-1:0] sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_q <= '0;
    end else begin
      sb_q[0] <= sb_in;
      for (int stage = 1; stage < DEPTH; stage++) begin
        sb_q[stage] <= sb_q[stage-1];
      end
    end
  end

  assign sb_out = sb_q[DEPTH-1];

endmodule
