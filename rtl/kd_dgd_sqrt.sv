// Bit-serial integer square root, one result bit per iteration.
module kd_dgd_sqrt #(
    parameter  int RADICAND_W = 32,
    localparam int ROOT_W     = RADICAND_W / 2
) (
    input  logic                  clk,
    input  logic                  dgd_sqrt_load,
    input  logic                  dgd_sqrt_iterate,
    input  logic [RADICAND_W-1:0] dgd_sqrt_radicand,
    output logic [    ROOT_W-1:0] sqrt_dgd_root      // floor of the square root
);

  localparam int REM_W = ROOT_W + 1;  // the remainder stays below 2 root + 1
  // RESTORING STEPS
  logic [RADICAND_W-1:0] radicand_q;
  logic [     REM_W-1:0] remainder_q;
  logic [    ROOT_W-1:0] root_q;
  logic [   REM_W+1:0] remainder_next;
  logic [   REM_W+1:0] trial;

  assign remainder_next = {remainder_q, radicand_q[RADICAND_W-1-:2]};
  assign trial          = {1'b0, root_q, 2'b01};

  always_ff @(posedge clk) begin
    if (dgd_sqrt_load) begin
      radicand_q  <= dgd_sqrt_radicand;
      remainder_q <= '0;
      root_q      <= '0;
    end else if (dgd_sqrt_iterate) begin
      radicand_q <= radicand_q << 2;
      if (remainder_next >= trial) begin
        remainder_q <= REM_W'(remainder_next - trial);
        root_q      <= {root_q[ROOT_W-2:0], 1'b1};
      end else begin
        remainder_q <= remainder_next[REM_W-1:0];
        root_q      <= {root_q[ROOT_W-2:0], 1'b0};
      end
    end
  end

  assign sqrt_dgd_root = root_q;

endmodule
