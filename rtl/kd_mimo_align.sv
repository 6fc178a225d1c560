// One lane of the symbol aligner, a choice of five neighbouring filter outputs.
module kd_mimo_align
  import kd_pkg::*;
#(
    localparam int ALIGN_W = 3,
    localparam int CHOICES = 5
) (
    input  logic                      clk,
    input  logic signed [ALIGN_W-1:0] align,
    input  kd_sym_t     [CHOICES-1:0] source_s6,  // filter outputs j - 4 to j
    output kd_sym_t                   aligned_s7
);

  always_ff @(posedge clk) begin
    case (align)
      ALIGN_W'(-2): aligned_s7 <= source_s6[4];
      ALIGN_W'(-1): aligned_s7 <= source_s6[3];
      ALIGN_W'(0):  aligned_s7 <= source_s6[2];
      ALIGN_W'(1):  aligned_s7 <= source_s6[1];
      default:      aligned_s7 <= source_s6[0];
    endcase
  end

endmodule
