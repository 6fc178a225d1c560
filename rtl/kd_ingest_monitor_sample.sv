// Square and clip flag of one ADC sample for the input monitor.
module kd_ingest_monitor_sample
  import kd_pkg::*;
#(
    localparam int SQUARE_W = 2 * ADC_W,
    localparam int CLIP_W   = 2
) (
    input logic clk,

    input  kd_adc_t                monitor_sample_s1,
    output logic    [SQUARE_W-1:0] monitor_square_s2,
    output logic    [  CLIP_W-1:0] monitor_clip_s2     // 1 at either rail
);

  always_ff @(posedge clk) begin
    monitor_square_s2 <= SQUARE_W'(SQUARE_W'(monitor_sample_s1) * SQUARE_W'(monitor_sample_s1));
    monitor_clip_s2   <= CLIP_W'(monitor_sample_s1 == 8'sh7f || monitor_sample_s1 == -8'sh80);
  end

endmodule
