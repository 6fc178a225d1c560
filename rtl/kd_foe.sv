// Frequency offset NCO with its tracking loop, and symbol derotation.
module kd_foe
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t     [ NPOL-1:0][P-1:0] mimo_foe_data,
    input kd_sb_t                         mimo_foe_sb,
    // verilator lint_off UNUSEDSIGNAL
    // Only the FOE fields, FOE_TRACK_ENABLE and three sequencer bits are used here.
    input kd_cfg_t                        ctrl_all_cfg,
    input kd_seq_t                        ctrl_all_seq,
    // verilator lint_on UNUSEDSIGNAL
    input logic signed [NCO_W-1:0]        frame_foe_coarse_inc,
    input logic                           frame_foe_coarse_valid,

    output kd_sym_t     [ NPOL-1:0][P-1:0] foe_cpr_data,
    output kd_sb_t                         foe_cpr_sb,
    output logic        [NCO_W-1:0]        foe_adapt_phase,
    output logic signed [NCO_W-1:0]        foe_adapt_inc,
    output logic signed [NCO_W-1:0]        foe_ctrl_inc,
    output logic                           foe_ctrl_sat
);

  localparam int INDEX_W = 10;  // table phase, 2*pi = 1024
  localparam int QUADRANT_W = 2;
  localparam int TABLE_W = 12;
  localparam int STAGES = FOE_DEPTH;
  localparam int FRACTION_W = 16;  // loop integrator fraction
  localparam int FREQ_W = NCO_W + FRACTION_W;
  localparam int ERROR_W = NCO_W - 2;
  localparam int RATE_FRACTION = 32;  // sweep integrator fraction
  localparam int RATE_W = 48;
  localparam int RATE_STEP_W = ERROR_W + RATE_FRACTION;
  localparam int BLANK = 24;  // clocks from a load to the first estimate that contains it
  localparam int BLANK_W = $clog2(BLANK + 1);

  typedef logic [NCO_W-1:0] phase_t;
  typedef logic signed [TABLE_W:0] difference_t;
  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic signed [NCO_W-1:0] increment_t;
  typedef logic signed [RATE_W-1:0] rate_t;

  typedef struct packed {
    increment_t inc;
    logic       track;
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
  } foe_cfg_t;

  localparam foe_cfg_t FOE_CFG_RESET = '{
      inc: '0,
      track: 1'b0,
      kp_shift: FOE_KP_SHIFT_RESET,
      ki_shift: FOE_KI_SHIFT_RESET
  };

  // SIDEBAND, PHASE AND INCREMENT
  kd_sb_t   [STAGES-1:0] foe_sb_q;
  phase_t   [STAGES-2:0] foe_phase_q;  // stages 2 to 6
  phase_t   [STAGES-2:0] foe_inc_q;
  phase_t                nco_phase;  // phase of lane 0 of the word in stage 1
  phase_t                nco_inc;  // increment of the word in stage 1

  // ACTIVE CONFIGURATION
  foe_cfg_t              cfg_active;
  foe_cfg_t              cfg_next;

  always_comb begin
    cfg_next = cfg_active;
    if (mimo_foe_sb.commit) begin
      cfg_next.inc      = ctrl_all_cfg.foe_inc;
      cfg_next.track    = ctrl_all_cfg.foe_track_enable;
      cfg_next.kp_shift = ctrl_all_cfg.foe_kp_shift;
      cfg_next.ki_shift = ctrl_all_cfg.foe_ki_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active <= FOE_CFG_RESET;
    end else begin
      cfg_active <= cfg_next;
    end
  end

  // FREQUENCY LOOP
  logic signed [ERROR_W-1:0] detect_error;
  logic                      detect_valid;
  freq_t                     loop_freq;  // NCO steps, FRACTION_W fraction bits
  rate_t                     loop_rate;  // NCO steps per update, RATE_FRACTION fraction bits
  increment_t                loop_prop;
  logic        [BLANK_W-1:0] loop_blank;
  logic                      loop_load;
  logic                      loop_update;
  freq_t                     freq_step;
  freq_t                     freq_sum;
  rate_t                     rate_sum;
  logic signed [    NCO_W:0] inc_sum;

  assign loop_load = !cfg_next.track || ctrl_all_seq.reacquire || frame_foe_coarse_valid;
  assign loop_update = detect_valid && loop_blank == '0 && ctrl_all_seq.foe_track &&
      !ctrl_all_seq.freeze;

  // Sums are formed with guard bits and then clipped to the register, so they never wrap.
  localparam int SUM_W = RATE_STEP_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t clip(input sum_t value, input int width);
    sum_t high;
    sum_t low;
    high = (sum_t'(1) <<< (width - 1)) - sum_t'(1);
    low  = -(sum_t'(1) <<< (width - 1));
    if (value > high) begin
      return high;
    end else if (value < low) begin
      return low;
    end
    return value;
  endfunction

  // FREQUENCY AND SWEEP INTEGRATORS
  // The sweep gain is the square of the frequency gain over two, which gives a damping of 0.707
  // at every KI_SHIFT, so a linear sweep is followed without a standing lag.
  always_comb begin
    logic [5:0] rate_shift;
    freq_step = freq_t'(($signed(FREQ_W'(detect_error)) <<< FRACTION_W) >>> cfg_active.ki_shift);
    freq_sum = freq_t'(clip(sum_t'(loop_freq) + sum_t'(freq_step) +
                            (sum_t'(loop_rate) >>> (RATE_FRACTION - FRACTION_W)), FREQ_W));

    rate_shift = 6'(RATE_FRACTION - 1) - {1'b0, cfg_active.ki_shift, 1'b0};
    rate_sum = rate_t'(clip(sum_t'(loop_rate) + (sum_t'(detect_error) <<< rate_shift), RATE_W));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_freq  <= '0;
      loop_rate  <= '0;
      loop_prop  <= '0;
      loop_blank <= '0;
    end else if (loop_load) begin
      loop_freq <= (!cfg_next.track || ctrl_all_seq.reacquire) ?
          freq_t'(cfg_next.inc) <<< FRACTION_W : freq_t'(frame_foe_coarse_inc) <<< FRACTION_W;
      loop_rate <= '0;
      loop_prop <= '0;
      loop_blank <= BLANK_W'(BLANK);
    end else if (loop_blank != '0) begin
      loop_blank <= loop_blank - 1'b1;
    end else if (loop_update) begin
      loop_freq <= freq_sum;
      loop_rate <= rate_sum;
      loop_prop <= increment_t'(detect_error) >>> cfg_active.kp_shift;
    end
  end

  // INCREMENT IN USE
  assign inc_sum = (NCO_W + 1)'(loop_freq >>> FRACTION_W) + (NCO_W + 1)'(loop_prop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_inc <= '0;
    end else if (!cfg_next.track) begin
      nco_inc <= cfg_next.inc;
    end else if (inc_sum > (NCO_W + 1)'(2 ** (NCO_W - 1) - 1)) begin
      nco_inc <= phase_t'(2 ** (NCO_W - 1) - 1);
    end else if (inc_sum < -(NCO_W + 1)'(2 ** (NCO_W - 1))) begin
      nco_inc <= phase_t'(2 ** (NCO_W - 1));
    end else begin
      nco_inc <= phase_t'(inc_sum);
    end
  end

  // NCO
  // The NCO turns on every word, valid or not, because the carrier keeps turning.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase <= '0;
    end else begin
      nco_phase <= nco_phase + (nco_inc << $clog2(P));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_sb_q    <= '0;
      foe_phase_q <= '0;
      foe_inc_q   <= '0;
    end else begin
      foe_sb_q    <= {foe_sb_q[STAGES-2:0], mimo_foe_sb};
      foe_phase_q <= {foe_phase_q[STAGES-3:0], nco_phase};
      foe_inc_q   <= {foe_inc_q[STAGES-3:0], nco_inc};
    end
  end

  assign foe_cpr_sb      = foe_sb_q[STAGES-1];
  assign foe_adapt_phase = foe_phase_q[STAGES-2];
  assign foe_adapt_inc   = foe_inc_q[STAGES-2];
  assign foe_ctrl_inc    = foe_inc_q[STAGES-2];

  // LANE OFFSETS
  // The lane number is a constant, so this folds to at most four shifted terms.
  function automatic phase_t lane_offset(input phase_t increment, input int lane);
    phase_t total = '0;
    int     rest = lane;
    for (int digit = 0; digit <= $clog2(P); digit++) begin
      if (rest % 4 == 3) begin
        total = total - (increment << digit);
        rest  = rest + 1;
      end else if (rest % 2 == 1) begin
        total = total + (increment << digit);
        rest  = rest - 1;
      end
      rest = rest / 2;
    end
    return total;
  endfunction

  // STAGE 2: WORD PHASE AND LANE OFFSETS
  // Register the lane offsets here, so the lane slice takes them from a flop. Their sums would
  // otherwise use most of the clock before the slice boundary.
  phase_t         foe_base_s2;
  phase_t [P-1:0] foe_offset_s2;

  always_ff @(posedge clk) begin
    foe_base_s2 <= nco_phase + phase_t'(1 << (NCO_W - INDEX_W - 1));
    for (int lane = 0; lane < P; lane++) begin
      foe_offset_s2[lane] <= lane_offset(nco_inc, lane);
    end
  end

  // LANE AND SYMBOL SLICES
  logic [NPOL-1:0][P-1:0] foe_sat_s5;

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    logic        [   TABLE_W-1:0] cos_s4;
    logic        [   TABLE_W-1:0] cos_sin_s4;
    difference_t                  cos_less_sin_s4;
    logic        [QUADRANT_W-1:0] quadrant_s4;

    kd_foe_phase u_phase (
        .clk                  (clk),
        .phase_base_s2        (foe_base_s2),
        .phase_offset_s2      (foe_offset_s2[lane]),
        .phase_cos_s4         (cos_s4),
        .phase_cos_sin_s4     (cos_sin_s4),
        .phase_cos_less_sin_s4(cos_less_sin_s4),
        .phase_quadrant_s4    (quadrant_s4)
    );

    for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
      kd_foe_rotate u_rotate (
          .clk                   (clk),
          .rotate_symbol_s0      (mimo_foe_data[pol][lane]),
          .rotate_cos_s4         (cos_s4),
          .rotate_cos_sin_s4     (cos_sin_s4),
          .rotate_cos_less_sin_s4(cos_less_sin_s4),
          .rotate_quadrant_s4    (quadrant_s4),
          .rotate_symbol_s6      (foe_cpr_data[pol][lane]),
          .rotate_sat_s5         (foe_sat_s5[pol][lane])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_ctrl_sat <= 1'b0;
    end else begin
      foe_ctrl_sat <= foe_sb_q[STAGES-2].valid && (|foe_sat_s5);
    end
  end

  // ESTIMATOR
  kd_foe_detect u_detect (
      .clk             (clk),
      .rst_n           (rst_n),
      .detect_symbol_e0(foe_cpr_data),
      .detect_clean_e0 (foe_cpr_sb.clean),
      .detect_error_e17(detect_error),
      .detect_valid_e17(detect_valid)
  );

endmodule
