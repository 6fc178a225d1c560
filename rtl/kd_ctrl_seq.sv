// Acquisition sequencer with its bounds, restart rules and manual-mode outputs.
module kd_ctrl_seq
  import kd_pkg::*;
  import kd_regs_pkg::*;
#(
    parameter int CD_SCAN_BOUND = 1024,
    parameter int TIMING_BOUND  = 512,
    parameter int CMA_BOUND     = 2304 + SF_WORDS,
    parameter int FOE_BOUND     = 64 + SF_WORDS,
    parameter int FOE_RETRY     = 64 + 2 * SF_WORDS,  // FOE bound after a missed confirmation
    parameter int FRAME_BOUND   = 64 + SF_WORDS,
    parameter int REINIT_BOUND  = 1024 + SF_WORDS,  // CMA bound after a reinit
    parameter int DD_BOUND      = 256,
    parameter int RDE_END       = DD_BOUND / 4,    // DD state time where 16QAM leaves RDE
    parameter int PILOT_END     = DD_BOUND / 2,    // DD state time where PILOT gives way to DD
    parameter int PICK_END      = START_CLOCKS,    // CMA state times of the start spike choice
    parameter int LOAD_AT       = START_LOAD,
    parameter int RUN_FROM      = START_RUN
) (
    input logic clk,
    input logic rst_n,

    // Pending configuration
    input logic cfg_seq_enable,
    input logic cfg_cd_scan_enable,
    input logic cfg_mode_16qam,

    // Commands
    input logic regs_reacquire,
    input logic regs_counter_clear,

    // Unit reports
    input logic ingest_ctrl_los,
    input logic cdcomp_ctrl_scan_done,
    input logic timing_ctrl_locked,
    input logic frame_ctrl_detected,
    input logic converge_seq_done,
    input logic frame_foe_coarse_valid,
    input logic frame_ctrl_locked,
    input logic adapt_ctrl_reinit,

    output kd_seq_t ctrl_all_seq,
    output logic    seq_reacquire,  // reacquisition pulse, for the counter and irq
    output logic    seq_acquired,

    // Acquisition times
    output logic [NUM_ACQ_STATES-1:0][ACQ_TIME_W-1:0] acq_state_times,  // CD_SCAN first
    output logic [         CNT_W-1:0]                 acq_total
);

  localparam int BOUNDS[8] = '{
      CD_SCAN_BOUND,
      TIMING_BOUND,
      CMA_BOUND,
      REINIT_BOUND,
      FOE_BOUND,
      FOE_RETRY,
      FRAME_BOUND,
      DD_BOUND
  };

  function automatic int max_bound();
    int result = RUN_FROM;
    foreach (BOUNDS[index]) begin
      if (BOUNDS[index] > result) result = BOUNDS[index];
    end
    return result;
  endfunction

  localparam int TIMER_W = $clog2(max_bound() + 1);
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;

  localparam kd_seq_t SEQ_RESET = '{
      state: SEQ_IDLE,
      freeze: 1'b0,
      reacquire: 1'b0,
      scan_start: 1'b0,
      scan_forced: 1'b0,
      timing_track: 1'b1,
      adapt_run: 1'b1,
      start_pick: 1'b0,
      start_load: 1'b0,
      adapt_mode: ADAPT_CMA,
      foe_track: 1'b1,
      frame_search: 1'b1,
      counter_clear: 1'b0
  };

  kd_seq_t                     seq_q;
  kd_seq_t                     seq_next;
  logic          [TIMER_W-1:0] timer_q;
  logic          [TIMER_W-1:0] timer_next;
  logic                        acquired_q;
  logic                        acquired_next;
  logic                        counted_q;  // a pulse that REACQS and the irq take
  logic                        counted_next;
  logic                        acquiring_q;
  logic                        scan_enable_q;
  logic                        detected_q;
  logic                        retried_q;  // FOE has restarted its bound in this visit
  logic                        retried_next;
  logic                        reinit_used_q;  // a reinit has restarted CMA in this attempt
  logic                        reinit_used_next;

  kd_seq_state_e               state;
  kd_seq_state_e               state_next;
  kd_seq_state_e               restart_state;
  logic                        settled;
  logic                        exit;
  logic                        loss;
  logic                        timeout;
  logic                        miss;
  logic                        retry;
  logic                        reinit;
  logic                        reconverge;
  logic                        bounded;
  logic          [TIMER_W-1:0] last_clock;
  logic                        complete;
  logic                        reacquire_next;
  logic                        launch;
  logic                        restart;
  logic                        forced_next;
  logic                        attempt;
  logic                        rerun;
  logic                        manual_scan_start;
  logic                        times_clear;
  logic                        total_clear;

  assign state   = seq_q.state;
  assign settled = timer_q != '0;
  assign launch  = cfg_seq_enable && state == SEQ_IDLE;

  // EXIT CONDITIONS
  // Lock levels are ignored in a state's first clock, because the units clear them only in the
  // clock after a reacquire pulse.
  always_comb begin
    exit       = 1'b0;
    loss       = 1'b0;
    bounded    = 1'b1;
    last_clock = TIMER_W'(DD_BOUND - 1);
    unique case (state)
      SEQ_CD_SCAN: begin
        exit       = cdcomp_ctrl_scan_done;
        last_clock = TIMER_W'(CD_SCAN_BOUND - 1);
      end
      SEQ_TIMING: begin
        exit       = settled && timing_ctrl_locked;
        last_clock = TIMER_W'(TIMING_BOUND - 1);
      end
      SEQ_CMA: begin
        exit       = settled && seq_q.frame_search && frame_ctrl_detected;
        loss       = settled && !timing_ctrl_locked;
        last_clock = reinit_used_q ? TIMER_W'(REINIT_BOUND - 1) : TIMER_W'(CMA_BOUND - 1);
      end
      SEQ_FOE: begin
        exit       = frame_foe_coarse_valid;
        loss       = settled && !timing_ctrl_locked;
        last_clock = retried_q ? TIMER_W'(FOE_RETRY - 1) : TIMER_W'(FOE_BOUND - 1);
      end
      SEQ_FRAME: begin
        exit       = settled && frame_ctrl_locked;
        loss       = settled && !timing_ctrl_locked;
        last_clock = TIMER_W'(FRAME_BOUND - 1);
      end
      SEQ_DD: begin
        loss    = settled && !(timing_ctrl_locked && frame_ctrl_locked);
        bounded = 1'b0;
      end
      default: bounded = 1'b0;
    endcase
  end

  assign timeout  = bounded && timer_q == last_clock;

  // FOE RETRY
  // A first confirmation that misses sends kd_frame back to search, and a same-polarization
  // miss also reinitializes the Y row. The confirmation of the next pair comes two superframes
  // after the miss, so FOE restarts its time once per visit with FOE_RETRY for that wait,
  // instead of timing out and throwing the reinitialized taps away.
  assign miss     = state == SEQ_FOE && detected_q && !frame_ctrl_detected;
  assign complete = state == SEQ_DD && state_next == SEQ_DD && timer_q == TIMER_W'(DD_BOUND - 1);

  // REINIT
  // A reinitialized Y row has to converge before anything is taken from it, so the first reinit
  // of an attempt sends the sequencer back to CMA with its time restarted, and kd_frame returns
  // to SEARCH on the same pulse. A later one in the same attempt restarts only the convergence
  // test in CMA and is a loss elsewhere, which keeps every attempt within its bounds.
  assign reinit = adapt_ctrl_reinit && (state == SEQ_CMA || state == SEQ_FOE
                                        || state == SEQ_FRAME || state == SEQ_DD);

  // NEXT STATE
  // The REACQUIRE command clears the forced scan even against a timeout in the same clock.
  always_comb begin
    state_next     = state;
    reacquire_next = 1'b0;
    restart        = 1'b0;
    retry          = 1'b0;
    reconverge     = 1'b0;
    forced_next    = seq_q.scan_forced && !regs_reacquire;

    if (!cfg_seq_enable) begin
      state_next = SEQ_IDLE;
    end else if (state == SEQ_IDLE) begin
      restart = 1'b1;
    end else if (ingest_ctrl_los) begin
      state_next = SEQ_LOS_WAIT;
    end else if (state == SEQ_LOS_WAIT) begin
      reacquire_next = settled;
      restart        = settled;
    end else if (regs_reacquire) begin
      reacquire_next = 1'b1;
      restart        = 1'b1;
    end else if (loss) begin
      reacquire_next = 1'b1;
      state_next     = SEQ_TIMING;
    end else if (reinit && reinit_used_q && state != SEQ_CMA) begin
      reacquire_next = 1'b1;
      state_next     = SEQ_TIMING;
    end else if (reinit && !reinit_used_q) begin
      reconverge = 1'b1;
      state_next = SEQ_CMA;
    end else if (exit && !reinit) begin
      state_next = kd_seq_state_e'(state + 3'd1);
    end else if (miss && !retried_q) begin
      retry = 1'b1;
    end else if (timeout) begin
      reacquire_next = 1'b1;
      restart        = 1'b1;
      forced_next    = forced_next || !cfg_cd_scan_enable;
    end

    restart_state = (cfg_cd_scan_enable || forced_next) ? SEQ_CD_SCAN : SEQ_TIMING;
    if (restart) begin
      state_next = restart_state;
    end
  end

  // STATE TIME
  // A command pulse also restarts the time, so a return from LOS cannot pulse in the next clock.
  always_comb begin
    if (state_next != state || reacquire_next || regs_reacquire || retry || reconverge) begin
      timer_next = '0;
    end else if (timer_q != TIMER_MAX) begin
      timer_next = timer_q + 1'b1;
    end else begin
      timer_next = timer_q;
    end
  end

  // MANUAL SCAN START
  assign manual_scan_start = !cfg_seq_enable
                          && ((cfg_cd_scan_enable && !scan_enable_q) || (regs_reacquire && cfg_cd_scan_enable));

  // OUTPUTS
  // A command in the clock after a pulse joins that reacquisition instead of pulsing again, so
  // every pulse stays one clock long and is counted once. The launch from manual mode also
  // pulses, so the units leave the state they reached in manual mode, but it is not counted.
  assign counted_next = (reacquire_next || regs_reacquire) && !seq_q.reacquire;

  always_comb begin
    seq_next               = SEQ_RESET;
    seq_next.state         = state_next;
    seq_next.freeze        = ingest_ctrl_los;
    seq_next.reacquire     = (reacquire_next || regs_reacquire || launch) && !seq_q.reacquire;
    seq_next.counter_clear = regs_counter_clear;
    seq_next.scan_forced   = forced_next;
    seq_next.scan_start    = manual_scan_start;

    unique case (state_next)
      SEQ_CD_SCAN: begin
        seq_next.scan_start   = timer_next == '0;
        seq_next.timing_track = 1'b0;
        seq_next.adapt_run    = 1'b0;
        seq_next.foe_track    = 1'b0;
        seq_next.frame_search = 1'b0;
      end
      SEQ_TIMING, SEQ_LOS_WAIT: begin
        seq_next.adapt_run    = 1'b0;
        seq_next.foe_track    = 1'b0;
        seq_next.frame_search = 1'b0;
      end
      // Training detection opens only once the convergence test has passed, so the coarse
      // offset and the lock are taken from outputs that carry one polarization each. A visit
      // without a pass ends on its bound. CMA holds its taps while kd_adapt picks the start
      // spike, which a visit after a reinit leaves as it is.
      SEQ_CMA: begin
        seq_next.start_pick   = !rerun && timer_next < TIMER_W'(PICK_END);
        seq_next.start_load   = !rerun && timer_next == TIMER_W'(LOAD_AT);
        seq_next.adapt_run    = rerun || timer_next >= TIMER_W'(RUN_FROM);
        seq_next.foe_track    = 1'b0;
        seq_next.frame_search = !reinit && converge_seq_done;
      end
      SEQ_FOE: begin
        seq_next.foe_track = 1'b0;
      end
      SEQ_DD: begin
        if (timer_next >= TIMER_W'(PILOT_END)) begin
          seq_next.adapt_mode = ADAPT_DD;
        end else if (cfg_mode_16qam && timer_next < TIMER_W'(RDE_END)) begin
          seq_next.adapt_mode = ADAPT_RDE;
        end else begin
          seq_next.adapt_mode = ADAPT_PILOT;
        end
      end
      default: ;
    endcase
  end

  assign acquired_next = state_next == SEQ_DD && (acquired_q || complete);
  assign retried_next = state_next == SEQ_FOE && (retried_q || retry);

  // ACQUISITION SPAN
  // A reinit after a completed acquisition starts a new one, with no reacquire pulse.
  assign attempt = state_next != SEQ_IDLE && (state == SEQ_IDLE || reacquire_next || regs_reacquire
                                              || (reconverge && !acquiring_q));
  assign reinit_used_next = state_next != SEQ_IDLE
      && (reconverge || (reinit_used_q && !attempt && !complete));
  assign rerun = reinit_used_next;
  assign times_clear = attempt;
  assign total_clear = attempt && !acquiring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q         <= SEQ_RESET;
      timer_q       <= '0;
      acquired_q    <= 1'b0;
      counted_q     <= 1'b0;
      acquiring_q   <= 1'b0;
      scan_enable_q <= 1'b0;
      detected_q    <= 1'b0;
      retried_q     <= 1'b0;
      reinit_used_q <= 1'b0;
    end else begin
      seq_q         <= seq_next;
      timer_q       <= timer_next;
      acquired_q    <= acquired_next;
      counted_q     <= counted_next;
      acquiring_q   <= state_next != SEQ_IDLE && (attempt || (acquiring_q && !complete));
      scan_enable_q <= cfg_cd_scan_enable;
      detected_q    <= frame_ctrl_detected;
      retried_q     <= retried_next;
      reinit_used_q <= reinit_used_next;
    end
  end

  assign ctrl_all_seq  = seq_q;
  assign seq_reacquire = counted_q;
  assign seq_acquired  = acquired_q;

  // STATE TIMES
  // The times are kept here and not in a module of their own, because their clear comes from
  // the next-state logic and would otherwise cross a module boundary untimed. No saturation is
  // needed, because the bounds keep every state below 2**ACQ_TIME_W clocks.
  for (genvar index = 0; index < NUM_ACQ_STATES; index++) begin : g_state_time
    logic counting;

    assign counting = acquiring_q && state == kd_seq_state_e'(3'(SEQ_CD_SCAN) + 3'(index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acq_state_times[index] <= '0;
      end else if (times_clear) begin
        acq_state_times[index] <= '0;
      end else if (counting) begin
        acq_state_times[index] <= acq_state_times[index] + 1'b1;
      end
    end
  end

  // TOTAL TIME
  // Saturating, with the clear winning over the count of its clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_total <= '0;
    end else if (total_clear) begin
      acq_total <= '0;
    end else if (acquiring_q && acq_total != '1) begin
      acq_total <= acq_total + 1'b1;
    end
  end

endmodule
