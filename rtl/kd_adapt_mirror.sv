// Mirror value of one Y-row tap, picked by the X row's centre offset.
module kd_adapt_mirror
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  kd_tap_t     [(1 << OFFSET_W)-1:0] source,     // X-row tap or zero, one per offset
    input  logic signed [        OFFSET_W-1:0] offset,
    input  logic                               negate_re,  // YX from XY, else YY from XX
    output kd_acc_t                            mirrored
);

  kd_tap_t picked;

  assign picked = source[$unsigned(offset)];

  always_comb begin
    if (negate_re) begin
      mirrored.re = -{picked.re, ACC_FRAC'(0)};
      mirrored.im = {picked.im, ACC_FRAC'(0)};
    end else begin
      mirrored.re = {picked.re, ACC_FRAC'(0)};
      mirrored.im = -{picked.im, ACC_FRAC'(0)};
    end
  end

endmodule
