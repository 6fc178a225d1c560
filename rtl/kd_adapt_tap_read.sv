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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_rdata <= '0;
    end else begin
      tap_rdata <= '0;
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            if (tap_addr == 6'((out_pol * NPOL + in_pol) * NTAP + tap)) begin
              tap_rdata <= taps[out_pol][in_pol][tap];
            end
          end
        end
      end
    end
  end

endmodule
