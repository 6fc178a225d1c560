// Bound assertions for kd_adapt.
module kd_adapt_checker
  import kd_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    // Only the control side of the inputs decides what the checker expects.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_smp_t     [  NPOL-1:0][    T2-1:0]           timing_adapt_data,
    input kd_sb_t                                         timing_adapt_sb,
    input kd_sym_t     [  NPOL-1:0][     P-1:0]           mimo_adapt_data,
    input kd_sb_t                                         mimo_adapt_sb,
    input logic        [ NCO_W-1:0]                       foe_adapt_phase,
    input logic signed [ NCO_W-1:0]                       foe_adapt_inc,
    input kd_phase_t   [  NPOL-1:0][NBLOCK-1:0]           cpr_adapt_phase,
    input logic        [NBLOCK-1:0]                       cpr_adapt_phase_valid,
    input logic                                           frame_adapt_same_pol,
    input kd_cfg_t                                        ctrl_all_cfg,
    input kd_seq_t                                        ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           ctrl_adapt_tap_write,
    input logic        [       5:0]                       ctrl_adapt_tap_addr,
    input kd_tap_t                                        ctrl_adapt_tap_wdata,
    input logic                                           ctrl_adapt_tap_load,
    input kd_tap_t                                        adapt_ctrl_tap_rdata,
    input kd_tap_t     [  NPOL-1:0][  NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    input logic                                           adapt_mimo_taps_load,
    input logic signed [ COG_W-1:0]                       adapt_timing_cog,
    input logic                                           adapt_ctrl_reinit,
    input logic                                           adapt_ctrl_sat,
    input kd_tap_t     [  NPOL-1:0][  NTAP-1:0]           mirror_row
);

  // The checker's own models reset with the unit and the reset also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int TAP_COUNT = NPOL * NPOL * NTAP;
  localparam int CENTRE = NTAP / 2;
  localparam int UPDATE_LIMIT = 48;
  localparam int MIMO_TO_LOAD = kd_adapt_pkg::UPDATE_DELAY - MIMO_DEPTH;
  localparam int CPR_AT = FOE_DEPTH + 16;  // block phases, clocks after the MIMO output
  localparam int BLOCK_W = kd_adapt_pkg::BLOCK_W;
  localparam int REINIT_GAP = 33;
  localparam int COG_LAG = 6;

  initial begin
    assert (kd_adapt_pkg::UPDATE_DELAY <= UPDATE_LIMIT)
    else $fatal(1, "kd_adapt: update delay %0d is over %0d", kd_adapt_pkg::UPDATE_DELAY,
                UPDATE_LIMIT);
  end

  logic run_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_started <= 1'b0;
    end else begin
      run_started <= 1'b1;
    end
  end

  // SHADOW MODEL
  kd_tap_t [TAP_COUNT-1:0] shadow_model;
  kd_tap_t [TAP_COUNT-1:0] taps_flat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_model <= '0;
      shadow_model[CENTRE].re <= TAP_W'(1024);
      shadow_model[3*NTAP+CENTRE].re <= TAP_W'(1024);
    end else if (ctrl_adapt_tap_write && ctrl_adapt_tap_addr < 6'(TAP_COUNT)) begin
      shadow_model[ctrl_adapt_tap_addr] <= ctrl_adapt_tap_wdata;
    end
  end

  assign taps_flat = adapt_mimo_taps;

  // EXPECTED UPDATES
  // Built from the ports alone: the run condition of each word at the MIMO output, the block
  // phase valid bit 22 clocks later, and reacquire pulses that drop words in flight.
  typedef struct packed {
    logic enable;
    logic force_mode_enable;
    kd_adapt_mode_e force_mode;
  } cfg_model_t;

  typedef struct packed {
    logic run;
    kd_adapt_mode_e mode;
    logic [BLOCK_W-1:0] block;
  } pending_t;

  cfg_model_t cfg_model_q;
  cfg_model_t cfg_word;
  logic [BLOCK_W-1:0] block_count_q;
  logic [BLOCK_W-1:0] block_word;
  kd_adapt_mode_e mode_word;
  pending_t pending_q[1:MIMO_TO_LOAD];

  assign cfg_word = mimo_adapt_sb.commit ? '{
          enable: ctrl_all_cfg.adapt_enable,
          force_mode_enable: ctrl_all_cfg.adapt_force,
          force_mode: ctrl_all_cfg.adapt_force_mode
      } : cfg_model_q;
  assign mode_word = cfg_word.force_mode_enable ? cfg_word.force_mode : ctrl_all_seq.adapt_mode;
  assign block_word = (NBLOCK > 1) ? block_count_q - BLOCK_W'(MIMO_DEPTH) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_model_q   <= '{enable: 1'b0, force_mode_enable: 1'b0, force_mode: ADAPT_CMA};
      block_count_q <= '0;
      for (int stage = 1; stage <= MIMO_TO_LOAD; stage++) begin
        pending_q[stage] <= '0;
      end
    end else begin
      cfg_model_q   <= cfg_word;
      block_count_q <= (NBLOCK > 1) ? block_count_q + 1'b1 : '0;
      pending_q[1] <= '{
          run: mimo_adapt_sb.valid && mimo_adapt_sb.clean && cfg_word.enable
              && ctrl_all_seq.adapt_run && !ctrl_all_seq.freeze && !ctrl_all_seq.reacquire
              && (mode_word != ADAPT_PILOT || mimo_adapt_sb.pos_valid),
          mode: mode_word,
          block: block_word
      };
      for (int stage = 2; stage <= MIMO_TO_LOAD; stage++) begin
        pending_q[stage] <= pending_q[stage-1];
      end
      if (pending_q[CPR_AT].mode == ADAPT_PILOT || pending_q[CPR_AT].mode == ADAPT_DD) begin
        pending_q[CPR_AT+1].run <= pending_q[CPR_AT].run
            && cpr_adapt_phase_valid[pending_q[CPR_AT].block];
      end
      if (ctrl_all_seq.reacquire) begin
        for (int stage = 1; stage <= MIMO_TO_LOAD; stage++) begin
          pending_q[stage].run <= 1'b0;
        end
      end
    end
  end

  logic update_load;

  assign update_load = pending_q[MIMO_TO_LOAD].run;

  // START MOVE
  // Powers of the even and the odd T/2 samples of the first pairs of each word, and the squares
  // of the Stokes components of those samples, summed over a start window. The verdict that a
  // start load reads covers the words up to seven clocks before.
  localparam int START_PAIRS = kd_adapt_pkg::START_PAIRS;
  localparam int START_DROP = kd_adapt_pkg::START_DROP;
  localparam int STOKES_DROP = kd_adapt_pkg::STOKES_DROP;
  localparam longint START_SCALE = longint'(kd_adapt_pkg::START_SCALE);
  localparam int START_VERDICT_LAG = 6;

  function automatic longint parity_power(int parity);
    longint total = 0;
    for (int pair = 0; pair < START_PAIRS; pair++) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        kd_smp_t sample;
        int re;
        int im;
        sample = timing_adapt_data[pol][2*pair+parity];
        re = int'(sample.re) >>> START_DROP;
        im = int'(sample.im) >>> START_DROP;
        total += longint'(re * re + im * im);
      end
    end
    return total;
  endfunction

  function automatic longint stokes_power(int axis);
    longint total = 0;
    for (int index = 0; index < 2 * START_PAIRS; index++) begin
      longint xr, xi, yr, yi, part;
      xr = longint'(timing_adapt_data[0][index].re) >>> START_DROP;
      xi = longint'(timing_adapt_data[0][index].im) >>> START_DROP;
      yr = longint'(timing_adapt_data[1][index].re) >>> START_DROP;
      yi = longint'(timing_adapt_data[1][index].im) >>> START_DROP;
      case (axis)
        0: part = xr * xr + xi * xi - yr * yr - yi * yi;
        1: part = 2 * (xr * yr + xi * yi);
        default: part = 2 * (xi * yr - xr * yi);
      endcase
      part = part >>> STOKES_DROP;
      total += part * part;
    end
    return total;
  endfunction

  function automatic longint saturate_sum(longint value);
    return value > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : value;
  endfunction

  typedef struct packed {
    logic shift;
    logic [1:0] axis;
  } start_verdict_t;

  longint start_sum_q[2];
  longint stokes_sum_q[3];
  logic start_pick_last_q;
  start_verdict_t start_verdict;
  start_verdict_t [START_VERDICT_LAG:1] start_verdict_q;
  logic start_move_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_sum_q       <= '{0, 0};
      stokes_sum_q      <= '{0, 0, 0};
      start_pick_last_q <= 1'b0;
      start_verdict_q   <= '0;
    end else begin
      start_pick_last_q <= ctrl_all_seq.start_pick;
      start_verdict_q   <= {start_verdict_q[START_VERDICT_LAG-1:1], start_verdict};
      if (ctrl_all_seq.start_pick) begin
        for (int parity = 0; parity < 2; parity++) begin
          longint word;
          word = (timing_adapt_sb.valid && timing_adapt_sb.clean) ? parity_power(parity) : 0;
          start_sum_q[parity] <= start_pick_last_q ? saturate_sum(start_sum_q[parity] + word)
              : word;
        end
        for (int axis = 0; axis < 3; axis++) begin
          longint word;
          word = (timing_adapt_sb.valid && timing_adapt_sb.clean) ? stokes_power(axis) : 0;
          stokes_sum_q[axis] <= start_pick_last_q ? saturate_sum(stokes_sum_q[axis] + word) : word;
        end
      end
    end
  end

  always_comb begin
    start_verdict.shift = start_sum_q[1] > start_sum_q[0];
    if (stokes_sum_q[2] < stokes_sum_q[0] && stokes_sum_q[2] < stokes_sum_q[1]) begin
      start_verdict.axis = 2'd2;
    end else if (stokes_sum_q[1] < stokes_sum_q[0]) begin
      start_verdict.axis = 2'd1;
    end else begin
      start_verdict.axis = 2'd0;
    end
  end

  assign start_move_model = ctrl_all_seq.start_load
      && (start_verdict_q[START_VERDICT_LAG].shift || start_verdict_q[START_VERDICT_LAG].axis != 2'd0)
      && cfg_model_q.enable && !(ctrl_all_seq.adapt_run && !ctrl_all_seq.freeze);

  // The taps in use after a start move, from the shadow one clock before the load
  function automatic int start_tap(longint value);
    longint product;
    product = value * START_SCALE;
    if (product > (64'sd2048 <<< 14) - 1) product = (64'sd2048 <<< 14) - 1;
    if (product < -(64'sd2047 <<< 14)) product = -(64'sd2047 <<< 14);
    return int'(product >>> 14);
  endfunction

  function automatic kd_tap_t [TAP_COUNT-1:0] moved(kd_tap_t [TAP_COUNT-1:0] taps,
                                                    start_verdict_t verdict);
    kd_tap_t [TAP_COUNT-1:0] result;
    for (int row = 0; row < NPOL * NPOL; row++) begin
      int other_row;
      other_row = (NPOL - 1 - row / NPOL) * NPOL + row % NPOL;
      for (int tap = 0; tap < NTAP; tap++) begin
        int source;
        kd_tap_t own;
        kd_tap_t other;
        source = verdict.shift ? tap + 1 : tap;
        own   = source < NTAP ? taps[row*NTAP+source] : '0;
        other = source < NTAP ? taps[other_row*NTAP+source] : '0;
        case (verdict.axis)
          2'd1: begin
            result[row*NTAP+tap].re = TAP_W'(start_tap(row / NPOL != 0
                ? longint'(own.re) - longint'(other.re) : longint'(own.re) + longint'(other.re)));
            result[row*NTAP+tap].im = TAP_W'(start_tap(row / NPOL != 0
                ? longint'(own.im) - longint'(other.im) : longint'(own.im) + longint'(other.im)));
          end
          2'd2: begin
            result[row*NTAP+tap].re = TAP_W'(start_tap(longint'(own.re) + longint'(other.im)));
            result[row*NTAP+tap].im = TAP_W'(start_tap(longint'(own.im) - longint'(other.re)));
          end
          default: result[row*NTAP+tap] = own;
        endcase
      end
    end
    return result;
  endfunction

  // UPDATE DELAY AND WHOLE-SET HANDOFF
  a_load_sources :
  assert property (run_started |-> adapt_mimo_taps_load == ($past(
      ctrl_adapt_tap_load
  ) || $past(
      ctrl_all_seq.reacquire
  ) || $past(
      start_move_model
  ) || adapt_ctrl_reinit || update_load))
  else
    $error(
        "kd_adapt: load pulse does not match a load, a start move, a reinit or a word %0d clocks after kd_mimo took its taps",
        kd_adapt_pkg::UPDATE_DELAY
    );

  a_taps_change_only_with_load :
  assert property (run_started && (taps_flat != $past(taps_flat)) |-> adapt_mimo_taps_load)
  else $error("kd_adapt: taps changed without a load pulse");

  a_load_takes_shadow :
  assert property (run_started && ($past(ctrl_adapt_tap_load) || $past(ctrl_all_seq.reacquire))
                   |-> taps_flat == $past(shadow_model))
  else $error("kd_adapt: a load or reacquire did not hand over the shadow set");

  a_start_moves_shadow :
  assert property (run_started && $past(start_move_model) && !$past(ctrl_adapt_tap_load)
                   && !$past(ctrl_all_seq.reacquire)
                   |-> taps_flat == moved($past(shadow_model, 2), $past(start_verdict_q[START_VERDICT_LAG])))
  else $error("kd_adapt: a start move did not hand over the start set from the shadow");

  // Software may load -2048, so the range rule holds for sets made by an update or a reinit.
  // A set is new in the clock of its load pulse and came from the shadow when a load, reacquire
  // or start move was given in the clock before.
  logic shadow_command_q;
  logic set_from_shadow_q;
  logic set_from_shadow;

  assign set_from_shadow = adapt_mimo_taps_load ? shadow_command_q : set_from_shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_command_q  <= 1'b0;
      set_from_shadow_q <= 1'b1;
    end else begin
      shadow_command_q  <= ctrl_adapt_tap_load || ctrl_all_seq.reacquire || start_move_model;
      set_from_shadow_q <= set_from_shadow;
    end
  end

  a_taps_in_range :
  assert property (run_started && !set_from_shadow |-> taps_range_ok(taps_flat))
  else $error("kd_adapt: an updated tap reached -2048");

  function automatic logic taps_range_ok(kd_tap_t [TAP_COUNT-1:0] taps);
    for (int index = 0; index < TAP_COUNT; index++) begin
      if (taps[index].re == TAP_W'(-2048) || taps[index].im == TAP_W'(-2048)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // REINIT
  // The new Y row is the mirror of the source row of the cycle before, about an even centre
  // offset. The source row is checked against its model in the unit testbench.
  kd_tap_t [TAP_COUNT-1:0] mirror_flat;

  assign mirror_flat = {{(2 * NTAP) {kd_tap_t'('0)}}, mirror_row};

  function automatic logic mirror_ok(kd_tap_t [TAP_COUNT-1:0] current, kd_tap_t [TAP_COUNT-1:0] previous);
    for (int offset = -6; offset <= 6; offset += 2) begin
      logic same;
      same = 1'b1;
      for (int tap = 0; tap < NTAP; tap++) begin
        int source;
        kd_tap_t yy;
        kd_tap_t yx;
        source = 2 * CENTRE + 2 * offset - tap;
        yy = '0;
        yx = '0;
        if (source >= 0 && source < NTAP) begin
          yy.re = previous[source].re;
          yy.im = -previous[source].im;
          yx.re = -previous[NTAP+source].re;
          yx.im = previous[NTAP+source].im;
        end
        if (current[3*NTAP+tap] != yy || current[2*NTAP+tap] != yx) begin
          same = 1'b0;
        end
      end
      if (same) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  int unsigned since_reinit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reinit_q <= REINIT_GAP;
    end else if (ctrl_all_seq.reacquire) begin
      since_reinit_q <= REINIT_GAP;
    end else if (adapt_ctrl_reinit) begin
      since_reinit_q <= 1;
    end else if (since_reinit_q < REINIT_GAP) begin
      since_reinit_q <= since_reinit_q + 1;
    end
  end

  a_reinit_one_clock :
  assert property (adapt_ctrl_reinit |=> !adapt_ctrl_reinit)
  else $error("kd_adapt: reinit pulse longer than one clock");

  a_reinit_gap :
  assert property (adapt_ctrl_reinit |-> since_reinit_q >= REINIT_GAP)
  else $error("kd_adapt: reinit pulses closer than %0d clocks", REINIT_GAP);

  a_reinit_with_load :
  assert property (adapt_ctrl_reinit |-> adapt_mimo_taps_load)
  else $error("kd_adapt: reinit without a load pulse");

  a_reinit_not_on_load :
  assert property (run_started && adapt_ctrl_reinit |-> !$past(
      ctrl_adapt_tap_load
  ) && !$past(
      ctrl_all_seq.reacquire
  ) && !$past(
      start_move_model
  ) && $past(
      cfg_model_q.enable && ctrl_all_seq.adapt_run && !ctrl_all_seq.freeze
  ))
  else $error("kd_adapt: reinit in a load or reacquire cycle, or while adaptation is held");

  a_reinit_mirror :
  assert property (run_started && adapt_ctrl_reinit |-> mirror_ok(taps_flat, $past(mirror_flat)))
  else $error("kd_adapt: Y row after a reinit is not the mirror of the source row");

  a_mirror_row_range :
  assert property (taps_range_ok(mirror_flat))
  else $error("kd_adapt: a mirror source tap reached -2048");

  // SATURATION AND COG
  a_sat_with_update :
  assert property (adapt_ctrl_sat |-> update_load)
  else $error("kd_adapt: saturation event without an update");

  a_cog_moves_after_update :
  assert property (run_started && adapt_timing_cog != $past(
      adapt_timing_cog
  ) |-> $past(
      update_load, COG_LAG
  ) || $past(
      ctrl_all_seq.reacquire
  ))
  else $error("kd_adapt: COG steer moved without an update six clocks earlier");

  // READ BACK
  kd_tap_t rdata_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_model <= '0;
    end else begin
      rdata_model <= (ctrl_adapt_tap_addr < 6'(TAP_COUNT)) ? taps_flat[ctrl_adapt_tap_addr] : '0;
    end
  end

  a_read_one_clock :
  assert property (adapt_ctrl_tap_rdata == rdata_model)
  else $error("kd_adapt: read data is not the set in use at the address of the last cycle");

  // NO UNKNOWNS
  a_outputs_known :
  assert property (!$isunknown(
      adapt_ctrl_tap_rdata
  ) && !$isunknown(
      adapt_mimo_taps
  ) && !$isunknown(
      adapt_mimo_taps_load
  ) && !$isunknown(
      adapt_timing_cog
  ) && !$isunknown(
      adapt_ctrl_reinit
  ) && !$isunknown(
      adapt_ctrl_sat
  ))
  else $error("kd_adapt: unknown output");

endmodule

bind kd_adapt kd_adapt_checker u_kd_adapt_checker (
    .*,
    .mirror_row(u_tap_store.mirror_row)
);
