// Pilot agreement of the phase-search outputs, one verdict per group of 64 pilots.
module kd_frame_agree
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                         frame_agree_confirm,    // lock state
    input logic                                         frame_agree_locked,
    input logic                                         frame_agree_settle,     // offset or quadrant
    input logic                                         frame_agree_reacquire,
    input logic                                         frame_agree_qam,        // lone pilots
    input logic [PILOT_SLOTS-1:0]                       frame_agree_present_s3,
    input logic [       NPOL-1:0][PILOT_SLOTS-1:0][1:0] frame_agree_turn_s3,
    input logic                                         frame_agree_clean_s3,

    output logic agree_frame_bad,     // a group closed bad in this clock
    output logic agree_frame_miss,    // the group before it in LOCKED was bad too
    output logic agree_frame_settled  // no settling hold-off runs
);

  localparam int COUNT_W = $clog2(AGREE_GROUP) + 2;
  localparam int SETTLE_W = $clog2(AGREE_SETTLE + 1);

  typedef logic [COUNT_W-1:0] count_t;

  // ENABLE
  // Groups count once a new coarse offset or quadrant has reached the CPR output.
  logic [SETTLE_W-1:0] settle;
  logic enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (frame_agree_settle) begin
      settle <= SETTLE_W'(AGREE_SETTLE);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  assign enable = (frame_agree_confirm || frame_agree_locked) && settle == '0 &&
      !frame_agree_settle && !frame_agree_reacquire;

  // GROUP COUNTS
  // In QPSK a pilot counts when its quarter turn differs from that of the pilot before it on the
  // same output. A right link keeps one turn, so the check needs no known quadrant. In 16QAM a
  // pilot counts only when its turn differs from the turns of both neighbours, on the arrival of
  // the later one, because the phase search slips often there and kd_cpr turns each slip back on
  // the second agreeing pilot. A group holds the pilots of whole words, so at P = 128 it can close
  // on 65 pilots. A word whose pilots are not clean drops the group, because its symbols say
  // nothing about the link.
  count_t pilots;
  count_t [NPOL-1:0] changes;
  logic [NPOL-1:0][1:0] last_turn;
  logic [NPOL-1:0][1:0] before_turn;  // the pilot before last_turn
  logic started;  // last_turn holds a pilot of an unbroken run of groups
  logic paired;  // so does before_turn

  logic drop;
  count_t limit;
  count_t pilots_next;
  count_t [NPOL-1:0] changes_next;
  logic [NPOL-1:0][1:0] last_next;
  logic [NPOL-1:0][1:0] before_next;
  logic started_next;
  logic paired_next;
  logic [NPOL-1:0] turned;  // pilot in hand against the one before
  logic [NPOL-1:0] lone;  // the one before against both neighbours

  assign drop  = !enable || (|frame_agree_present_s3 && !frame_agree_clean_s3);
  assign limit = frame_agree_qam ? count_t'(AGREE_LONE_MAX) : count_t'(AGREE_CHANGE_MAX);

  always_comb begin
    pilots_next  = pilots;
    changes_next = changes;
    last_next    = last_turn;
    before_next  = before_turn;
    started_next = started;
    paired_next  = paired;
    turned       = '0;
    lone         = '0;
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      if (frame_agree_present_s3[slot]) begin
        pilots_next = pilots_next + 1'b1;
        for (int pol = 0; pol < NPOL; pol++) begin
          turned[pol] = started_next && frame_agree_turn_s3[pol][slot] != last_next[pol];
          lone[pol]   = paired_next && turned[pol] && last_next[pol] != before_next[pol];
          if (frame_agree_qam ? lone[pol] : turned[pol]) begin
            changes_next[pol] = changes_next[pol] + 1'b1;
          end
          before_next[pol] = last_next[pol];
          last_next[pol]   = frame_agree_turn_s3[pol][slot];
        end
        paired_next  = started_next;
        started_next = 1'b1;
      end
    end
  end

  logic done;
  logic bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots      <= '0;
      changes     <= '0;
      last_turn   <= '0;
      before_turn <= '0;
      started     <= 1'b0;
      paired      <= 1'b0;
      done        <= 1'b0;
      bad         <= 1'b0;
    end else begin
      done <= 1'b0;
      bad  <= 1'b0;
      if (drop) begin
        pilots  <= '0;
        changes <= '0;
        started <= 1'b0;
        paired  <= 1'b0;
      end else if (pilots_next >= count_t'(AGREE_GROUP)) begin
        pilots      <= '0;
        changes     <= '0;
        last_turn   <= last_next;
        before_turn <= before_next;
        started     <= 1'b1;
        paired      <= paired_next;
        done        <= 1'b1;
        for (int pol = 0; pol < NPOL; pol++) begin
          if (changes_next[pol] > limit) begin
            bad <= 1'b1;
          end
        end
      end else begin
        pilots      <= pilots_next;
        changes     <= changes_next;
        last_turn   <= last_next;
        before_turn <= before_next;
        started     <= started_next;
        paired      <= paired_next;
      end
    end
  end

  // VERDICT
  logic miss;  // the last group in LOCKED was bad

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss <= 1'b0;
    end else if (!frame_agree_locked || !enable) begin
      miss <= 1'b0;
    end else if (done) begin
      miss <= bad;
    end
  end

  // The verdicts leave from flops. The parent applies the lock state, the new settle pulse and the
  // reacquire of this clock, so no path runs from an input of this module to an output.
  assign agree_frame_bad     = done && bad;
  assign agree_frame_miss    = miss;
  assign agree_frame_settled = settle == '0;

endmodule
