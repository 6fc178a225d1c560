// Deskew multiplexer of one interpolator window sample.
module kd_ingest_deskew
  import kd_pkg::*;
  import kd_ingest_pkg::*;
#(
    localparam int CHOICES  = 2 * DESKEW_MAX + 1,
    localparam int SELECT_W = $clog2(CHOICES)
) (
    input logic clk,

    input  kd_adc_t [ CHOICES-1:0] deskew_candidates_s1,  // earliest first
    input  logic    [SELECT_W-1:0] deskew_select_s1,
    output kd_adc_t                deskew_sample_s2
);

  always_ff @(posedge clk) begin
    deskew_sample_s2 <= deskew_candidates_s1[deskew_select_s1];
  end

endmodule
