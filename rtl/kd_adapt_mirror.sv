// One Y-row tap of the reinit, mirrored from the X row about its even centre offset.
module kd_adapt_mirror
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    parameter int TAP       = 0,
    parameter bit NEGATE_RE = 1'b0  // YX from XY, else YY from XX
) (
    input  kd_tap_t     [    NTAP-1:0] source_row,
    input  logic signed [OFFSET_W-1:0] offset,
    output kd_acc_t                    mirrored
);

  // Tap t takes source tap m = 14 + 2n - t, and zero when m falls outside the row.
  always_comb begin
    mirrored = '0;
    for (int source = 0; source < NTAP; source++) begin
      if (32'(source) == 32'(2 * CENTRE + 2 * int'(offset) - TAP)) begin
        if (NEGATE_RE) begin
          mirrored.re = -{source_row[source].re, ACC_FRAC'(0)};
          mirrored.im = {source_row[source].im, ACC_FRAC'(0)};
        end else begin
          mirrored.re = {source_row[source].re, ACC_FRAC'(0)};
          mirrored.im = -{source_row[source].im, ACC_FRAC'(0)};
        end
      end
    end
  end

endmodule
