// Commit of the staging set at a superframe boundary, with the frozen pending set.
module kd_ctrl_commit
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   regs_commit,            // CMD.COMMIT pulse
    input kd_cfg_t                regs_staging,
    input logic                   mimo_ctrl_pos_valid,
    input logic    [SF_POS_W-1:0] mimo_ctrl_pos,
    input logic                   demap_ctrl_commit_done,

    output kd_cfg_t ctrl_all_cfg,
    output logic    ctrl_ingest_commit,
    output logic    commit_pending,
    output logic    staging_locked,
    output logic    commit_done,                  // pulse in the clock after COMMIT_PENDING falls
    output logic    commit_apb_tap_write_blocked
);

  localparam int SF_TIMER_W = $clog2(SF_WORDS);

  // The launch decision is registered, so it is taken for the word entering one clock later.
  localparam logic [SF_POS_W-1:0] LAUNCH_LEAD = SF_POS_W'((INPUT_TO_MIMO_OUT + 1) * P);

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WAIT,   // staging locked, waiting for the boundary
    COMMIT_FLIGHT  // marker launched, pending set frozen
  } kd_commit_state_e;

  kd_commit_state_e                  state_q;
  kd_commit_state_e                  state_next;
  logic                              held_q;
  logic                              held_next;
  logic             [SF_TIMER_W-1:0] sf_timer_q;
  logic             [  SF_POS_W-1:0] launch_pos;
  logic                              boundary_next;
  logic                              launch;
  logic                              finish;
  logic                              done_q;
  logic                              adapt_enable_in_use_q;
  kd_cfg_t                           pending_q;
  logic                              marker_q;

  // BOUNDARY PREDICTION
  // Superframe position that the next input word will have when it reaches the MIMO output.
  assign launch_pos = mimo_ctrl_pos + LAUNCH_LEAD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_timer_q <= '0;
    end else begin
      sf_timer_q <= sf_timer_q + 1'b1;
    end
  end

  assign boundary_next = mimo_ctrl_pos_valid ? (launch_pos < SF_POS_W'(P))
                                                : (sf_timer_q == SF_TIMER_W'(SF_WORDS - 1));

  // COMMIT STATE
  assign launch = state_q == COMMIT_WAIT && boundary_next;
  assign finish = state_q == COMMIT_FLIGHT && demap_ctrl_commit_done;

  always_comb begin
    state_next = state_q;
    held_next  = held_q;
    case (state_q)
      COMMIT_IDLE: begin
        if (regs_commit) begin
          state_next = COMMIT_WAIT;
        end
      end
      COMMIT_WAIT: begin
        if (launch) begin
          state_next = COMMIT_FLIGHT;
        end
      end
      COMMIT_FLIGHT: begin
        if (finish) begin
          state_next = (held_q || regs_commit) ? COMMIT_WAIT : COMMIT_IDLE;
          held_next  = 1'b0;
        end else if (regs_commit) begin
          held_next = 1'b1;
        end
      end
      default: state_next = COMMIT_IDLE;
    endcase
  end

  // The done pulse is registered, because the marker report and the command come from other
  // modules and would otherwise reach the interrupt register through this one untimed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COMMIT_IDLE;
      held_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_next;
      held_q  <= held_next;
      done_q  <= state_q != COMMIT_IDLE && state_next == COMMIT_IDLE;
    end
  end

  assign commit_pending = state_q != COMMIT_IDLE;
  assign staging_locked = state_q == COMMIT_WAIT || held_q;
  assign commit_done    = done_q;

  // PENDING SET AND MARKER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= CFG_RESET;
      marker_q  <= 1'b0;
    end else begin
      marker_q <= launch;
      if (launch) begin
        pending_q <= regs_staging;
      end
    end
  end

  assign ctrl_all_cfg       = pending_q;
  assign ctrl_ingest_commit = marker_q;

  // TAP WRITE GUARD
  // kd_adapt switches ADAPT_ENABLE somewhere inside the flight, so both the old and the new
  // value block tap writes until the marker has left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_enable_in_use_q <= CFG_RESET.adapt_enable;
    end else if (finish) begin
      adapt_enable_in_use_q <= pending_q.adapt_enable;
    end
  end

  assign commit_apb_tap_write_blocked = adapt_enable_in_use_q || pending_q.adapt_enable;

endmodule
