// Unit testbench of kd_adapt, closed through a MIMO model and compared with a C model.
module tb_kd_adapt;
  import kd_pkg::*;

  // ENVIRONMENT
  import "DPI-C" function void env_reset(
    input int p,
    input int seed
  );
  import "DPI-C" function void env_channel(
    input int mode_16qam,
    input int snr_db_x10,
    input int theta_mdeg,
    input int phi_mdeg,
    input int isi_percent,
    input int delay_x,
    input int delay_y,
    input int same_pol
  );
  import "DPI-C" function void env_carrier(
    input int theta_mrad,
    input int inc,
    input int cpr_noise_mrad
  );
  import "DPI-C" function void env_frame(
    input int sf_offset,
    input int swap,
    input int conj,
    input int pos_enable
  );
  import "DPI-C" function void env_garbage_words(input int enable);
  import "DPI-C" function void env_set_tap(
    input int out_pol,
    input int in_pol,
    input int tap,
    input int re,
    input int im
  );
  import "DPI-C" function void env_step(
    input int valid,
    input int clean,
    input int tag,
    input int commit,
    input int align_x,
    input int align_y
  );
  import "DPI-C" function int env_t2_re(
    input int pol,
    input int index
  );
  import "DPI-C" function int env_t2_im(
    input int pol,
    input int index
  );
  import "DPI-C" function int env_mimo_re(
    input int pol,
    input int lane
  );
  import "DPI-C" function int env_mimo_im(
    input int pol,
    input int lane
  );
  import "DPI-C" function int env_mimo_sb();
  import "DPI-C" function int env_foe_phase();
  import "DPI-C" function int env_foe_inc();
  import "DPI-C" function int env_cpr_phase(
    input int pol,
    input int block
  );
  import "DPI-C" function int env_cpr_valid(input int block);
  import "DPI-C" function int env_known_bit(
    input int kind,
    input int pol,
    input int index,
    input int bit_index
  );
  import "DPI-C" function int env_urand(input int range);

  // REFERENCE MODEL
  import "DPI-C" function void adapt_ref_reset(input int p);
  import "DPI-C" function void adapt_ref_t2(
    input int pol,
    input int index,
    input int re,
    input int im
  );
  import "DPI-C" function void adapt_ref_symbol(
    input int pol,
    input int lane,
    input int re,
    input int im
  );
  import "DPI-C" function void adapt_ref_block_phase(
    input int pol,
    input int block,
    input int phase
  );
  import "DPI-C" function void adapt_ref_sideband(
    input int t2_valid,
    input int t2_clean,
    input int t2_commit,
    input int sym_valid,
    input int sym_clean,
    input int sym_commit,
    input int sym_pos_valid,
    input int sym_pos
  );
  import "DPI-C" function void adapt_ref_side(
    input int foe_phase,
    input int foe_inc,
    input int cpr_valid,
    input int same_pol,
    input int align_x,
    input int align_y,
    input int ref_map
  );
  import "DPI-C" function void adapt_ref_config(
    input int adapt_enable,
    input int mode_16qam,
    input int mu_cma,
    input int mu_rde,
    input int mu_pilot,
    input int mu_dd,
    input int leak_shift,
    input int cog_shift,
    input int force_mode,
    input int forced,
    input int mu_cma_track,
    input int rate_shift,
    input int rate_leak
  );
  import "DPI-C" function void adapt_ref_sequencer(
    input int freeze,
    input int reacquire,
    input int adapt_run,
    input int adapt_mode
  );
  import "DPI-C" function void adapt_ref_start(
    input int start_pick,
    input int start_load
  );
  import "DPI-C" function void adapt_ref_clock(
    input int tap_write,
    input int tap_addr,
    input int tap_re,
    input int tap_im,
    input int tap_load
  );
  import "DPI-C" function int adapt_ref_tap_re(input int index);
  import "DPI-C" function int adapt_ref_tap_im(input int index);
  import "DPI-C" function int adapt_ref_taps_load();
  import "DPI-C" function int adapt_ref_rdata_re();
  import "DPI-C" function int adapt_ref_rdata_im();
  import "DPI-C" function int adapt_ref_cog();
  import "DPI-C" function int adapt_ref_reinit();
  import "DPI-C" function int adapt_ref_sat();
  import "DPI-C" function int adapt_ref_count(input int which);
  import "DPI-C" function int adapt_ref_cog_term();
  import "DPI-C" function int adapt_ref_clamp_index();
  import "DPI-C" function int adapt_ref_clamp_value();

  localparam int TAP_COUNT = NPOL * NPOL * NTAP;
  localparam int CENTRE = NTAP / 2;
  localparam int MAX_CYCLES = 200000;
  localparam int REPORT_LIMIT = 20;
  localparam int UPDATE_DELAY = 44;  // word on timing_adapt_data to the set holding its gradient
  localparam int UPDATE_LIMIT = 48;
  localparam int CLEAN_TO_FIRST_WORD = 2;  // a MIMO output word is clean after three clean inputs
  localparam int CLEAN_TO_FIRST_PHASE = 3;  // the block phase window also needs the next word

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DESIGN SIGNALS
  kd_smp_t     [  NPOL-1:0][    T2-1:0]           timing_adapt_data;
  kd_sb_t                                         timing_adapt_sb;
  kd_sym_t     [  NPOL-1:0][     P-1:0]           mimo_adapt_data;
  kd_sb_t                                         mimo_adapt_sb;
  logic        [ NCO_W-1:0]                       foe_adapt_phase;
  logic signed [ NCO_W-1:0]                       foe_adapt_inc;
  kd_phase_t   [  NPOL-1:0][NBLOCK-1:0]           cpr_adapt_phase;
  logic        [NBLOCK-1:0]                       cpr_adapt_phase_valid;
  logic                                           frame_adapt_same_pol;
  logic        [  NPOL-1:0][       2:0]           frame_adapt_align;
  logic        [       1:0]                       frame_adapt_ref_map;
  kd_cfg_t                                        ctrl_all_cfg;
  kd_seq_t                                        ctrl_all_seq;
  logic                                           ctrl_adapt_tap_write;
  logic        [       5:0]                       ctrl_adapt_tap_addr;
  kd_tap_t                                        ctrl_adapt_tap_wdata;
  logic                                           ctrl_adapt_tap_load;
  kd_tap_t                                        adapt_ctrl_tap_rdata;
  kd_tap_t     [  NPOL-1:0][  NPOL-1:0][NTAP-1:0] adapt_mimo_taps;
  logic                                           adapt_mimo_taps_load;
  logic signed [ COG_W-1:0]                       adapt_timing_cog;
  logic                                           adapt_ctrl_reinit;
  logic                                           adapt_ctrl_sat;

  kd_adapt u_adapt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timing_adapt_data    (timing_adapt_data),
      .timing_adapt_sb      (timing_adapt_sb),
      .mimo_adapt_data      (mimo_adapt_data),
      .mimo_adapt_sb        (mimo_adapt_sb),
      .foe_adapt_phase      (foe_adapt_phase),
      .foe_adapt_inc        (foe_adapt_inc),
      .cpr_adapt_phase      (cpr_adapt_phase),
      .cpr_adapt_phase_valid(cpr_adapt_phase_valid),
      .frame_adapt_same_pol (frame_adapt_same_pol),
      .frame_adapt_align    (frame_adapt_align),
      .frame_adapt_ref_map  (frame_adapt_ref_map),
      .ctrl_all_cfg         (ctrl_all_cfg),
      .ctrl_all_seq         (ctrl_all_seq),
      .ctrl_adapt_tap_write (ctrl_adapt_tap_write),
      .ctrl_adapt_tap_addr  (ctrl_adapt_tap_addr),
      .ctrl_adapt_tap_wdata (ctrl_adapt_tap_wdata),
      .ctrl_adapt_tap_load  (ctrl_adapt_tap_load),
      .adapt_ctrl_tap_rdata (adapt_ctrl_tap_rdata),
      .adapt_mimo_taps      (adapt_mimo_taps),
      .adapt_mimo_taps_load (adapt_mimo_taps_load),
      .adapt_timing_cog     (adapt_timing_cog),
      .adapt_ctrl_reinit    (adapt_ctrl_reinit),
      .adapt_ctrl_sat       (adapt_ctrl_sat)
  );

  // WATCHDOG
  int unsigned clock_count = 0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > MAX_CYCLES) $fatal(1, "watchdog: test ran past %0d clocks", MAX_CYCLES);
  end

  // STIMULUS KNOBS
  kd_cfg_t cfg_next;  // pending set, handed to ctrl_all_cfg
  kd_seq_t seq_next;
  int invalid_percent = 0;
  int unclean_percent = 0;
  int align_next[NPOL] = '{0, 0};
  logic [1:0] ref_map_next = 2'd0;
  bit same_pol_next = 1'b0;
  bit commit_next = 1'b0;
  bit reacquire_next = 1'b0;
  int valid_run = 0;  // forces the next words clean (positive) or unclean (negative)
  bit model_loop = 1'b0;  // close the loop through the model's taps instead of the design's

  // Tap port operation of the next cycle, cleared after use.
  bit op_write = 1'b0;
  int op_addr = 0;
  kd_tap_t op_wdata = '0;
  bit op_load = 1'b0;

  // RESULTS
  int cycle = 0;
  int errors = 0;
  int compared_cycles = 0;
  int tap_mismatch_cycles = 0;
  int load_pulses = 0;
  int reinit_pulses = 0;
  int sat_cycles = 0;
  int cog_nonzero = 0;
  int sw_loads = 0;

  // Update delay probe: cycle of the first forced clean word and of the first load after it.
  bit probe_armed = 1'b0;
  int probe_clean_cycle = -1;
  int probe_load_cycle = -1;
  int delays_measured = 0;

  // CONVERGENCE MEASURES
  // Dispersion against the CMA radius per output and the normalized correlation of the two
  // outputs, over clean words only.
  real stat_dispersion[NPOL];
  real stat_power[NPOL];
  real stat_cross_re;
  real stat_cross_im;
  int stat_symbols;

  function automatic void stat_reset();
    for (int pol = 0; pol < NPOL; pol++) begin
      stat_dispersion[pol] = 0.0;
      stat_power[pol] = 0.0;
    end
    stat_cross_re = 0.0;
    stat_cross_im = 0.0;
    stat_symbols = 0;
  endfunction

  function automatic void stat_add();
    real radius;
    if (!mimo_adapt_sb.clean) return;
    radius = cfg_next.mode_16qam ? 2.0 * 768.0 * 768.0 * 0.82 : 2.0 * 512.0 * 512.0;
    for (int lane = 0; lane < P; lane++) begin
      real xr;
      real xi;
      real yr;
      real yi;
      xr = real'(mimo_adapt_data[0][lane].re);
      xi = real'(mimo_adapt_data[0][lane].im);
      yr = real'(mimo_adapt_data[1][lane].re);
      yi = real'(mimo_adapt_data[1][lane].im);
      stat_dispersion[0] += ((xr * xr + xi * xi - radius) / radius) ** 2;
      stat_dispersion[1] += ((yr * yr + yi * yi - radius) / radius) ** 2;
      stat_power[0] += xr * xr + xi * xi;
      stat_power[1] += yr * yr + yi * yi;
      stat_cross_re += xr * yr + xi * yi;
      stat_cross_im += xi * yr - xr * yi;
      stat_symbols++;
    end
  endfunction

  function automatic real stat_correlation();
    if (stat_power[0] == 0.0 || stat_power[1] == 0.0) return 0.0;
    return (stat_cross_re ** 2 + stat_cross_im ** 2) / (stat_power[0] * stat_power[1]);
  endfunction

  function automatic void stat_print(string label);
    if (stat_symbols == 0) begin
      $display("  %s: no clean symbols", label);
      return;
    end
    $display("  %s: dispersion X %.3f Y %.3f, power X %.0f Y %.0f, correlation %.3f", label,
             stat_dispersion[0] / stat_symbols, stat_dispersion[1] / stat_symbols,
             stat_power[0] / stat_symbols, stat_power[1] / stat_symbols, stat_correlation());
  endfunction

  function automatic void report(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // MISMATCH LOG
  // Each output keeps its own count and first few cases, so one broken output cannot hide
  // another.
  localparam int NKIND = 6;
  localparam int KIND_LIMIT = 4;
  string kind_name[NKIND] = '{"taps", "load", "read data", "cog", "reinit", "sat"};
  int kind_count[NKIND];
  int kind_first[NKIND];
  int kind_shown[NKIND];  // cases printed in this phase

  int phase_errors = 0;
  string phase_name = "start";

  function automatic void phase(string name);
    if (errors != phase_errors)
      $display("  %0d mismatches in %s", errors - phase_errors, phase_name);
    phase_errors = errors;
    phase_name = name;
    for (int kind = 0; kind < NKIND; kind++) kind_shown[kind] = 0;
    dumped = 1'b0;
    $display("%s", name);
  endfunction

  function automatic void mismatch(int kind, string message);
    errors++;
    if (kind_count[kind] == 0) kind_first[kind] = cycle;
    if (kind_shown[kind] < KIND_LIMIT) begin
      $display("MISMATCH %s cycle %0d: %s", kind_name[kind], cycle, message);
      kind_shown[kind]++;
    end
    kind_count[kind]++;
  endfunction

  function automatic kd_tap_t spike_tap(int index);
    kd_tap_t tap;
    tap = '0;
    if (index == CENTRE || index == 3 * NTAP + CENTRE) tap.re = 12'sd1024;
    return tap;
  endfunction

  function automatic kd_tap_t dut_tap(int index);
    return adapt_mimo_taps[index/(NPOL*NTAP)][(index/NTAP)%NPOL][index%NTAP];
  endfunction

  function automatic kd_tap_t random_tap(int limit);
    kd_tap_t tap;
    tap.re = 12'(env_urand(2 * limit + 1) - limit);
    tap.im = 12'(env_urand(2 * limit + 1) - limit);
    return tap;
  endfunction

  // Model set of the previous cycle, which a reinit mirrors
  int previous_re[TAP_COUNT];
  int previous_im[TAP_COUNT];
  bit dumped = 1'b0;

  function automatic void dump_taps();
    dumped = 1'b1;
    $display("  taps at the first mismatch of the phase: index, design, model, model a cycle before");
    for (int index = 0; index < TAP_COUNT; index++) begin
      kd_tap_t got;
      got = dut_tap(index);
      if (int'(got.re) != adapt_ref_tap_re(index) || int'(got.im) != adapt_ref_tap_im(index)
          || index < 2 * NTAP)
        $display("    %2d  (%0d, %0d)  (%0d, %0d)  (%0d, %0d)", index, int'(got.re), int'(got.im),
                 adapt_ref_tap_re(index), adapt_ref_tap_im(index), previous_re[index],
                 previous_im[index]);
    end
  endfunction

  // OUTPUT CHECK
  // The model holds the outputs after the last edge, the same instant the design shows.
  task automatic check_outputs();
    int tap_errors;
    tap_errors = 0;
    for (int index = 0; index < TAP_COUNT; index++) begin
      kd_tap_t got;
      got = dut_tap(index);
      if ($isunknown(got) || int'(got.re) != adapt_ref_tap_re(index)
          || int'(got.im) != adapt_ref_tap_im(index)) begin
        tap_errors++;
        if (tap_errors == 1) begin
          mismatch(0, $sformatf(
                 "tap %0d is (%0d, %0d), model (%0d, %0d), load %b reinit %b",
                 index,
                 int'(got.re),
                 int'(got.im),
                 adapt_ref_tap_re(
                     index
                 ),
                 adapt_ref_tap_im(
                     index
                 ),
                 adapt_mimo_taps_load,
                 adapt_ctrl_reinit
                 ));
        end
      end
    end
    if (tap_errors != 0) begin
      tap_mismatch_cycles++;
      if (kind_shown[0] == 1 && !dumped) dump_taps();
    end
    for (int index = 0; index < TAP_COUNT; index++) begin
      previous_re[index] = adapt_ref_tap_re(index);
      previous_im[index] = adapt_ref_tap_im(index);
    end
    if (adapt_mimo_taps_load !== 1'(adapt_ref_taps_load())) begin
      mismatch(1, $sformatf("taps load %b, model %0d", adapt_mimo_taps_load, adapt_ref_taps_load()));
    end
    if ($isunknown(adapt_ctrl_tap_rdata) || int'(adapt_ctrl_tap_rdata.re) != adapt_ref_rdata_re()
        || int'(adapt_ctrl_tap_rdata.im) != adapt_ref_rdata_im()) begin
      mismatch(2, $sformatf(
             "tap read data (%0d, %0d), model (%0d, %0d)",
             int'(adapt_ctrl_tap_rdata.re),
             int'(adapt_ctrl_tap_rdata.im),
             adapt_ref_rdata_re(),
             adapt_ref_rdata_im()
             ));
    end
    if ($isunknown(adapt_timing_cog) || int'(adapt_timing_cog) != adapt_ref_cog()) begin
      mismatch(3, $sformatf("cog %0d, model %0d (last D added %0d)", adapt_timing_cog, adapt_ref_cog(),
                            adapt_ref_cog_term()));
    end
    if (adapt_ctrl_reinit !== 1'(adapt_ref_reinit())) begin
      mismatch(4, $sformatf("reinit %b, model %0d", adapt_ctrl_reinit, adapt_ref_reinit()));
    end
    if (adapt_ctrl_sat !== 1'(adapt_ref_sat())) begin
      mismatch(5, $sformatf("sat %b, model %0d (accumulator %0d before the clamp %0d), load %b reinit %b",
                            adapt_ctrl_sat, adapt_ref_sat(), adapt_ref_clamp_index(),
                            adapt_ref_clamp_value(), adapt_mimo_taps_load, adapt_ctrl_reinit));
    end
    if (adapt_mimo_taps_load) load_pulses++;
    if (probe_armed && probe_clean_cycle >= 0 && probe_load_cycle < 0 && adapt_mimo_taps_load) begin
      probe_load_cycle = cycle;
    end
    if (adapt_ctrl_reinit) reinit_pulses++;
    if (adapt_ctrl_sat) sat_cycles++;
    if (adapt_timing_cog != 0) cog_nonzero++;
    compared_cycles++;
  endtask

  // INPUT DRIVE
  // The MIMO model takes the set handed over in this cycle for the word presented in it.
  task automatic drive_inputs();
    int valid;
    int clean;
    int sideband;

    if (model_loop && adapt_ref_taps_load() != 0) begin
      for (int index = 0; index < TAP_COUNT; index++) begin
        env_set_tap(index / (NPOL * NTAP), (index / NTAP) % NPOL, index % NTAP,
                    adapt_ref_tap_re(index), adapt_ref_tap_im(index));
      end
    end else if (!model_loop && adapt_mimo_taps_load) begin
      for (int index = 0; index < TAP_COUNT; index++) begin
        kd_tap_t tap;
        tap = dut_tap(index);
        env_set_tap(index / (NPOL * NTAP), (index / NTAP) % NPOL, index % NTAP, int'(tap.re),
                    int'(tap.im));
      end
    end

    valid = int'(env_urand(100) >= invalid_percent);
    clean = int'(valid != 0 && env_urand(100) >= unclean_percent);
    if (valid_run > 0) begin
      valid = 1;
      clean = 1;
      valid_run--;
      if (probe_armed && probe_clean_cycle < 0) probe_clean_cycle = cycle;
    end else if (valid_run < 0) begin
      clean = 0;
      valid_run++;
    end
    env_step(valid, clean, int'(env_urand(8) == 0), int'(commit_next), align_next[0], align_next[1]);

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int index = 0; index < T2; index++) begin
        timing_adapt_data[pol][index].re = SMP_W'(env_t2_re(pol, index));
        timing_adapt_data[pol][index].im = SMP_W'(env_t2_im(pol, index));
        adapt_ref_t2(pol, index, env_t2_re(pol, index), env_t2_im(pol, index));
      end
      for (int lane = 0; lane < P; lane++) begin
        mimo_adapt_data[pol][lane].re = SYM_W'(env_mimo_re(pol, lane));
        mimo_adapt_data[pol][lane].im = SYM_W'(env_mimo_im(pol, lane));
        adapt_ref_symbol(pol, lane, env_mimo_re(pol, lane), env_mimo_im(pol, lane));
      end
      for (int block = 0; block < NBLOCK; block++) begin
        cpr_adapt_phase[pol][block] = PHASE_W'(env_cpr_phase(pol, block));
        adapt_ref_block_phase(pol, block, int'(cpr_adapt_phase[pol][block]));
      end
    end

    timing_adapt_sb = '0;
    timing_adapt_sb.valid = 1'(valid);
    timing_adapt_sb.clean = 1'(clean);
    timing_adapt_sb.commit = commit_next;
    sideband = env_mimo_sb();
    mimo_adapt_sb = '0;
    mimo_adapt_sb.valid = sideband[0];
    mimo_adapt_sb.clean = sideband[1];
    mimo_adapt_sb.tag = sideband[2];
    mimo_adapt_sb.commit = sideband[3];
    mimo_adapt_sb.pos_valid = sideband[4];
    mimo_adapt_sb.pos = SF_POS_W'(sideband >> 5);
    adapt_ref_sideband(valid, clean, int'(commit_next), int'(mimo_adapt_sb.valid),
                       int'(mimo_adapt_sb.clean), int'(mimo_adapt_sb.commit),
                       int'(mimo_adapt_sb.pos_valid), int'(mimo_adapt_sb.pos));

    foe_adapt_phase = NCO_W'(env_foe_phase());
    foe_adapt_inc = NCO_W'(env_foe_inc());
    for (int block = 0; block < NBLOCK; block++) begin
      cpr_adapt_phase_valid[block] = 1'(env_cpr_valid(block));
    end
    frame_adapt_same_pol = same_pol_next;
    frame_adapt_align[0] = 3'(align_next[0]);
    frame_adapt_align[1] = 3'(align_next[1]);
    frame_adapt_ref_map = ref_map_next;
    adapt_ref_side(int'(foe_adapt_phase), int'(foe_adapt_inc), int'(cpr_adapt_phase_valid),
                   int'(same_pol_next), align_next[0], align_next[1], int'(ref_map_next));

    ctrl_all_cfg = cfg_next;
    adapt_ref_config(int'(cfg_next.adapt_enable), int'(cfg_next.mode_16qam),
                     int'(cfg_next.adapt_mu_cma), int'(cfg_next.adapt_mu_rde),
                     int'(cfg_next.adapt_mu_pilot), int'(cfg_next.adapt_mu_dd),
                     int'(cfg_next.adapt_leak_shift), int'(cfg_next.adapt_cog_shift),
                     int'(cfg_next.adapt_force_mode), int'(cfg_next.adapt_force),
                     int'(cfg_next.adapt_mu_cma_track), int'(cfg_next.adapt_rate_shift),
                     int'(cfg_next.adapt_rate_leak));
    ctrl_all_seq = seq_next;
    ctrl_all_seq.reacquire = reacquire_next;
    adapt_ref_sequencer(int'(seq_next.freeze), int'(reacquire_next), int'(seq_next.adapt_run),
                        int'(seq_next.adapt_mode));
    adapt_ref_start(int'(seq_next.start_pick), int'(seq_next.start_load));

    ctrl_adapt_tap_write = op_write;
    ctrl_adapt_tap_addr = op_write || op_load ? 6'(op_addr) : 6'(env_urand(64));
    ctrl_adapt_tap_wdata = op_write ? op_wdata : random_tap(2047);
    ctrl_adapt_tap_load = op_load;
    adapt_ref_clock(int'(op_write), int'(ctrl_adapt_tap_addr), int'(ctrl_adapt_tap_wdata.re),
                    int'(ctrl_adapt_tap_wdata.im), int'(op_load));
    if (op_load) sw_loads++;

    stat_add();
    op_write = 1'b0;
    op_load = 1'b0;
    commit_next = 1'b0;
    reacquire_next = 1'b0;
  endtask

  // Taps and read data rest at the centre spike and zero while reset is asserted.
  task automatic check_at_rest();
    if (adapt_mimo_taps_load !== 1'b0 || adapt_ctrl_tap_rdata !== '0 || adapt_timing_cog !== '0
        || adapt_ctrl_reinit !== 1'b0 || adapt_ctrl_sat !== 1'b0) begin
      report("outputs not at rest during reset");
    end
    for (int index = 0; index < TAP_COUNT; index++) begin
      if (dut_tap(index) !== spike_tap(index)) begin
        report($sformatf("tap %0d is not the centre spike in reset", index));
      end
    end
  endtask

  // CLOCK PROCESS
  // Every check and drive happens at the falling edge, in this one place.
  int reset_hold = 0;
  int seed = 1;

  always @(negedge clk) begin
    if (reset_hold > 0) begin
      if (!rst_n) check_at_rest();
      rst_n = 1'b0;
      reset_hold--;
    end else if (!rst_n) begin
      // Release with the first word and any tap operation already driven.
      check_at_rest();
      adapt_ref_reset(P);
      env_reset(P, seed + clock_count);
      cycle = 0;
      rst_n = 1'b1;
      check_outputs();
      drive_inputs();
      cycle++;
    end else begin
      check_outputs();
      drive_inputs();
      cycle++;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic write_tap(int addr, kd_tap_t value);
    op_write = 1'b1;
    op_addr  = addr;
    op_wdata = value;
    @(posedge clk);
  endtask

  task automatic load_taps();
    op_load = 1'b1;
    @(posedge clk);
  endtask

  // Spike into the shadow, then a reacquire, which reloads the taps and clears the COG in the
  // design and the model alike, so one phase's mismatch does not run into the next.
  task automatic isolate();
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, spike_tap(addr));
    reacquire_next = 1'b1;
    @(posedge clk);
  endtask

  task automatic spike_load();
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, spike_tap(addr));
    load_taps();
  endtask

  // Loads the written taps, raises the frame report hold clocks later with the words still
  // invalid, then restarts from the spike.
  task automatic frame_reinit_after_load(int hold);
    load_taps();
    run(hold);
    same_pol_next = 1'b1;
    run(1);
    same_pol_next = 1'b0;
    run(20);
    invalid_percent = 0;
    spike_load();
    run(100);
  endtask

  // A start measure of some clocks, then the start load after a wait, with a software load in
  // the same clock when asked. The verdict and the move come from the model.
  task automatic start_window(int pick_clocks, int wait_clocks, bit with_load);
    seq_next.start_pick = 1'b1;
    run(pick_clocks);
    seq_next.start_pick = 1'b0;
    run(wait_clocks);
    seq_next.start_load = 1'b1;
    op_load = with_load;
    @(posedge clk);
    seq_next.start_load = 1'b0;
    run(20);
  endtask

  task automatic apply_reset(int cycles);
    reset_hold = cycles;
    wait (!rst_n);
    wait (rst_n);
    @(posedge clk);
  endtask

  // Taps held by unclean words, then clean words from one cycle on. The first set to carry a
  // gradient must come exactly UPDATE_DELAY clocks after the first word that can update.
  task automatic measure_delay(string label, int first_word_offset);
    valid_run = -80;
    run(80);
    probe_armed = 1'b1;
    probe_clean_cycle = -1;
    probe_load_cycle = -1;
    valid_run = 200;
    run(UPDATE_DELAY + 20);
    probe_armed = 1'b0;
    if (probe_load_cycle < 0) begin
      report($sformatf("%s: no tap set after the first clean word", label));
    end else begin
      int measured;
      measured = probe_load_cycle - (probe_clean_cycle + first_word_offset);
      $display("  %s update delay %0d clocks (first clean word in cycle %0d, first set in %0d)",
               label, measured, probe_clean_cycle, probe_load_cycle);
      if (measured != UPDATE_DELAY)
        report($sformatf("%s update delay %0d, expected %0d", label, measured, UPDATE_DELAY));
      if (measured > UPDATE_LIMIT)
        report($sformatf("%s update delay %0d over the limit of %0d", label, measured, UPDATE_LIMIT));
      delays_measured++;
    end
    run(100);
  endtask

  task automatic set_mode(bit forced, kd_adapt_mode_e mode);
    cfg_next.adapt_force = forced;
    cfg_next.adapt_force_mode = mode;
  endtask

  // TEST SEQUENCE
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model_loop = $test$plusargs("model_loop");
    $display("kd_adapt unit test, P = %0d, seed %0d%s", P, seed,
             model_loop ? ", loop closed through the model" : "");

    cfg_next = kd_regs_pkg::CFG_RESET;
    seq_next = '0;
    seq_next.state = SEQ_IDLE;
    seq_next.timing_track = 1'b1;
    seq_next.adapt_run = 1'b1;
    seq_next.adapt_mode = ADAPT_CMA;
    seq_next.foe_track = 1'b1;
    seq_next.frame_search = 1'b1;
    timing_adapt_data = '0;
    timing_adapt_sb = '0;
    mimo_adapt_data = '0;
    mimo_adapt_sb = '0;
    foe_adapt_phase = '0;
    foe_adapt_inc = '0;
    cpr_adapt_phase = '0;
    cpr_adapt_phase_valid = '0;
    frame_adapt_same_pol = 1'b0;
    frame_adapt_align = '0;
    frame_adapt_ref_map = '0;
    ctrl_all_cfg = cfg_next;
    ctrl_all_seq = seq_next;
    ctrl_adapt_tap_write = 1'b0;
    ctrl_adapt_tap_addr = '0;
    ctrl_adapt_tap_wdata = '0;
    ctrl_adapt_tap_load = 1'b0;
    env_reset(P, seed);
    adapt_ref_reset(P);

    // Known-symbol tables against the sequence generator
    for (int symbol = 0; symbol < TRAIN_HALF; symbol++) begin
      for (int bit_index = 0; bit_index < 2; bit_index++) begin
        if (kd_seq_pkg::TRAIN_X[2*symbol+bit_index] != 1'(env_known_bit(0, 0, symbol, bit_index))
            || kd_seq_pkg::TRAIN_Y[2*symbol+bit_index] != 1'(env_known_bit(0, 1, symbol, bit_index)))
          report($sformatf("training symbol %0d differs from the PRBS15 sequence", symbol));
      end
    end
    for (int symbol = 0; symbol < NPILOT; symbol++) begin
      for (int bit_index = 0; bit_index < 2; bit_index++) begin
        if (kd_seq_pkg::PILOT_X[2*symbol+bit_index] != 1'(env_known_bit(1, 0, symbol, bit_index))
            || kd_seq_pkg::PILOT_Y[2*symbol+bit_index] != 1'(env_known_bit(1, 1, symbol, bit_index)))
          report($sformatf("pilot %0d differs from the PRBS15 sequence", symbol));
      end
    end

    // Mixed polarizations with an echo, QPSK at 25 dB
    env_channel(0, 250, 30000, 20000, 20, 0, 0, 0);
    env_carrier(300, 0, 0);
    env_frame(5000, 0, 0, 1);
    env_garbage_words(1);

    // Reset with a tap write and a load in the first cycle after it
    op_write = 1'b1;
    op_addr = 3;
    op_wdata = random_tap(300);
    op_load = 1'b1;
    apply_reset(3);
    load_taps();
    run(20);

    // Tap store with adaptation off
    phase("tap store, adaptation off");
    invalid_percent = 5;
    for (int addr = 0; addr < 64; addr++) write_tap(addr, random_tap(300));
    load_taps();
    run(50);
    spike_load();
    run(50);

    // Enabled but held by the sequencer, then by freeze
    phase("held by adapt_run and freeze");
    cfg_next.adapt_enable = 1'b1;
    commit_next = 1'b1;
    seq_next.adapt_run = 1'b0;
    run(200);
    seq_next.adapt_run = 1'b1;
    seq_next.freeze = 1'b1;
    run(200);
    seq_next.freeze = 1'b0;

    // CMA from the sequencer at the reset step sizes, which must converge on their own, then
    // slower steps for the phases that follow
    phase("CMA from the sequencer");
    invalid_percent = 0;
    stat_reset();
    run(200);
    stat_print("start");
    run(1500);
    stat_reset();
    run(300);
    stat_print("end");
    if (stat_dispersion[0] / stat_symbols > 0.1 || stat_dispersion[1] / stat_symbols > 0.1)
      report("CMA at the reset step sizes did not bring the QPSK dispersion below 0.1");
    cfg_next.adapt_mu_cma = 4'd6;
    cfg_next.adapt_mu_rde = 4'd7;
    cfg_next.adapt_mu_pilot = 4'd4;
    cfg_next.adapt_mu_dd = 4'd7;
    commit_next = 1'b1;
    run(200);

    // Pilot-aided LMS through FORCE, with every swap and conjugation of the references
    phase("PILOT, forced");
    isolate();
    set_mode(1'b1, ADAPT_PILOT);
    commit_next = 1'b1;
    env_carrier(300, 2000, 20);
    for (int map = 0; map < 4; map++) begin
      env_frame(3000 + 700 * map, map / 2, map % 2, 1);
      ref_map_next = 2'(map);
      run(700);
    end
    env_frame(3000, 0, 0, 0);
    run(100);
    env_frame(3000, 0, 0, 1);
    ref_map_next = 2'd0;
    spike_load();
    set_mode(1'b1, ADAPT_CMA);
    commit_next = 1'b1;
    run(2000);

    // Decision-directed LMS through FORCE, with a frequency offset taken out by the NCO. DD
    // takes over from a converged CMA set, because decisions from the spike on a mixed SOP are
    // mostly wrong and DD is not meant to open the eye.
    phase("DD, forced");
    isolate();
    set_mode(1'b1, ADAPT_CMA);
    commit_next = 1'b1;
    run(2500);
    stat_reset();
    run(300);
    stat_print("CMA before DD");
    set_mode(1'b1, ADAPT_DD);
    commit_next = 1'b1;
    env_carrier(700, 3000, 20);
    run(500);
    stat_reset();
    run(1000);
    stat_print("QPSK");
    if (stat_dispersion[0] / stat_symbols > 0.1 || stat_dispersion[1] / stat_symbols > 0.1)
      report("DD did not hold the QPSK dispersion below 0.1");

    // Tap rates. A step of the SOP under DD moves them, a RATE_SHIFT of 3 makes the loop
    // unstable and drives them into their clamp, and the end of CMA, a software load and a
    // reacquire clear them.
    phase("tap rate");
    env_channel(0, 250, 27000, -15000, 15, 0, 0, 0);
    run(400);
    cfg_next.adapt_rate_shift = 4'd3;
    commit_next = 1'b1;
    run(300);
    cfg_next.adapt_rate_shift = kd_regs_pkg::ADAPT_RATE_SHIFT_RESET;
    set_mode(1'b1, ADAPT_CMA);
    commit_next = 1'b1;
    run(100);
    set_mode(1'b1, ADAPT_DD);
    commit_next = 1'b1;
    run(300);
    load_taps();
    run(300);
    reacquire_next = 1'b1;
    run(100);

    // 16QAM: CMA, then RDE, DD and pilots through FORCE
    phase("16QAM CMA, RDE, DD and PILOT");
    isolate();
    env_channel(1, 280, 25000, -15000, 15, 0, 0, 0);
    cfg_next.mode_16qam = 1'b1;
    set_mode(1'b1, ADAPT_CMA);
    commit_next = 1'b1;
    spike_load();
    run(2500);
    for (int mode = 1; mode < 4; mode++) begin
      set_mode(1'b1, kd_adapt_mode_e'(mode));
      commit_next = 1'b1;
      run(1000);
    end
    env_channel(0, 250, 25000, -15000, 15, 0, 0, 0);
    cfg_next.mode_16qam = 1'b0;
    commit_next = 1'b1;

    // Sequencer modes in turn, with FORCE off
    phase("sequencer modes");
    isolate();
    set_mode(1'b0, ADAPT_CMA);
    commit_next = 1'b1;
    spike_load();
    for (int mode = 0; mode < 4; mode++) begin
      seq_next.adapt_mode = kd_adapt_mode_e'(mode);
      run(300);
    end
    seq_next.adapt_mode = ADAPT_CMA;

    // Strong leakage
    phase("leakage");
    isolate();
    cfg_next.adapt_leak_shift = 4'd4;
    commit_next = 1'b1;
    run(300);
    cfg_next.adapt_leak_shift = 4'd15;
    commit_next = 1'b1;
    spike_load();

    // Centre of gravity pulled off the centre tap by half-symbol delays
    phase("centre of gravity");
    isolate();
    env_channel(0, 250, 25000, -15000, 15, 1, 1, 0);
    cfg_next.adapt_cog_shift = 4'd2;
    commit_next = 1'b1;
    run(1500);
    env_channel(0, 250, 25000, -15000, -15, -1, 0, 0);
    cfg_next.adapt_cog_shift = 4'd0;
    commit_next = 1'b1;
    run(1000);
    cfg_next.adapt_cog_shift = kd_regs_pkg::ADAPT_COG_SHIFT_RESET;
    commit_next = 1'b1;

    // Both outputs on one polarization, by the channel and by the frame report
    phase("singularity");
    isolate();
    env_channel(0, 250, 20000, 0, 10, 0, 0, 1);
    spike_load();
    stat_reset();
    run(1500);
    stat_print("one polarization");
    env_channel(0, 250, 25000, -15000, 15, 0, 0, 0);
    spike_load();
    run(500);
    same_pol_next = 1'b1;
    run(1);
    same_pol_next = 1'b0;
    run(300);
    same_pol_next = 1'b1;
    run(40);
    same_pol_next = 1'b0;
    run(100);
    seq_next.adapt_run = 1'b0;
    same_pol_next = 1'b1;
    run(3);
    seq_next.adapt_run = 1'b1;
    same_pol_next = 1'b0;
    run(300);

    // Singular windows measured with adaptation stopped, then a reacquire as it restarts. The
    // next request must wait for a whole new window.
    env_channel(0, 250, 20000, 0, 10, 0, 0, 1);
    spike_load();
    seq_next.adapt_run = 1'b0;
    run(600);
    seq_next.adapt_run = 1'b1;
    reacquire_next = 1'b1;
    run(300);

    // A frame reinit with the X row energy exactly five taps after the centre, which is the
    // boundary between mirror offsets 4 and 6. Invalid words keep the taps still.
    env_channel(0, 250, 25000, -15000, 15, 0, 0, 0);
    invalid_percent = 100;
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, '0);
    write_tap(CENTRE + 5, '{re: 12'sd600, im: 12'sd0});
    frame_reinit_after_load(20);

    // Frame reinits from X rows with a chirp of either sign, held for three cycles of the mirror
    // source, so that its estimate and then its filter have seen the row and the source takes a
    // kernel other than the unit tap
    for (int sign = -1; sign <= 1; sign += 2) begin
      invalid_percent = 100;
      for (int tap = 0; tap < NTAP; tap++) begin
        real angle;
        angle = 0.12 * sign * (tap - CENTRE) * (tap - CENTRE);
        write_tap(tap, '{re: 12'($rtoi(700.0 * $cos(angle))), im: 12'($rtoi(700.0 * $sin(angle)))});
        write_tap(NTAP + tap, '{re: 12'($rtoi(-250.0 * $sin(angle + 0.4))),
                                im: 12'($rtoi(250.0 * $cos(angle + 0.4)))});
      end
      frame_reinit_after_load(3 * 148);
    end

    // Software loads meeting updates, back to back and with writes in the load cycle
    phase("software loads during adaptation");
    isolate();
    for (int count = 0; count < 600; count++) begin
      if (env_urand(100) < 30) begin
        op_write = 1'b1;
        op_addr  = env_urand(64);
        op_wdata = random_tap(400);
      end
      op_load = env_urand(100) < 4;
      @(posedge clk);
      if (env_urand(100) < 2) begin
        load_taps();
        load_taps();
      end
    end
    spike_load();

    // Reacquire pulses, alone and meeting a load, a reinit request and each other
    phase("reacquire");
    isolate();
    run(300);
    reacquire_next = 1'b1;
    run(300);
    reacquire_next = 1'b1;
    op_load = 1'b1;
    run(200);
    reacquire_next = 1'b1;
    run(1);
    reacquire_next = 1'b1;
    run(200);
    same_pol_next = 1'b1;
    reacquire_next = 1'b1;
    run(1);
    reacquire_next = 1'b1;
    run(5);
    same_pol_next = 1'b0;
    run(200);

    // Freeze and words that are not clean in the middle of adaptation
    phase("freeze, invalid and unclean words");
    isolate();
    invalid_percent = 8;
    unclean_percent = 8;
    run(600);
    seq_next.freeze = 1'b1;
    run(100);
    seq_next.freeze = 1'b0;
    run(300);
    seq_next.adapt_run = 1'b0;
    run(50);
    seq_next.adapt_run = 1'b1;
    invalid_percent = 0;
    unclean_percent = 0;

    // Aligner settings as kd_frame moves them, including values outside -2 .. +2
    phase("aligner");
    isolate();
    for (int step = 0; step < 12; step++) begin
      align_next[0] = env_urand(8) - 4;
      align_next[1] = env_urand(8) - 4;
      run(150);
    end
    align_next[0] = 0;
    align_next[1] = 0;

    // Overload towards the accumulator clamp
    phase("saturation");
    isolate();
    cfg_next.adapt_mu_cma = 4'd0;
    commit_next = 1'b1;
    run(400);
    cfg_next.adapt_mu_cma = 4'd6;
    commit_next = 1'b1;
    spike_load();
    run(100);

    // CMA past the gear shift, then restarted by a reinit and by a software load
    phase("CMA gear shift");
    isolate();
    cfg_next.adapt_mu_cma_track = 4'd9;
    commit_next = 1'b1;
    run(4400);
    same_pol_next = 1'b1;
    run(1);
    same_pol_next = 1'b0;
    run(4400);
    load_taps();
    run(300);
    cfg_next.adapt_mu_cma_track = kd_regs_pkg::ADAPT_MU_CMA_TRACK_RESET;
    commit_next = 1'b1;

    // Reset in mid-traffic with a write and a load in the first cycle after it
    phase("reset in mid-traffic");
    op_write = 1'b1;
    op_addr = 52;
    op_wdata = random_tap(300);
    op_load = 1'b1;
    apply_reset(4);
    run(100);
    cfg_next = kd_regs_pkg::CFG_RESET;
    cfg_next.adapt_enable = 1'b1;
    cfg_next.adapt_mu_cma = 4'd6;
    commit_next = 1'b1;
    run(500);

    // Update delay in every mode
    phase("update delay");
    env_channel(0, 250, 25000, -15000, 15, 0, 0, 0);
    env_carrier(700, 3000, 20);
    cfg_next.mode_16qam = 1'b0;
    commit_next = 1'b1;
    run(10);
    for (int mode = 0; mode < 4; mode++) begin
      set_mode(1'b1, kd_adapt_mode_e'(mode));
      commit_next = 1'b1;
      run(10);
      measure_delay(mode == 0 ? "CMA" : mode == 1 ? "RDE" : mode == 2 ? "PILOT" : "DD",
                    mode >= 2 ? CLEAN_TO_FIRST_PHASE : CLEAN_TO_FIRST_WORD);
    end

    // Start spike: windows on both sample parities (a channel delay of one T/2 sample turns
    // the verdict), short waits that cut the last words off the verdict, invalid words, a
    // software load in the start load clock, a reacquire in a window, adaptation off and a start
    // load while adaptation runs.
    phase("start spike");
    set_mode(1'b0, ADAPT_CMA);
    commit_next = 1'b1;
    run(10);
    seq_next.adapt_run = 1'b0;
    for (int window = 0; window < 8; window++) begin
      env_channel(0, 250, 25000, -15000, 15, window % 2, window % 2, 0);
      invalid_percent = window >= 4 ? 10 : 0;
      run(30);
      start_window(16 + 8 * window, window < 6 ? 4 : window - 5, 1'b0);
      spike_load();
      run(5);
    end
    invalid_percent = 0;
    env_channel(0, 250, 25000, -15000, 15, 1, 1, 0);
    run(30);
    start_window(64, 4, 1'b1);
    seq_next.start_pick = 1'b1;
    run(30);
    reacquire_next = 1'b1;
    run(10);
    seq_next.start_pick = 1'b0;
    run(10);
    start_window(64, 4, 1'b0);
    spike_load();
    cfg_next.adapt_enable = 1'b0;
    commit_next = 1'b1;
    run(20);
    start_window(64, 4, 1'b0);
    cfg_next.adapt_enable = 1'b1;
    commit_next = 1'b1;
    seq_next.adapt_run = 1'b1;
    run(20);
    spike_load();
    start_window(64, 4, 1'b0);

    // Start sets kept on S1 and turned onto S2 and S3, where each polarization is mixed evenly
    // into both outputs
    phase("start axis");
    seq_next.adapt_run = 1'b0;
    for (int delay = 0; delay < 2; delay++) begin
      env_channel(1, 250, 0, 0, 15, delay, delay, 0);
      spike_load();
      run(30);
      start_window(64, 5, 1'b0);
    end
    env_channel(1, 250, 45000, 0, 15, 0, 0, 0);
    run(30);
    start_window(64, 5, 1'b0);
    env_channel(1, 250, 45000, 90000, 15, 1, 1, 0);
    run(30);
    start_window(64, 5, 1'b0);
    for (int addr = 0; addr < TAP_COUNT; addr++) write_tap(addr, kd_tap_t'({12'(addr * 37 - 1000), 12'(700 - addr * 29)}));
    load_taps();
    run(30);
    start_window(64, 5, 1'b0);
    seq_next.adapt_run = 1'b1;
    env_channel(0, 250, 25000, -15000, 15, 0, 0, 0);
    spike_load();
    run(100);

    // Coverage of the checks themselves
    phase("summary");
    $display("model: %0d updates, %0d reinits (%0d frame and %0d measure requests), %0d of %0d windows singular",
             adapt_ref_count(0), adapt_ref_count(1), adapt_ref_count(2), adapt_ref_count(3),
             adapt_ref_count(4), adapt_ref_count(5));
    $display("model: %0d clamped updates, %0d words cancelled by reacquire", adapt_ref_count(6),
             adapt_ref_count(7));
    $display("model: %0d row centre steps, %0d COG clamps, %0d CMA words past the gear shift",
             adapt_ref_count(8), adapt_ref_count(9), adapt_ref_count(10));
    $display("model: %0d start moves (%0d, %0d and %0d onto S1, S2 and S3), %0d start loads that kept the set",
             adapt_ref_count(11), adapt_ref_count(17), adapt_ref_count(18), adapt_ref_count(19),
             adapt_ref_count(20));
    $display("model: %0d reinits from a source with a phase kernel", adapt_ref_count(16));
    $display("model: %0d rate updates, %0d clears of a moving rate (%0d at the end of CMA), %0d rate clamps",
             adapt_ref_count(12), adapt_ref_count(13), adapt_ref_count(14), adapt_ref_count(15));
    $display("compared %0d cycles, %0d with a tap mismatch; %0d load pulses, %0d software loads",
             compared_cycles, tap_mismatch_cycles, load_pulses, sw_loads);
    $display("%0d reinit pulses, %0d saturation cycles, %0d cycles with a non-zero COG",
             reinit_pulses, sat_cycles, cog_nonzero);
    if (adapt_ref_count(0) < 5000) report("too few updates");
    if (adapt_ref_count(2) == 0) report("no frame reinit request");
    if (adapt_ref_count(3) == 0) report("no measured reinit request");
    if (adapt_ref_count(1) < 2) report("too few reinits");
    if (adapt_ref_count(16) < 2) report("too few reinits from a source with a phase kernel");
    if (adapt_ref_count(6) == 0) report("no accumulator clamp");
    if (adapt_ref_count(7) == 0) report("no word cancelled by a reacquire");
    if (cog_nonzero == 0) report("COG never moved");
    if (adapt_ref_count(8) == 0) report("no COG row centre step");
    if (adapt_ref_count(10) == 0) report("CMA never reached the gear shift");
    if (delays_measured != 4) report("update delay not measured in every mode");
    if (adapt_ref_count(11) == 0 || adapt_ref_count(20) == 0) report("start loads all moved or none did");
    if (adapt_ref_count(17) == 0 || adapt_ref_count(18) == 0 || adapt_ref_count(19) == 0)
      report("a start axis was never taken");
    if (adapt_ref_count(12) < 1000) report("too few updates moved a tap rate");
    if (adapt_ref_count(13) < 3) report("too few clears of a moving tap rate");
    if (adapt_ref_count(14) == 0) report("the end of CMA never cleared a moving tap rate");
    if (adapt_ref_count(15) == 0) report("no tap rate clamp");

    for (int kind = 0; kind < NKIND; kind++) begin
      if (kind_count[kind] != 0)
        $display("RESULT kd_adapt %s: %0d mismatching cycles, first in cycle %0d", kind_name[kind],
                 kind_count[kind], kind_first[kind]);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
