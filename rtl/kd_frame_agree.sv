// Pilot agreement check of the phase-search outputs, one verdict per group of 64 pilots.
module kd_frame_agree
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 frame_agree_enable,  // locked, quadrant settled
    input logic [PILOT_COUNT_W-1:0]             frame_agree_count_s3,
    input logic [     NPOL-1:0][PILOT_COUNT_W-1:0] frame_agree_wrong_s3,
    input logic                                 frame_agree_clean_s3,

    output logic agree_frame_done,  // one clock
    output logic agree_frame_bad
);

  localparam int GROUP_W = $clog2(AGREE_GROUP) + 2;

  typedef logic [GROUP_W-1:0] count_t;

  // GROUP COUNTS
  // A group holds the pilots of whole words, so at P = 128 it can close on 65 pilots. A word
  // whose pilots are not clean drops the group, because its symbols say nothing about the link.
  count_t pilots;
  count_t [NPOL-1:0] wrong;
  count_t pilots_next;
  logic close;

  assign pilots_next = pilots + count_t'(frame_agree_count_s3);
  assign close = pilots_next >= count_t'(AGREE_GROUP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots           <= '0;
      wrong            <= '0;
      agree_frame_done <= 1'b0;
      agree_frame_bad  <= 1'b0;
    end else begin
      agree_frame_done <= 1'b0;
      agree_frame_bad  <= 1'b0;
      if (!frame_agree_enable || (frame_agree_count_s3 != '0 && !frame_agree_clean_s3)) begin
        pilots <= '0;
        wrong  <= '0;
      end else if (close) begin
        pilots           <= '0;
        wrong            <= '0;
        agree_frame_done <= 1'b1;
        for (int pol = 0; pol < NPOL; pol++) begin
          if (wrong[pol] + count_t'(frame_agree_wrong_s3[pol]) > count_t'(AGREE_WRONG_MAX)) begin
            agree_frame_bad <= 1'b1;
          end
        end
      end else begin
        pilots <= pilots_next;
        for (int pol = 0; pol < NPOL; pol++) begin
          wrong[pol] <= wrong[pol] + count_t'(frame_agree_wrong_s3[pol]);
        end
      end
    end
  end

endmodule
