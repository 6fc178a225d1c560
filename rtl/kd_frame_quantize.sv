// Rounded 6-bit copy of one equalizer output symbol.
module kd_frame_quantize
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input  logic         clk,
    input  logic         mimo_quantize_valid,
    input  kd_sym_t      mimo_quantize_symbol,
    output kd_frame_zq_t quantize_frame_zq_s1
);

  // Rounded, not truncated, because a floor bias skews the differential angle of a rotated
  // constellation.
  function automatic logic signed [ZQ_W-1:0] quantize(input logic signed [SYM_W-1:0] value);
    logic signed [SYM_W:0] rounded;
    rounded = ((SYM_W + 1)'(value) + (SYM_W + 1)'(2 ** (ZQ_SHIFT - 1))) >>> ZQ_SHIFT;
    if (rounded > (SYM_W + 1)'(2 ** (ZQ_W - 1) - 1)) begin
      return ZQ_W'(2 ** (ZQ_W - 1) - 1);
    end else if (rounded < -(SYM_W + 1)'(2 ** (ZQ_W - 1))) begin
      return ZQ_W'(-(2 ** (ZQ_W - 1)));
    end
    return ZQ_W'(rounded);
  endfunction

  // Invalid words enter as zeros.
  always_ff @(posedge clk) begin
    if (mimo_quantize_valid) begin
      quantize_frame_zq_s1.re <= quantize(mimo_quantize_symbol.re);
      quantize_frame_zq_s1.im <= quantize(mimo_quantize_symbol.im);
    end else begin
      quantize_frame_zq_s1 <= '0;
    end
  end

endmodule
