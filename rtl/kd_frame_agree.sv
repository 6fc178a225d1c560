// Pilot agreement of the phase-search outputs, one verdict per group of 64 pilots.
module kd_frame_agree
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                        frame_agree_enable,
    input logic [PILOT_SLOTS-1:0]                      frame_agree_present_s3,
    input logic [       NPOL-1:0][PILOT_SLOTS-1:0][1:0] frame_agree_turn_s3,
    input logic                                        frame_agree_clean_s3,

    output logic agree_frame_done,  // one clock
    output logic agree_frame_bad
);

  localparam int COUNT_W = $clog2(AGREE_GROUP) + 2;

  typedef logic [COUNT_W-1:0] count_t;

  // GROUP COUNTS
  // A pilot counts as a change when its quarter turn differs from that of the pilot before it on
  // the same output. A right link keeps one turn, so the check needs no known quadrant. A group
  // holds the pilots of whole words, so at P = 128 it can close on 65 pilots. A word whose
  // pilots are not clean drops the group, because its symbols say nothing about the link.
  count_t pilots;
  count_t [NPOL-1:0] changes;
  logic [NPOL-1:0][1:0] last_turn;
  logic started;  // last_turn holds a pilot of this group

  logic drop;
  count_t pilots_next;
  count_t [NPOL-1:0] changes_next;
  logic [NPOL-1:0][1:0] last_next;
  logic started_next;

  assign drop = !frame_agree_enable || (|frame_agree_present_s3 && !frame_agree_clean_s3);

  always_comb begin
    pilots_next  = pilots;
    changes_next = changes;
    last_next    = last_turn;
    started_next = started;
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      if (frame_agree_present_s3[slot]) begin
        pilots_next = pilots_next + 1'b1;
        for (int pol = 0; pol < NPOL; pol++) begin
          if (started_next && frame_agree_turn_s3[pol][slot] != last_next[pol]) begin
            changes_next[pol] = changes_next[pol] + 1'b1;
          end
          last_next[pol] = frame_agree_turn_s3[pol][slot];
        end
        started_next = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots           <= '0;
      changes          <= '0;
      last_turn        <= '0;
      started          <= 1'b0;
      agree_frame_done <= 1'b0;
      agree_frame_bad  <= 1'b0;
    end else begin
      agree_frame_done <= 1'b0;
      agree_frame_bad  <= 1'b0;
      if (drop) begin
        pilots  <= '0;
        changes <= '0;
        started <= 1'b0;
      end else if (pilots_next >= count_t'(AGREE_GROUP)) begin
        pilots           <= '0;
        changes          <= '0;
        last_turn        <= last_next;
        started          <= 1'b1;
        agree_frame_done <= 1'b1;
        for (int pol = 0; pol < NPOL; pol++) begin
          if (changes_next[pol] > count_t'(AGREE_CHANGE_MAX)) begin
            agree_frame_bad <= 1'b1;
          end
        end
      end else begin
        pilots    <= pilots_next;
        changes   <= changes_next;
        last_turn <= last_next;
        started   <= started_next;
      end
    end
  end

endmodule
