// Register read-back of the taps in use, one tap per address.
module kd_adapt_tap_read
  import kd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic    [     5:0]                     tap_addr,
    input  kd_tap_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] taps,
    output kd_tap_t                                tap_rdata
);

  localparam int MAPPED = NPOL * NPOL * NTAP;

  // ADDRESS MAP
  // The taps sit in address order with zero above them, so the read is one balanced mux on the
  // address bits rather than a compare per tap.
  kd_tap_t [63:0] by_address;

  always_comb begin
    by_address = '0;
    for (int address = 0; address < MAPPED; address++) begin
      by_address[address] = taps[address/(NPOL*NTAP)][(address/NTAP)%NPOL][address%NTAP];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_rdata <= '0;
    end else begin
      tap_rdata <= by_address[tap_addr];
    end
  end

endmodule
