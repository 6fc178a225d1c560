// Second-order timing loop, lock indicator and the fine phase of the interpolator.
module kd_timing_loop
  import kd_pkg::*;
  import kd_timing_ted_pkg::*;
#(
    parameter int WEIGHT_W = 12
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic signed [        15:0]               ted_loop_error,
    input  logic                                     ted_loop_valid,
    input  logic signed [   COG_W-1:0]               adapt_loop_cog,
    input  logic                                     loop_run,
    input  logic        [         3:0]               loop_kp_shift,
    input  logic        [         3:0]               loop_ki_shift,
    input  logic                                     loop_freeze,
    input  logic                                     loop_reacquire,
    input  logic                                     loop_new_set,      // last mixed window
    output logic signed [CLKCTL_W-1:0]               loop_out_clkctl,
    output logic                                     loop_out_locked,
    output logic        [         3:0][WEIGHT_W-1:0] loop_farrow_weight,
    output logic                                     loop_farrow_back,
    output logic                                     loop_out_sat
);

  // SIZES
  localparam int P_NORM = $clog2(128 / P);  // gains keep the same loop dynamics at every P
  localparam int TURN_W = 3;
  localparam int TURN_MAX = 3;
  localparam int UNWRAP_W = 16 + TURN_W;
  localparam int ERR_W = UNWRAP_W + 1;
  localparam int ACC_FRAC = 22;
  localparam int ACC_W = CLKCTL_W + ACC_FRAC;
  localparam int PROP_W = ERR_W + ACC_FRAC + 3;
  localparam int SUM_W = PROP_W + 1;
  localparam int SMOOTH_SHIFT = 5;
  localparam int SMOOTH_W = ERR_W + SMOOTH_SHIFT;
  localparam int LOCK_SHIFT = 5;  // lock filter of 32 updates while unlocked
  localparam int HOLD_SHIFT = 4 + $clog2(TED_WINDOW);  // 16 detector windows while locked
  localparam int LOCK_W = ERR_W + HOLD_SHIFT;
  localparam int LOCK_THRESHOLD = 6554;  // 0.1 of a T/2 sample
  localparam int LOCK_WORDS = 32;
  localparam int COUNT_W = $clog2(LOCK_WORDS) + 1;
  localparam int PHASE_ONE = 1024;  // fine phase, 2**-10 of a T/2 sample
  localparam int FINE_W = 12;

  // LOOP ACTION
  // Restart wins over freeze, freeze over stop, and only an update moves the unwrap state. A new
  // CD set restarts an unlocked loop only, and the lock test is made here rather than in the
  // parent so that no path runs from a port of the loop to another.
  logic loop_locked;
  logic loop_restart;
  logic loop_stop;
  logic loop_clear_lock;
  logic loop_offer;
  logic loop_update;
  logic loop_update_l1;
  logic loop_filter;
  logic loop_turn_limit;
  logic loop_tracking;
  logic loop_count_turns;

  assign loop_restart    = loop_reacquire | (loop_new_set & ~loop_locked);
  assign loop_stop       = ~loop_restart & ~loop_freeze & ~loop_run;
  assign loop_clear_lock = loop_restart | loop_stop;
  assign loop_offer      = ~loop_restart & ~loop_freeze & loop_run & ted_loop_valid;
  assign loop_update     = loop_offer & ~loop_turn_limit;

  // An update taken in the clock before completes its filter writes unless that clock is a
  // restart or a stop, which win.
  assign loop_filter = loop_update_l1 & ~loop_clear_lock;

  // L1 UNWRAP AND COMBINED ERROR
  // A wrap is counted only from the outer quarter on one side to the outer quarter on the other,
  // and only until the first lock after a restart or a stop. At low SNR single words land near
  // +/-1/2 T/2, and counting their wraps after a loss of lock in tracking walks the count and
  // pulls the loop onto the next lock point, one T/2 sample away. Unlocked, a word that would
  // take the count past its limit is dropped, because before the CD is right the error is noise
  // and its wraps walk the count outwards.
  logic signed [        15:0] loop_prev_error;
  logic signed [  TURN_W-1:0] loop_turns;
  logic signed [  TURN_W-1:0] loop_turns_next;
  logic signed [UNWRAP_W-1:0] loop_unwrapped;
  logic signed [   ERR_W-1:0] loop_error_l1;
  logic                       loop_wrap_up;
  logic                       loop_wrap_down;

  assign loop_wrap_up   = (loop_prev_error > 16'sd16384) && (ted_loop_error < -16'sd16384);
  assign loop_wrap_down = (loop_prev_error < -16'sd16384) && (ted_loop_error > 16'sd16384);

  assign loop_count_turns = ~loop_locked & ~loop_tracking;
  assign loop_turn_limit  = loop_count_turns
      & ((loop_wrap_up & (loop_turns == TURN_W'(TURN_MAX)))
         | (loop_wrap_down & (loop_turns == -TURN_W'(TURN_MAX))));

  always_comb begin
    loop_turns_next = loop_turns;
    if (loop_count_turns && loop_wrap_up) begin
      loop_turns_next = loop_turns + 1'b1;
    end else if (loop_count_turns && loop_wrap_down) begin
      loop_turns_next = loop_turns - 1'b1;
    end
    loop_unwrapped = {loop_turns_next, 16'b0} + UNWRAP_W'(ted_loop_error);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_prev_error <= '0;
      loop_turns      <= '0;
      loop_error_l1   <= '0;
      loop_update_l1  <= 1'b0;
    end else begin
      loop_update_l1 <= loop_update;

      if (loop_restart) begin
        loop_prev_error <= '0;
      end else if (loop_update) begin
        loop_prev_error <= ted_loop_error;
      end

      if (loop_clear_lock) begin
        loop_turns <= '0;
      end else if (loop_update) begin
        loop_turns <= loop_turns_next;
      end

      if (loop_update) begin
        loop_error_l1 <= ERR_W'(loop_unwrapped) + ERR_W'(adapt_loop_cog);
      end
    end
  end

  // L2 INTEGRAL AND PROPORTIONAL PATHS
  logic signed [ ACC_W-1:0] loop_acc;
  logic signed [ ACC_W+1:0] loop_acc_next;
  logic signed [PROP_W-1:0] loop_prop_l2;
  logic                     loop_acc_sat;

  localparam logic signed [ACC_W+1:0] ACC_MAX = (ACC_W + 2)'(signed'({1'b0, {(ACC_W - 1) {1'b1}}}));

  always_comb begin
    loop_acc_next = (ACC_W + 2)'(loop_acc)
        + (ACC_W + 2)'((ACC_W + 2)'(loop_error_l1) <<< (16 + P_NORM - int'(loop_ki_shift)));
    loop_acc_sat = 1'b0;
    if (loop_acc_next > ACC_MAX) begin
      loop_acc_next = ACC_MAX;
      loop_acc_sat  = 1'b1;
    end else if (loop_acc_next < -ACC_MAX) begin
      loop_acc_next = -ACC_MAX;
      loop_acc_sat  = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_acc     <= '0;
      loop_prop_l2 <= '0;
    end else if (loop_restart) begin
      loop_acc     <= '0;
      loop_prop_l2 <= '0;
    end else if (loop_filter) begin
      loop_acc     <= ACC_W'(loop_acc_next);
      loop_prop_l2 <= PROP_W'(loop_error_l1) <<< (ACC_FRAC + P_NORM - int'(loop_kp_shift));
    end
  end

  // L3 CONTROL WORD
  logic signed [SUM_W-1:0] loop_sum;
  logic signed [SUM_W-1:0] loop_word;
  logic                    loop_word_sat;

  always_comb begin
    loop_sum      = SUM_W'(loop_acc) + SUM_W'(loop_prop_l2) + SUM_W'(1 << (ACC_FRAC - 1));
    loop_word     = loop_sum >>> ACC_FRAC;
    loop_word_sat = 1'b0;
    if (loop_word > SUM_W'(2 ** (CLKCTL_W - 1) - 1)) begin
      loop_word     = SUM_W'(2 ** (CLKCTL_W - 1) - 1);
      loop_word_sat = 1'b1;
    end else if (loop_word < -SUM_W'(2 ** (CLKCTL_W - 1))) begin
      loop_word     = -SUM_W'(2 ** (CLKCTL_W - 1));
      loop_word_sat = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_out_clkctl <= '0;
    end else begin
      loop_out_clkctl <= CLKCTL_W'(loop_word);
    end
  end

  // LOCK INDICATOR
  // The filter moves one clock after the update and is judged one clock later still. Lock needs
  // LOCK_WORDS judgements in a row under the threshold and is lost only at twice the threshold,
  // so noise at the threshold does not toggle it.
  // Successive detector words share all but one block of their window, so once locked the filter
  // lengthens to 16 windows, which holds the noise of its level the same at every P. The filter
  // keeps HOLD_SHIFT fraction bits, so its level carries across the change of length.
  logic [ LOCK_W-1:0] loop_lock_filter;
  logic [ LOCK_W-1:0] loop_lock_level;
  logic [ LOCK_W-1:0] loop_lock_decay;
  logic [ LOCK_W-1:0] loop_lock_step;
  logic [  ERR_W-1:0] loop_error_abs;
  logic [COUNT_W-1:0] loop_lock_count;
  logic               loop_judge_l2;

  assign loop_error_abs  = loop_error_l1[ERR_W-1] ? ERR_W'(-loop_error_l1) : ERR_W'(loop_error_l1);
  assign loop_lock_level = loop_lock_filter >> HOLD_SHIFT;
  assign loop_lock_decay = loop_locked ? loop_lock_filter >> HOLD_SHIFT
                                       : loop_lock_filter >> LOCK_SHIFT;
  assign loop_lock_step  = loop_locked ? LOCK_W'(loop_error_abs)
                                       : LOCK_W'(loop_error_abs) << (HOLD_SHIFT - LOCK_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_judge_l2 <= 1'b0;
    end else begin
      loop_judge_l2 <= loop_update_l1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_lock_filter <= '1;
    end else if (loop_clear_lock) begin
      loop_lock_filter <= '1;
    end else if (loop_filter) begin
      loop_lock_filter <= loop_lock_filter - loop_lock_decay + loop_lock_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_lock_count <= '0;
      loop_locked     <= 1'b0;
    end else if (loop_clear_lock) begin
      loop_lock_count <= '0;
      loop_locked     <= 1'b0;
    end else if (loop_judge_l2) begin
      if (loop_lock_level >= LOCK_W'(LOCK_THRESHOLD)) begin
        loop_lock_count <= '0;
      end else if (loop_lock_count != COUNT_W'(LOCK_WORDS)) begin
        loop_lock_count <= loop_lock_count + 1'b1;
      end
      if (loop_lock_level >= LOCK_W'(2 * LOCK_THRESHOLD)) begin
        loop_locked <= 1'b0;
      end else if (loop_lock_level < LOCK_W'(LOCK_THRESHOLD)
                   && loop_lock_count >= COUNT_W'(LOCK_WORDS - 1)) begin
        loop_locked <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_tracking <= 1'b0;
    end else if (loop_clear_lock) begin
      loop_tracking <= 1'b0;
    end else if (loop_locked) begin
      loop_tracking <= 1'b1;
    end
  end

  assign loop_out_locked = loop_locked;

  // SMOOTHED FINE PHASE
  logic signed [SMOOTH_W-1:0] loop_smooth;
  logic signed [ERR_W-1:0]    loop_smooth_error;
  logic signed [ERR_W-1:0]    loop_phase_neg;
  logic signed [FINE_W-1:0]  loop_phase;

  assign loop_smooth_error = ERR_W'(loop_smooth >>> SMOOTH_SHIFT);
  assign loop_phase_neg    = -(loop_smooth_error >>> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_smooth <= '0;
    end else if (loop_restart) begin
      loop_smooth <= '0;
    end else if (loop_filter) begin
      loop_smooth <= loop_smooth - SMOOTH_W'(loop_smooth_error) + SMOOTH_W'(loop_error_l1);
    end
  end

  // The clamped phase goes to the first weight stage without a register of its own, because the
  // last register of the weight pipeline sits in each interpolator.
  always_comb begin
    if (loop_phase_neg > ERR_W'(PHASE_ONE / 2)) begin
      loop_phase = FINE_W'(PHASE_ONE / 2);
    end else if (loop_phase_neg < -ERR_W'(PHASE_ONE / 2)) begin
      loop_phase = -FINE_W'(PHASE_ONE / 2);
    end else begin
      loop_phase = FINE_W'(loop_phase_neg);
    end
  end

  // CUBIC WEIGHTS
  kd_timing_weights #(
      .WEIGHT_W(WEIGHT_W),
      .PHASE_W (FINE_W)
  ) u_weights (
      .clk             (clk),
      .rst_n           (rst_n),
      .weights_phase   (loop_phase),
      .weights_out     (loop_farrow_weight),
      .weights_out_back(loop_farrow_back)
  );

  // SATURATION EVENTS
  // Registered so that no path runs from the loop controls to the port, which puts the loop's
  // events one clock behind the clamps that cause them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_out_sat <= 1'b0;
    end else begin
      loop_out_sat <= (loop_filter & loop_acc_sat) | loop_word_sat;
    end
  end

endmodule
