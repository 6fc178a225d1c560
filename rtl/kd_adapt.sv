// Adaptive equalizer update: block errors, gradient, tap accumulators, COG steer and reinit.
module kd_adapt
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  kd_smp_t     [  NPOL-1:0][    T2-1:0]           timing_adapt_data,
    // The start measure reads only the valid and clean bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kd_sb_t                                         timing_adapt_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kd_sym_t     [  NPOL-1:0][     P-1:0]           mimo_adapt_data,
    // Tag is for latency checks only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kd_sb_t                                         mimo_adapt_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ NCO_W-1:0]                       foe_adapt_phase,
    input  logic signed [ NCO_W-1:0]                       foe_adapt_inc,
    input  kd_phase_t   [  NPOL-1:0][NBLOCK-1:0]           cpr_adapt_phase,
    input  logic        [NBLOCK-1:0]                       cpr_adapt_phase_valid,
    input  logic                                           frame_adapt_same_pol,
    input  logic        [  NPOL-1:0][       2:0]           frame_adapt_align,
    input  logic        [       1:0]                       frame_adapt_ref_map,
    // The unit reads only its own fields of the configuration and the sequencer word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kd_cfg_t                                        ctrl_all_cfg,
    input  kd_seq_t                                        ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           ctrl_adapt_tap_write,
    input  logic        [       5:0]                       ctrl_adapt_tap_addr,
    input  kd_tap_t                                        ctrl_adapt_tap_wdata,
    input  logic                                           ctrl_adapt_tap_load,
    output kd_tap_t                                        adapt_ctrl_tap_rdata,
    output kd_tap_t     [  NPOL-1:0][  NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    output logic                                           adapt_mimo_taps_load,
    output logic signed [ COG_W-1:0]                       adapt_timing_cog,
    output logic                                           adapt_ctrl_reinit,
    output logic                                           adapt_ctrl_sat
);

  localparam int HOLDOFF = 32;
  localparam int HOLDOFF_W = $clog2(HOLDOFF + 1);

  // ACTIVE CONFIGURATION
  // Loaded with the commit marker at the MIMO output, so the marked word is the first to use it.
  typedef struct packed {
    logic adapt_enable;
    logic qam16;
    logic [SHIFT_W-1:0] mu_cma;
    logic [SHIFT_W-1:0] mu_cma_track;
    logic [SHIFT_W-1:0] mu_rde;
    logic [SHIFT_W-1:0] mu_pilot;
    logic [SHIFT_W-1:0] mu_dd;
    logic [SHIFT_W-1:0] leak_shift;
    logic [SHIFT_W-1:0] cog_shift;
    logic [SHIFT_W-1:0] rate_shift;
    logic [SHIFT_W-1:0] rate_leak;
    kd_adapt_mode_e force_mode;
    logic force_mode_enable;
  } active_cfg_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic active_cfg_t pick_fields(kd_cfg_t cfg);
    active_cfg_t fields;
    fields.adapt_enable      = cfg.adapt_enable;
    fields.qam16             = cfg.mode_16qam;
    fields.mu_cma            = cfg.adapt_mu_cma;
    fields.mu_cma_track      = cfg.adapt_mu_cma_track;
    fields.mu_rde            = cfg.adapt_mu_rde;
    fields.mu_pilot          = cfg.adapt_mu_pilot;
    fields.mu_dd             = cfg.adapt_mu_dd;
    fields.leak_shift        = cfg.adapt_leak_shift;
    fields.cog_shift         = cfg.adapt_cog_shift;
    fields.rate_shift        = cfg.adapt_rate_shift;
    fields.rate_leak         = cfg.adapt_rate_leak;
    fields.force_mode        = cfg.adapt_force_mode;
    fields.force_mode_enable = cfg.adapt_force;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  active_cfg_t active_q;
  active_cfg_t word_cfg;

  assign word_cfg = mimo_adapt_sb.commit ? pick_fields(ctrl_all_cfg) : active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= pick_fields(kd_regs_pkg::CFG_RESET);
    end else begin
      active_q <= word_cfg;
    end
  end

  // BLOCK INDEX
  logic [BLOCK_W-1:0] block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
    end else if (NBLOCK > 1) begin
      block_q <= block_q + 1'b1;
    end
  end

  // INPUT WINDOW
  kd_smp_t [NPOL-1:0][WINDOW-1:0] window_s37;

  kd_adapt_window u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .timing_adapt_data(timing_adapt_data),
      .block_s0         (block_q),
      .window_s37       (window_s37)
  );

  // ALIGNER SETTINGS
  // Sampled four clocks before the word leaves kd_mimo, clamped as kd_mimo clamps them.
  logic signed [ALIGN_W-1:0] align_q[STAGE_ALIGN+1:STAGE_ERROR][NPOL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_q <= '{default: '{default: '0}};
    end else begin
      for (int pol = 0; pol < NPOL; pol++) begin
        if ($signed(frame_adapt_align[pol]) > ALIGN_W'(ALIGN_MAX)) begin
          align_q[STAGE_ALIGN+1][pol] <= ALIGN_W'(ALIGN_MAX);
        end else if ($signed(frame_adapt_align[pol]) < ALIGN_W'(-ALIGN_MAX)) begin
          align_q[STAGE_ALIGN+1][pol] <= ALIGN_W'(-ALIGN_MAX);
        end else begin
          align_q[STAGE_ALIGN+1][pol] <= $signed(frame_adapt_align[pol]);
        end
      end
      for (int stage = STAGE_ALIGN + 2; stage <= STAGE_ERROR; stage++) begin
        align_q[stage] <= align_q[stage-1];
      end
    end
  end

  // WORD CONTROL AT THE MIMO OUTPUT
  kd_adapt_mode_e mode_s9;
  logic [SHIFT_W-1:0] mu_s9;
  logic [BLOCK_W-1:0] block_s9;
  logic run_s9;
  logic running;
  logic cma_geared;

  assign mode_s9 = word_cfg.force_mode_enable ? word_cfg.force_mode : ctrl_all_seq.adapt_mode;
  assign block_s9 = (NBLOCK > 1) ? block_q - BLOCK_W'(STAGE_MIMO) : '0;
  assign running = ctrl_all_seq.adapt_run && !ctrl_all_seq.freeze;
  assign run_s9 = mimo_adapt_sb.valid && mimo_adapt_sb.clean && word_cfg.adapt_enable && running
      && !ctrl_all_seq.reacquire && (mode_s9 != ADAPT_PILOT || mimo_adapt_sb.pos_valid);

  always_comb begin
    case (mode_s9)
      ADAPT_CMA:   mu_s9 = cma_geared ? word_cfg.mu_cma_track : word_cfg.mu_cma;
      ADAPT_RDE:   mu_s9 = word_cfg.mu_rde;
      ADAPT_PILOT: mu_s9 = word_cfg.mu_pilot;
      default:     mu_s9 = word_cfg.mu_dd;
    endcase
  end

  // RATE OF THE WORD
  // CMA before the gear shift carries a rate tied to MU_CMA, which speeds the slow modes of
  // the blind start without raising the step of the fast ones past the 44-clock loop bound.
  logic [SHIFT_W-1:0] rate_s9;
  logic [SHIFT_W-1:0] rate_leak_s9;
  logic [SHIFT_W:0] cma_rate;

  assign cma_rate = (SHIFT_W + 1)'(word_cfg.mu_cma) + (SHIFT_W + 1)'(CMA_RATE_OFFSET);

  always_comb begin
    rate_leak_s9 = word_cfg.rate_leak;
    case (mode_s9)
      ADAPT_PILOT, ADAPT_DD: rate_s9 = word_cfg.rate_shift;
      ADAPT_CMA: begin
        rate_s9 = (cma_geared || cma_rate[SHIFT_W]) ? '0 : cma_rate[SHIFT_W-1:0];
        rate_leak_s9 = SHIFT_W'(CMA_RATE_LEAK);
      end
      default: rate_s9 = '0;
    endcase
  end

  // A reacquire drops every word in flight, so no old gradient lands on the reloaded set.
  kd_adapt_ctl_t ctl_q[STAGE_MIMO+1:STAGE_UPDATE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = STAGE_MIMO + 1; stage <= STAGE_UPDATE; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else begin
      ctl_q[STAGE_MIMO+1] <= '{
          run: run_s9,
          mode: mode_s9,
          qam16: word_cfg.qam16,
          mu: mu_s9,
          leak: word_cfg.leak_shift,
          rate: rate_s9,
          rate_leak: rate_leak_s9,
          block: block_s9
      };
      for (int stage = STAGE_MIMO + 2; stage <= STAGE_UPDATE; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
      if (ctl_q[STAGE_CPR].mode == ADAPT_PILOT || ctl_q[STAGE_CPR].mode == ADAPT_DD) begin
        ctl_q[STAGE_CPR+1].run <= ctl_q[STAGE_CPR].run
            && cpr_adapt_phase_valid[ctl_q[STAGE_CPR].block];
      end
      if (ctrl_all_seq.reacquire) begin
        for (int stage = STAGE_MIMO + 1; stage <= STAGE_UPDATE; stage++) begin
          ctl_q[stage].run <= 1'b0;
        end
      end
    end
  end

  // BLOCK SYMBOLS
  kd_sym_t [NPOL-1:0][BLOCK-1:0] symbol_s9;
  kd_sym_t [NPOL-1:0][BLOCK-1:0] symbol_s10;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar lane = 0; lane < BLOCK; lane++) begin : g_lane
      kd_adapt_block_pick #(
          .WIDTH  ($bits(kd_sym_t)),
          .LENGTH (P),
          .SPACING(BLOCK),
          .FIRST  (lane)
      ) u_pick (
          .source(mimo_adapt_data[pol]),
          .block (block_s9),
          .picked(symbol_s9[pol][lane])
      );
    end
  end

  always_ff @(posedge clk) begin
    symbol_s10 <= symbol_s9;
  end

  // KNOWN SYMBOLS
  kd_known_t [NPOL-1:0][BLOCK-1:0] known_s11;

  kd_adapt_known u_known (
      .clk         (clk),
      .rst_n       (rst_n),
      .pos_s9      (mimo_adapt_sb.pos),
      .pos_valid_s9(mimo_adapt_sb.pos_valid),
      .block_s9    (block_s9),
      .ref_map_s9  (frame_adapt_ref_map),
      .known_s11   (known_s11)
  );

  // ERRORS
  kd_phase_t [NPOL-1:0] block_phase_s31;
  kd_err_t [NPOL-1:0][BLOCK-1:0] error_s37;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      block_phase_s31[pol] = cpr_adapt_phase[pol][ctl_q[STAGE_CPR].block];
    end
  end

  kd_adapt_error u_error (
      .clk            (clk),
      .rst_n          (rst_n),
      .symbol_s10     (symbol_s10),
      .mode_s10       (ctl_q[STAGE_MIMO+1].mode),
      .qam16_s10      (ctl_q[STAGE_MIMO+1].qam16),
      .known_s11      (known_s11),
      .foe_adapt_phase(foe_adapt_phase),
      .foe_adapt_inc  (foe_adapt_inc),
      .block_s15      (ctl_q[STAGE_FOE].block),
      .block_phase_s31(block_phase_s31),
      .error_s37      (error_s37)
  );

  // GRADIENT
  kd_grad_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] gradient_s42;

  kd_adapt_gradient u_gradient (
      .clk         (clk),
      .window_s37  (window_s37),
      .align_s37   (align_q[STAGE_ERROR]),
      .error_s37   (error_s37),
      .gradient_s42(gradient_s42)
  );

  // START SET
  // The timing loop may settle with the centre tap between symbols. The start load then moves
  // the shadow set one tap towards tap 0, onto the parity that carries the symbol centres. It
  // also turns the set onto the Stokes axis nearest the transmitted polarizations, so CMA does
  // not start from an even mix of both on each output.
  logic start_shift;
  logic [1:0] start_axis;
  logic start_shift_q;
  logic [1:0] start_axis_q;
  logic start_load;
  logic start_move;

  kd_adapt_start u_start (
      .clk              (clk),
      .rst_n            (rst_n),
      .timing_adapt_data(timing_adapt_data),
      .timing_adapt_sb  (timing_adapt_sb),
      .start_pick       (ctrl_all_seq.start_pick),
      .start_shift      (start_shift),
      .start_axis       (start_axis)
  );

  // The taps form the start set one cycle ahead from the verdict, so a start load acts on the
  // verdict of the cycle before. The verdict is combined only inside the tap store, so no logic
  // sits between the two submodules. A start load acts only while adaptation is held, which
  // keeps it apart from a reinit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_shift_q <= 1'b0;
      start_axis_q  <= 2'd0;
    end else begin
      start_shift_q <= start_shift;
      start_axis_q  <= start_axis;
    end
  end

  assign start_load = ctrl_all_seq.start_load && active_q.adapt_enable && !running;
  assign start_move = start_load && (start_shift_q || start_axis_q != 2'd0);

  // SINGULARITY REQUESTS
  logic same_pol_q;
  logic same_pol_last_q;
  logic frame_request;
  logic singular_s16;
  logic singular_request;
  logic reinit_take;
  logic restart;
  logic measure_s10;
  logic [HOLDOFF_W-1:0] holdoff_q;

  assign frame_request = same_pol_q && !same_pol_last_q;
  assign reinit_take = (frame_request || singular_request) && active_q.adapt_enable && running
      && holdoff_q == '0 && !ctrl_adapt_tap_load && !ctrl_all_seq.reacquire;
  assign restart = reinit_take || ctrl_all_seq.reacquire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_pol_q       <= 1'b0;
      same_pol_last_q  <= 1'b0;
      singular_request <= 1'b0;
      holdoff_q        <= '0;
      measure_s10      <= 1'b0;
    end else begin
      same_pol_q       <= frame_adapt_same_pol && !ctrl_all_seq.reacquire;
      same_pol_last_q  <= same_pol_q && !ctrl_all_seq.reacquire;
      singular_request <= singular_s16 && !restart;
      if (ctrl_all_seq.reacquire) begin
        holdoff_q <= '0;
      end else if (reinit_take) begin
        holdoff_q <= HOLDOFF_W'(HOLDOFF);
      end else if (holdoff_q != '0) begin
        holdoff_q <= holdoff_q - 1'b1;
      end
      measure_s10 <= mimo_adapt_sb.valid && mimo_adapt_sb.clean && !ctrl_all_seq.freeze
          && holdoff_q == '0 && !restart;
    end
  end

  // END OF CMA
  // The tap rates are cleared when the first word decided outside CMA reaches the gradient
  // stage, so pilot and DD adaptation starts from a zero rate. A clear at the decision would let
  // the CMA words still in the loop build the rate up again.
  logic rate_restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_restart_q <= 1'b0;
    end else begin
      rate_restart_q <= ctl_q[STAGE_GRADIENT].mode == ADAPT_CMA
          && ctl_q[STAGE_GRADIENT-1].mode != ADAPT_CMA;
    end
  end

  // CMA GEAR SHIFT
  // CMA words counted since the taps were last reloaded or reinitialized. A sequencer pass that
  // meets the acquisition target never reaches the gear, so the shift only acts on a long CMA run.
  logic [CMA_GEAR_W-1:0] cma_words_q;

  assign cma_geared = cma_words_q == CMA_GEAR_W'(CMA_GEAR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cma_words_q <= '0;
    end else if (ctrl_all_seq.reacquire || ctrl_adapt_tap_load || start_move || reinit_take) begin
      cma_words_q <= '0;
    end else if (run_s9 && mode_s9 == ADAPT_CMA && !cma_geared) begin
      cma_words_q <= cma_words_q + 1'b1;
    end
  end

  kd_adapt_singular u_singular (
      .clk         (clk),
      .rst_n       (rst_n),
      .symbol_s10  (symbol_s10),
      .measure_s10 (measure_s10),
      .restart     (restart),
      .singular_s16(singular_s16)
  );

  // TAP STORE
  logic signed [OFFSET_W-1:0] mirror_offset;
  logic                       taps_updated;

  kd_adapt_tap_store u_tap_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_adapt_tap_write (ctrl_adapt_tap_write),
      .ctrl_adapt_tap_addr  (ctrl_adapt_tap_addr),
      .ctrl_adapt_tap_wdata (ctrl_adapt_tap_wdata),
      .ctrl_adapt_tap_load  (ctrl_adapt_tap_load),
      .seq_reload           (ctrl_all_seq.reacquire),
      .start_load           (start_load),
      .start_shift          (start_shift_q),
      .start_axis           (start_axis_q),
      .start_shift_next     (start_shift),
      .update_s43           (ctl_q[STAGE_UPDATE].run),
      .update_gradient_s42  (gradient_s42),
      .update_mu_s42        (ctl_q[STAGE_GRADIENT].mu),
      .update_leak_s42      (ctl_q[STAGE_GRADIENT].leak),
      .update_rate_shift_s42(ctl_q[STAGE_GRADIENT].rate),
      .update_rate_leak_s42 (ctl_q[STAGE_GRADIENT].rate_leak),
      .update_rate_s43      (ctl_q[STAGE_UPDATE].rate != '0),
      .rate_restart         (rate_restart_q),
      .reinit_take          (reinit_take),
      .reinit_offset        (mirror_offset),
      .adapt_ctrl_tap_rdata (adapt_ctrl_tap_rdata),
      .adapt_mimo_taps      (adapt_mimo_taps),
      .adapt_mimo_taps_load (adapt_mimo_taps_load),
      .adapt_ctrl_reinit    (adapt_ctrl_reinit),
      .adapt_ctrl_sat       (adapt_ctrl_sat),
      .taps_updated         (taps_updated)
  );

  // CENTRE OF GRAVITY
  kd_adapt_cog u_cog (
      .clk             (clk),
      .rst_n           (rst_n),
      .taps            (adapt_mimo_taps),
      .taps_updated    (taps_updated),
      .cog_shift       (word_cfg.cog_shift),
      .seq_reload      (ctrl_all_seq.reacquire),
      .adapt_timing_cog(adapt_timing_cog),
      .mirror_offset   (mirror_offset)
  );

endmodule
