module tb_kd_cpr;
  import kd_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void cpr_ref_reset(input int symbols_per_clock);
  import "DPI-C" function void cpr_ref_symbol(
    input int pol,
    input int lane,
    input int re,
    input int im
  );
  import "DPI-C" function void cpr_ref_cycle(
    input int valid,
    input int clean,
    input int tag,
    input int commit,
    input int pos_valid,
    input int pos,
    input int cfg_mode_16qam,
    input int cfg_enable,
    input int freeze,
    input int quadrant_valid,
    input int quadrant_x,
    input int quadrant_y,
    input int ref_map,
    input int reacquire
  );
  import "DPI-C" function int cpr_ref_out_sb();
  import "DPI-C" function int cpr_ref_out_slips();
  import "DPI-C" function int cpr_ref_out_checked(input int pol);
  import "DPI-C" function int cpr_ref_out_wrong(input int pol);
  import "DPI-C" function int cpr_ref_pilot_bits(
    input int pol,
    input int pilot
  );
  import "DPI-C" function int cpr_ref_out_re(
    input int pol,
    input int lane
  );
  import "DPI-C" function int cpr_ref_out_im(
    input int pol,
    input int lane
  );
  import "DPI-C" function int cpr_ref_out_sat();
  import "DPI-C" function int cpr_ref_out_phase(
    input int pol,
    input int block
  );
  import "DPI-C" function int cpr_ref_adapt_valid(input int block);
  import "DPI-C" function int cpr_ref_adapt_phase(
    input int pol,
    input int block
  );

  localparam real PI = 3.14159265358979;
  localparam int RING = 64;
  localparam int WATCHDOG = 400000;
  localparam int TRAINING = 256;
  localparam int WINDOW = 33;
  localparam real FINE_STEP = 2.0 * PI * 4.0 / 1024.0;
  localparam int QUADRANT_CYCLE = 120;  // clock of the initial quadrant after each reset

  // DUT
  logic                               clk;
  logic                               rst_n;
  kd_sym_t   [  NPOL-1:0][     P-1:0] foe_cpr_data;
  kd_sb_t                             foe_cpr_sb;
  kd_cfg_t                            ctrl_all_cfg;
  kd_seq_t                            ctrl_all_seq;
  logic      [       1:0]             frame_cpr_ref_map;
  logic      [  NPOL-1:0][       1:0] frame_cpr_quadrant;
  logic                               frame_cpr_quadrant_valid;
  kd_sym_t   [  NPOL-1:0][     P-1:0] cpr_demap_data;
  kd_sb_t                             cpr_demap_sb;
  kd_phase_t [  NPOL-1:0][NBLOCK-1:0] cpr_adapt_phase;
  logic      [NBLOCK-1:0]             cpr_adapt_phase_valid;
  logic      [  NPOL-1:0][kd_cpr_pkg::NENTRY-1:0] cpr_lock_checked;
  logic      [  NPOL-1:0][kd_cpr_pkg::NENTRY-1:0] cpr_lock_wrong;
  logic      [  NPOL-1:0]             cpr_lock_corrected;
  logic      [       7:0]             cpr_ctrl_slips;
  logic                               cpr_ctrl_sat;

  kd_cpr dut (.*);


  // UNWRAP AT EIGHT BLOCKS
  // A second unwrap runs at eight blocks per batch whatever P is, fed with random estimates
  // that include exact pi/4 steps, so the prefix sum and the tie rule are covered at P = 16.
  localparam int UNWRAP_BLOCKS = 8;

  logic [UNWRAP_BLOCKS-1:0][7:0] unwrap_raw;
  logic unwrap_hold;
  logic [1:0] unwrap_quadrant;
  logic unwrap_quadrant_valid;
  kd_phase_t [UNWRAP_BLOCKS-1:0] unwrap_phase;

  kd_cpr_unwrap #(
      .BLOCKS(UNWRAP_BLOCKS)
  ) u_unwrap_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unwrap_raw_s15       (unwrap_raw),
      .unwrap_hold_s15      (unwrap_hold),
      .unwrap_quadrant      (unwrap_quadrant),
      .unwrap_quadrant_valid(unwrap_quadrant_valid),
      .unwrap_phase_s18     (unwrap_phase)
  );

  task automatic run_unwrap(input int cycles);
    int raw_history[4][UNWRAP_BLOCKS];
    int jump_history[4][UNWRAP_BLOCKS];
    int hold_history[4];
    int expected[4][UNWRAP_BLOCKS];
    int raw_last;
    int quadrant_state;
    int mismatches;
    int ties;
    int wraps;

    @(negedge clk);
    rst_n = 1'b0;
    unwrap_hold = 1'b1;
    unwrap_quadrant_valid = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    raw_last = 0;
    quadrant_state = 0;
    mismatches = 0;
    ties = 0;
    wraps = 0;
    for (int c = 0; c < 4; c++) hold_history[c] = 1;

    for (int c = 0; c < cycles; c++) begin
      int slot;
      int previous;
      int total;
      int prefix;
      slot = c % 4;

      // outputs of the batch driven three clocks ago
      if (c >= 3) begin
        for (int block = 0; block < UNWRAP_BLOCKS; block++) begin
          if (int'(unwrap_phase[block]) != expected[(c-3)%4][block]) begin
            mismatches++;
            if (mismatches < 10)
              $error(
                  "unwrap cycle %0d block %0d: %0d, expected %0d",
                  c,
                  block,
                  unwrap_phase[block],
                  expected[(c-3)%4][block]
              );
          end
        end
      end

      // a random walk of estimates with exact pi/4 steps and quadrant wraps
      previous = c == 0 ? 2 : raw_history[(c+3)%4][UNWRAP_BLOCKS-1];
      for (int block = 0; block < UNWRAP_BLOCKS; block++) begin
        int step;
        case (urand(
            6
        ))
          0: step = 128;
          1: step = -128;
          2: step = 4 * (urand(64) - 32);
          default: step = 4 * (urand(9) - 4);
        endcase
        raw_history[slot][block] = (((previous + step) % 256) + 256) % 256;
        previous = raw_history[slot][block];
        unwrap_raw[block] = 8'(raw_history[slot][block]);
      end
      hold_history[slot] = urand(5) == 0;
      unwrap_hold = hold_history[slot][0];
      unwrap_quadrant_valid = urand(7) == 0;
      unwrap_quadrant = 2'(urand(4));

      // jumps of this batch against the last batch that was not held
      for (int block = 0; block < UNWRAP_BLOCKS; block++) begin
        int prior;
        int difference;
        prior = block == 0 ? raw_last : raw_history[slot][block-1];
        difference = raw_history[slot][block] - prior;
        jump_history[slot][block] = difference > 128 ? 3 : difference < -128 ? 1 : 0;
        if (difference == 128 || difference == -128) ties++;
        if (jump_history[slot][block] != 0) wraps++;
      end
      if (!hold_history[slot]) raw_last = raw_history[slot][UNWRAP_BLOCKS-1];

      // phases of the batch driven two clocks ago, then the quadrant state
      if (c >= 2) begin
        int old;
        old = (c - 2) % 4;
        prefix = 0;
        for (int block = 0; block < UNWRAP_BLOCKS; block++) begin
          prefix = (prefix + jump_history[old][block]) % 4;
          expected[old][block] = (raw_history[old][block] + 256 * ((quadrant_state + prefix) % 4)) % 1024;
        end
        total = hold_history[old] ? 0 : prefix;
      end else begin
        total = 0;
      end
      quadrant_state = (quadrant_state + total + (unwrap_quadrant_valid ? int'(unwrap_quadrant) : 0)) % 4;

      @(negedge clk);
    end

    $display("unwrap         batches %0d  exact pi/4 steps %0d  wraps %0d  errors %0d", cycles,
             ties, wraps, mismatches);
    if (mismatches != 0) $fatal(1, "unwrap: %0d mismatches", mismatches);
    if (ties == 0 || wraps == 0) $fatal(1, "unwrap: stimulus did not reach the tie or wrap cases");
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // WATCHDOG
  int unsigned total_cycles;

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", total_cycles);
  end

  // SCENARIOS
  typedef struct {
    string name;
    int    mode_16qam;
    int    enable;
    real   esn0_qpsk_db;
    real   esn0_qam_db;
    real   worst_limit;      // rad
    real   scale;            // amplitude against the grid
    real   theta0;           // rad
    real   ramp;             // rad per symbol
    int    step_symbol;      // first symbol of a phase step, -1 for none
    real   step;
    int    step2_symbol;
    real   step2;
    int    symbols;
    int    invalid_every;    // 0 for none
    int    unclean_every;
    int    freeze_from;      // cycles
    int    freeze_to;
    int    noise_in_freeze;  // symbols are pure noise while frozen, as in a loss of signal
    int    switch_cycle;     // commit to the other mode, -1 for none
    int    accuracy;         // check against the injected phase
    int    known_level;      // known-symbol level per component, 0 for none
    int    known_first;      // first training symbol
    int    known_period;     // symbols between training starts
    int    known_check;      // 0 reports the training-window errors without failing
    int    ref_map;          // {swap, conj} of the pilots on the line and on the port
    int    slip_symbol[4];   // phase steps that the unwrap cannot follow, -1 for none
    real   slip_turn[4];
    int    pilot_kick;       // every seventh pilot away from the slips is sent a quarter off
    int    expected_slips;   // corrections over both polarizations, -1 unchecked
  } scenario_t;

  scenario_t scenario;
  scenario_t list[$];

  // STIMULUS STATE
  int unsigned seed;
  logic [63:0] random_state;
  int cycle;
  int mode_now;
  int quadrant_set_cycle;
  int quadrant_done;
  real residual_sum_re[NPOL];
  real residual_sum_im[NPOL];
  int residual_words;

  kd_sym_t [NPOL-1:0][P-1:0] sent_symbol[RING];  // ideal grid point per cycle
  kd_sym_t [NPOL-1:0][P-1:0] input_symbol[RING];
  real sent_phase[RING][NPOL][P];

  // results of the current scenario
  int errors;
  int data_checks;
  int phase_checks;
  int slips;
  real worst_error;
  real error_square_sum;
  int adapt_checks;
  real adapt_worst;
  int sat_seen;
  int large_errors;

  // training windows of the current scenario
  real known_limit;
  int known_blocks;
  int known_failures;
  real known_worst;
  real known_square_sum;
  int quadrant_slips;
  int last_quadrant[NPOL];

  // pilot slip correction of the current scenario
  int corrections;
  int pilots_checked;  // pilot flags over both polarizations
  int pilots_wrong;
  int wrong_blocks;  // blocks a quarter turn off outside the time a correction may take
  int slipped_blocks[4];  // blocks a quarter turn off after each forced slip

  // 64-bit linear congruential generator, upper 32 bits
  function automatic int unsigned next_random();
    random_state = random_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return random_state[63:32];
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'(next_random()) + 1.0) / 4294967297.0;
    u2 = real'(next_random()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int urand(int range);
    return int'(next_random() % 32'(range));
  endfunction

  function automatic real wrap_pi(real x);
    while (x > PI) x -= 2.0 * PI;
    while (x <= -PI) x += 2.0 * PI;
    return x;
  endfunction

  function automatic real wrap_quarter(real x);
    while (x > PI / 4.0) x -= PI / 2.0;
    while (x <= -PI / 4.0) x += PI / 2.0;
    return x;
  endfunction

  function automatic int clip_symbol(real x);
    int value;
    value = int'(x);
    if (value > 2 ** (SYM_W - 1) - 1) value = 2 ** (SYM_W - 1) - 1;
    if (value < -(2 ** (SYM_W - 1))) value = -(2 ** (SYM_W - 1));
    return value;
  endfunction

  function automatic real true_phase(int pol, longint symbol);
    real theta;
    theta = scenario.theta0 + scenario.ramp * real'(symbol) + 0.4 * real'(pol);
    if (scenario.step_symbol >= 0 && symbol >= scenario.step_symbol) theta += scenario.step;
    if (scenario.step2_symbol >= 0 && symbol >= scenario.step2_symbol) theta += scenario.step2;
    for (int index = 0; index < 4; index++)
      if (scenario.slip_symbol[index] >= 0 && symbol >= scenario.slip_symbol[index])
        theta += scenario.slip_turn[index];
    return theta;
  endfunction

  // A window that holds a phase step, a mode change or a word that was not clean is excluded
  // from the accuracy figures, though its data is still compared bit for bit.
  function automatic int near_event(longint first_symbol);
    longint last_symbol;
    last_symbol  = first_symbol + BLOCK - 1 + 9;
    first_symbol = first_symbol - 8;
    if (scenario.step_symbol >= 0 && scenario.step_symbol > first_symbol - 16 &&
        scenario.step_symbol <= last_symbol + 16)
      return 1;
    if (scenario.step2_symbol >= 0 && scenario.step2_symbol > first_symbol - 16 &&
        scenario.step2_symbol <= last_symbol + 16)
      return 1;
    if (scenario.switch_cycle >= 0 && longint'(scenario.switch_cycle) * P > first_symbol - 2 * P &&
        longint'(scenario.switch_cycle) * P <= last_symbol + 2 * P)
      return 1;
    if (scenario.noise_in_freeze && longint'(scenario.freeze_from - 16) * P <= last_symbol + 2 * P &&
        longint'(scenario.freeze_to) * P > first_symbol - 2 * P)
      return 1;
    return 0;
  endfunction

  // TRAINING AND PILOTS
  function automatic longint frame_position(longint symbol);
    if (scenario.known_level == 0 || symbol < scenario.known_first) return -1;
    return (symbol - scenario.known_first) % scenario.known_period;
  endfunction

  function automatic int is_known(longint symbol);
    longint position;
    position = frame_position(symbol);
    if (position < 0) return 0;
    return position < TRAINING || position % PILOT_SPACING == 0;
  endfunction

  // every symbol of the window of the block starting at first_symbol is training
  // PILOTS
  // The pilot positions follow the sideband position, which is the symbol count modulo the
  // superframe.
  function automatic int pilot_index(longint symbol);
    int position;
    position = int'(symbol % SF_SYMBOLS);
    if (position < TRAINING || position % PILOT_SPACING != 0) return -1;
    return position / PILOT_SPACING - 4;
  endfunction

  function automatic longint next_pilot(longint symbol);
    for (longint index = symbol; index < symbol + SF_SYMBOLS; index++)
      if (pilot_index(index) >= 0) return index;
    return -1;
  endfunction

  // Last symbol of the block of the second pilot at or after a slip, after which the output
  // must be back in its quadrant
  function automatic longint correction_due(longint symbol);
    longint second;
    second = next_pilot(next_pilot(symbol) + 1);
    return (second / BLOCK) * BLOCK + BLOCK - 1;
  endfunction

  function automatic int slip_window(longint first_symbol);
    for (int index = 0; index < 4; index++) begin
      if (scenario.slip_symbol[index] < 0) continue;
      if (first_symbol + BLOCK > longint'(scenario.slip_symbol[index]) - BLOCK &&
          first_symbol <= correction_due(scenario.slip_symbol[index]))
        return index;
    end
    return -1;
  endfunction

  function automatic int training_window(longint first_symbol);
    longint position;
    position = frame_position(first_symbol - 8);
    return position >= 0 && position + WINDOW - 1 < TRAINING;
  endfunction

  // The initial quadrant must come before the first event that the absolute quadrant check
  // covers, or it is measured across that event. Its clock is fixed, so at larger P the events
  // move on by whole superframes, which keeps their places against the pilots and the training.
  function automatic int after_quadrant(int first_symbol);
    int shift;
    shift = 0;
    while (first_symbol + shift < QUADRANT_CYCLE * P) shift += SF_SYMBOLS;
    return shift;
  endfunction

  // INPUT WORD
  task automatic drive_word(input int quadrant_valid, input int quadrant_x, input int quadrant_y);
    int  valid;
    int  clean;
    int  commit;
    int  freeze;
    int  noise;
    int  cfg_mode;
    int  cfg_enable;
    int  slot;
    int  mode;
    real amplitude;
    real sigma;
    real energy;

    slot = cycle % RING;
    valid = !(scenario.invalid_every > 0 && cycle % scenario.invalid_every == scenario.invalid_every - 1);
    clean = valid && !(scenario.unclean_every > 0 && cycle % scenario.unclean_every == 5);
    commit = (cycle == 0) || (cycle == scenario.switch_cycle);
    if (cycle == scenario.switch_cycle) mode_now = 1 - mode_now;
    mode = mode_now;
    freeze = (cycle >= scenario.freeze_from && cycle < scenario.freeze_to);
    // The hold is decided 15 clocks after a word enters, so the noise leads the freeze.
    noise = scenario.noise_in_freeze && cycle >= scenario.freeze_from - 15 &&
        cycle < scenario.freeze_to - 17;

    // The configuration bus is scrambled outside commits, which the unit must ignore.
    cfg_mode = commit ? mode : urand(2);
    cfg_enable = commit ? scenario.enable : urand(2);
    ctrl_all_cfg = '0;
    ctrl_all_cfg.mode_16qam = cfg_mode[0];
    ctrl_all_cfg.cpr_enable = cfg_enable[0];
    ctrl_all_cfg.cd_value = 16'(urand(65536));
    ctrl_all_seq = '0;
    ctrl_all_seq.freeze = freeze[0];

    foe_cpr_sb = '0;
    foe_cpr_sb.valid = valid[0];
    foe_cpr_sb.clean = clean[0];
    foe_cpr_sb.tag = urand(2) == 1;
    foe_cpr_sb.commit = commit[0];
    foe_cpr_sb.pos_valid = 1'b1;
    foe_cpr_sb.pos = SF_POS_W'(cycle * P);

    frame_cpr_ref_map = 2'(scenario.ref_map);
    frame_cpr_quadrant = {2'(quadrant_y), 2'(quadrant_x)};
    frame_cpr_quadrant_valid = quadrant_valid[0];

    energy = mode ? 10.0 * 256.0 * 256.0 : 2.0 * 512.0 * 512.0;
    sigma = $sqrt(
        energy / 2.0 / (10.0 ** ((mode ? scenario.esn0_qam_db : scenario.esn0_qpsk_db) / 10.0)));
    amplitude = scenario.scale;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        int  level_re;
        int  level_im;
        real theta;
        real re;
        real im;
        int pilot;
        pilot = pilot_index(longint'(cycle) * P + lane);
        if (pilot >= 0) begin
          int bits;
          int amplitude_level;
          bits = cpr_ref_pilot_bits(pol ^ (scenario.ref_map >> 1), pilot);
          amplitude_level = mode ? 768 : 512;
          level_re = bits[0] ? -amplitude_level : amplitude_level;
          level_im = (bits[1] ^ scenario.ref_map[0]) ? -amplitude_level : amplitude_level;
          if (scenario.pilot_kick && pilot % 7 == 3 &&
              slip_window(longint'(cycle) * P + lane) < 0 &&
              slip_window(longint'(cycle) * P + lane - 2 * PILOT_SPACING) < 0 &&
              slip_window(longint'(cycle) * P + lane + 2 * PILOT_SPACING) < 0) begin
            int turned;
            turned   = level_re;
            level_re = -level_im;
            level_im = turned;
          end
        end else if (is_known(longint'(cycle) * P + lane)) begin
          level_re = urand(2) ? scenario.known_level : -scenario.known_level;
          level_im = urand(2) ? scenario.known_level : -scenario.known_level;
        end else if (mode) begin
          level_re = (2 * urand(4) - 3) * 256;
          level_im = (2 * urand(4) - 3) * 256;
        end else begin
          level_re = urand(2) ? 512 : -512;
          level_im = urand(2) ? 512 : -512;
        end
        theta = true_phase(pol, longint'(cycle) * P + lane);
        re = amplitude * (level_re * $cos(theta) - level_im * $sin(theta)) + sigma * gauss();
        im = amplitude * (level_re * $sin(theta) + level_im * $cos(theta)) + sigma * gauss();
        if (!valid) begin
          re = real'(urand(2 ** SYM_W)) - real'(2 ** (SYM_W - 1));
          im = real'(urand(2 ** SYM_W)) - real'(2 ** (SYM_W - 1));
        end else if (noise) begin
          re = real'(urand(2048)) - 1024.0;
          im = real'(urand(2048)) - 1024.0;
        end
        foe_cpr_data[pol][lane].re = SYM_W'(clip_symbol(re));
        foe_cpr_data[pol][lane].im = SYM_W'(clip_symbol(im));
        sent_symbol[slot][pol][lane].re = SYM_W'(level_re);
        sent_symbol[slot][pol][lane].im = SYM_W'(level_im);
        sent_phase[slot][pol][lane] = theta;
        cpr_ref_symbol(pol, lane, clip_symbol(re), clip_symbol(im));
      end
    end
    input_symbol[slot] = foe_cpr_data;

    cpr_ref_cycle(valid, clean, int'(foe_cpr_sb.tag), commit, 1, int'(foe_cpr_sb.pos), cfg_mode,
                  cfg_enable, freeze, quadrant_valid, quadrant_x, quadrant_y, scenario.ref_map, 0);
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    int expected_sb;
    int expected_sat;
    int expected_valid;
    int slot;
    longint word;

    expected_sb = cpr_ref_out_sb();
    if ({cpr_demap_sb.pos, cpr_demap_sb.pos_valid, cpr_demap_sb.commit, cpr_demap_sb.tag,
         cpr_demap_sb.clean, cpr_demap_sb.valid} !== 19'(expected_sb)) begin
      errors++;
      $error("%s cycle %0d: sideband %h, expected %h", scenario.name, cycle, {
             cpr_demap_sb.pos, cpr_demap_sb.pos_valid, cpr_demap_sb.commit, cpr_demap_sb.tag,
             cpr_demap_sb.clean, cpr_demap_sb.valid}, expected_sb);
    end

    expected_sat = cpr_ref_out_sat();
    if (cpr_ctrl_sat !== expected_sat[0]) begin
      errors++;
      $error("%s cycle %0d: saturation %b, expected %0d", scenario.name, cycle, cpr_ctrl_sat,
             expected_sat);
    end
    if (cpr_ctrl_sat) sat_seen++;

    if (int'(cpr_ctrl_slips) != cpr_ref_out_slips()) begin
      errors++;
      $error("%s cycle %0d: slips %0d, expected %0d", scenario.name, cycle, cpr_ctrl_slips,
             cpr_ref_out_slips());
    end
    corrections += int'(cpr_ctrl_slips);

    // pilot flags of the lock indication
    if (int'(cpr_lock_corrected[0]) + int'(cpr_lock_corrected[1]) != int'(cpr_ctrl_slips)) begin
      errors++;
      $error("%s cycle %0d: corrections %b against slips %0d", scenario.name, cycle,
             cpr_lock_corrected, cpr_ctrl_slips);
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      if ($countones(cpr_lock_checked[pol]) != cpr_ref_out_checked(pol) ||
          $countones(cpr_lock_wrong[pol]) != cpr_ref_out_wrong(pol)) begin
        errors++;
        $error("%s cycle %0d: pol %0d pilots measured %b wrong %b, expected %0d and %0d",
               scenario.name, cycle, pol, cpr_lock_checked[pol], cpr_lock_wrong[pol],
               cpr_ref_out_checked(pol), cpr_ref_out_wrong(pol));
      end
      pilots_checked += $countones(cpr_lock_checked[pol]);
      pilots_wrong += $countones(cpr_lock_wrong[pol]);
    end

    // early estimates
    for (int block = 0; block < NBLOCK; block++) begin
      expected_valid = cpr_ref_adapt_valid(block);
      if (cpr_adapt_phase_valid[block] !== expected_valid[0]) begin
        errors++;
        $error("%s cycle %0d: early valid %0d is %b", scenario.name, cycle, block,
               cpr_adapt_phase_valid[block]);
      end
      if (cpr_ref_adapt_valid(block) != 0) begin
        for (int pol = 0; pol < NPOL; pol++) begin
          if (int'(cpr_adapt_phase[pol][block]) != cpr_ref_adapt_phase(pol, block)) begin
            errors++;
            $error("%s cycle %0d: early phase %0d/%0d is %0d, expected %0d", scenario.name, cycle,
                   pol, block, cpr_adapt_phase[pol][block], cpr_ref_adapt_phase(pol, block));
          end
          if (scenario.accuracy && scenario.enable && cycle - 16 > 8 && !near_event(
                  longint'(cycle - 16) * P + BLOCK * block
              )) begin
            real estimate;
            real truth;
            real error;
            estimate = 2.0 * PI * real'(cpr_adapt_phase[pol][block]) / 1024.0;
            truth = sent_phase[(cycle-16)%RING][pol][BLOCK*block+8];
            error = wrap_quarter(estimate - truth);
            if (error < 0) error = -error;
            if (error > adapt_worst) adapt_worst = error;
            adapt_checks++;
          end
        end
      end
    end

    if (cycle < CPR_DEPTH) return;
    word = cycle - CPR_DEPTH;
    slot = int'(word % RING);

    if (!cpr_demap_sb.clean) return;

    // bit-exact data
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        if (int'(cpr_demap_data[pol][lane].re) != cpr_ref_out_re(
                pol, lane
            ) || int'(cpr_demap_data[pol][lane].im) != cpr_ref_out_im(
                pol, lane
            )) begin
          errors++;
          if (errors < 20)
            $error(
                "%s word %0d pol %0d lane %0d: (%0d, %0d), expected (%0d, %0d)",
                scenario.name,
                word,
                pol,
                lane,
                int'(cpr_demap_data[pol][lane].re),
                int'(cpr_demap_data[pol][lane].im),
                cpr_ref_out_re(
                    pol, lane
                ),
                cpr_ref_out_im(
                    pol, lane
                )
            );
        end
        data_checks++;
      end
    end

    // bypass is checked against the input itself
    if (!scenario.enable && scenario.switch_cycle < 0 && cpr_demap_data !== input_symbol[slot]) begin
      errors++;
      $error("%s word %0d: bypass changed the symbols", scenario.name, word);
    end

    if (scenario.known_level != 0) measure_known(word, slot);
    if (scenario.expected_slips >= 0) measure_slips(word, slot);

    // The residual sums also feed the quadrant pulse, so they run in every scenario with the
    // phase search enabled, including those without accuracy figures.
    if (!scenario.enable) return;

    // residual phase of every block against the injected phase
    for (int pol = 0; pol < NPOL; pol++) begin
      real word_re;
      real word_im;
      word_re = 0.0;
      word_im = 0.0;
      for (int block = 0; block < NBLOCK; block++) begin
        real sum_re;
        real sum_im;
        real residual;
        real phase_error;
        int  model_phase;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int lane = BLOCK * block; lane < BLOCK * (block + 1); lane++) begin
          real out_re;
          real out_im;
          real ref_re;
          real ref_im;
          out_re = real'(cpr_demap_data[pol][lane].re);
          out_im = real'(cpr_demap_data[pol][lane].im);
          ref_re = real'(sent_symbol[slot][pol][lane].re);
          ref_im = real'(sent_symbol[slot][pol][lane].im);
          sum_re += out_re * ref_re + out_im * ref_im;
          sum_im += out_im * ref_re - out_re * ref_im;
        end
        word_re += sum_re;
        word_im += sum_im;
        if (!scenario.accuracy || word < 8 || near_event(word * P + BLOCK * block)) continue;

        residual = $atan2(sum_im, sum_re);
        model_phase = cpr_ref_out_phase(pol, block);
        phase_error =
            wrap_pi(2.0 * PI * real'(model_phase) / 1024.0 - sent_phase[slot][pol][BLOCK*block+8]);
        if (!quadrant_done) begin
          residual = wrap_quarter(residual);
          phase_error = wrap_quarter(phase_error);
        end
        if (residual < 0) residual = -residual;
        if (phase_error < 0) phase_error = -phase_error;
        if (residual > PI / 4.0) begin
          slips++;
          if (slips < 10)
            $error(
                "%s word %0d pol %0d block %0d: residual %f rad, a slip",
                scenario.name,
                word,
                pol,
                block,
                residual
            );
        end
        if (phase_error > 0.25) large_errors++;
        if (phase_error > 0.25 && large_errors <= 5)
          $display(
              "%s word %0d pol %0d block %0d: phase error %f rad (model phase %0d)",
              scenario.name,
              word,
              pol,
              block,
              phase_error,
              model_phase
          );
        if (phase_error > worst_error) worst_error = phase_error;
        error_square_sum += phase_error * phase_error;
        phase_checks++;
      end
      residual_sum_re[pol] += word_re;
      residual_sum_im[pol] += word_im;
    end
    residual_words++;
  endtask

  // Phase the unit applied to a block, read from its output against its input, less the
  // injected phase of the block centre
  function automatic real applied_error(input int slot, input int pol, input int block);
    real sum_re;
    real sum_im;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int lane = BLOCK * block; lane < BLOCK * (block + 1); lane++) begin
      real in_re;
      real in_im;
      real out_re;
      real out_im;
      in_re  = real'(input_symbol[slot][pol][lane].re);
      in_im  = real'(input_symbol[slot][pol][lane].im);
      out_re = real'(cpr_demap_data[pol][lane].re);
      out_im = real'(cpr_demap_data[pol][lane].im);
      sum_re += in_re * out_re + in_im * out_im;
      sum_im += in_im * out_re - in_re * out_im;
    end
    return wrap_pi($atan2(sum_im, sum_re) - sent_phase[slot][pol][BLOCK*block+8]);
  endfunction

  function automatic int quadrant_of(input real error);
    int quadrant;
    quadrant = int'($floor(error / (PI / 2.0) + 0.5));
    return ((quadrant % 4) + 4) % 4;
  endfunction

  // APPLIED PHASE AGAINST THE INJECTED PHASE
  // The phase applied to a block is read from the output against the input, so this check
  // does not lean on the reference model.
  task automatic measure_known(input longint word, input int slot);
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int block = 0; block < NBLOCK; block++) begin
        longint first_symbol;
        real error;
        real folded;
        int quadrant;
        first_symbol = word * P + BLOCK * block;
        if (word < 8 || !quadrant_done) continue;
        error = applied_error(slot, pol, block);

        // quadrant slips over training and data
        quadrant = quadrant_of(error);
        if (last_quadrant[pol] >= 0 && quadrant != last_quadrant[pol]) begin
          quadrant_slips++;
          if (scenario.known_check && quadrant_slips < 10)
            $error(
                "%s word %0d pol %0d block %0d: quadrant %0d after %0d",
                scenario.name,
                word,
                pol,
                block,
                quadrant,
                last_quadrant[pol]
            );
        end
        last_quadrant[pol] = quadrant;

        if (!training_window(first_symbol)) continue;
        folded = wrap_quarter(error);
        if (folded < 0) folded = -folded;
        if (folded > known_worst) known_worst = folded;
        known_square_sum += folded * folded;
        known_blocks++;
        if (scenario.known_check && folded > known_limit) begin
          known_failures++;
          if (known_failures < 10)
            $error(
                "%s word %0d pol %0d block %0d: training phase error %f rad",
                scenario.name,
                word,
                pol,
                block,
                folded
            );
        end
      end
    end
  endtask

  // ABSOLUTE QUADRANT OF THE APPLIED PHASE
  // Outside the time that the pilots may take to correct a forced slip, the phase applied to
  // every block must lie in the quadrant of the injected phase.
  task automatic measure_slips(input longint word, input int slot);
    if (word < 8 || !quadrant_done) return;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int block = 0; block < NBLOCK; block++) begin
        int quadrant;
        int window;
        quadrant = quadrant_of(applied_error(slot, pol, block));
        if (quadrant == 0) continue;
        window = slip_window(word * P + BLOCK * block);
        if (window >= 0) begin
          slipped_blocks[window]++;
        end else begin
          wrong_blocks++;
          if (wrong_blocks < 10)
            $error("%s word %0d pol %0d block %0d: a quarter turn %0d off with no slip to correct",
                   scenario.name, word, pol, block, quadrant);
        end
      end
    end
  endtask

  // QUADRANT AS THE FRAME UNIT WOULD SET IT
  function automatic int measured_quadrant(int pol);
    real angle;
    int  quadrant;
    angle = $atan2(residual_sum_im[pol], residual_sum_re[pol]);
    quadrant = int'($floor(angle / (PI / 2.0) + 0.5));
    return ((quadrant % 4) + 4) % 4;
  endfunction

  // ONE SCENARIO
  task automatic run(input scenario_t next);
    int  words;
    int  quadrant_valid;
    int  quadrant_x;
    int  quadrant_y;
    real rms;

    scenario = next;
    mode_now = scenario.mode_16qam;
    words = scenario.symbols / P;
    errors = 0;
    data_checks = 0;
    phase_checks = 0;
    slips = 0;
    worst_error = 0.0;
    error_square_sum = 0.0;
    adapt_checks = 0;
    adapt_worst = 0.0;
    sat_seen = 0;
    large_errors = 0;
    quadrant_done = 0;
    quadrant_set_cycle = QUADRANT_CYCLE;
    residual_words = 0;
    for (int pol = 0; pol < NPOL; pol++) begin
      residual_sum_re[pol] = 0.0;
      residual_sum_im[pol] = 0.0;
      last_quadrant[pol]   = -1;
    end
    known_blocks = 0;
    known_failures = 0;
    known_worst = 0.0;
    known_square_sum = 0.0;
    quadrant_slips = 0;
    corrections = 0;
    pilots_checked = 0;
    pilots_wrong = 0;
    wrong_blocks = 0;
    slipped_blocks = '{0, 0, 0, 0};

    // Half a fine step plus five deviations of a 33-symbol estimate on corner points.
    known_limit = FINE_STEP / 2.0 +
        5.0 * $sqrt(10.0 * 256.0 * 256.0 / 2.0 / (10.0 ** (scenario.esn0_qam_db / 10.0))) /
        (768.0 * $sqrt(2.0) * $sqrt(real'(WINDOW)));

    // reset in the middle of the previous traffic
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    cpr_ref_reset(P);
    cycle = 0;
    rst_n = 1'b1;

    for (cycle = 0; cycle < words + CPR_DEPTH + 2; cycle++) begin
      quadrant_valid = 0;
      quadrant_x = 0;
      quadrant_y = 0;
      if (cycle == quadrant_set_cycle) begin
        quadrant_valid = 1;
        quadrant_x = measured_quadrant(0);
        quadrant_y = measured_quadrant(1);
      end
      if (cycle == quadrant_set_cycle + 12) begin
        quadrant_done = 1;
      end
      drive_word(quadrant_valid, quadrant_x, quadrant_y);
      check_outputs();
      @(negedge clk);
    end

    rms = phase_checks > 0 ? $sqrt(error_square_sum / real'(phase_checks)) : 0.0;
    $display(
        "%-14s words %5d  data %7d  blocks %6d  rms %.4f rad  worst %.4f rad  over 0.25 rad %0d  early worst %.4f rad  slips %0d  sat words %0d  errors %0d",
        scenario.name, words, data_checks, phase_checks, rms, worst_error, large_errors,
        adapt_worst, slips, sat_seen, errors);

    if (errors != 0) $fatal(1, "%s: %0d mismatches against the reference", scenario.name, errors);
    if (data_checks == 0) $fatal(1, "%s: no clean word was compared", scenario.name);
    if (slips != 0) $fatal(1, "%s: %0d blocks slipped", scenario.name, slips);
    if (scenario.accuracy && scenario.enable) begin
      if (phase_checks < words / 2) $fatal(1, "%s: too few blocks checked", scenario.name);
      if (worst_error > scenario.worst_limit)
        $fatal(1, "%s: phase error %f rad", scenario.name, worst_error);
      if (rms > 0.06) $fatal(1, "%s: rms phase error %f rad", scenario.name, rms);
      if (adapt_worst > scenario.worst_limit)
        $fatal(1, "%s: early phase error %f rad", scenario.name, adapt_worst);
    end
    if (scenario.scale <= 1.0 && sat_seen != 0)
      $fatal(1, "%s: saturation on in-range input", scenario.name);
    if (scenario.scale > 1.0 && sat_seen == 0)
      $fatal(1, "%s: overload did not saturate", scenario.name);

    if (scenario.known_level != 0) check_known(words);
    if (scenario.expected_slips >= 0) begin
      $display(
          "%-14s corrections %0d (expected %0d)  blocks off after the slips %0d %0d %0d %0d  blocks off elsewhere %0d  pilots %0d, %0d wrong",
          scenario.name, corrections, scenario.expected_slips, slipped_blocks[0],
          slipped_blocks[1], slipped_blocks[2], slipped_blocks[3], wrong_blocks, pilots_checked,
          pilots_wrong);
      if (scenario.expected_slips > 0 && pilots_wrong < 2 * scenario.expected_slips)
        $fatal(1, "%s: %0d pilots flagged wrong for %0d corrections", scenario.name, pilots_wrong,
               scenario.expected_slips);
      if (corrections != scenario.expected_slips)
        $fatal(1, "%s: %0d corrections, expected %0d", scenario.name, corrections,
               scenario.expected_slips);
      if (wrong_blocks != 0)
        $fatal(1, "%s: %0d blocks a quarter turn off outside the correction time", scenario.name,
               wrong_blocks);
      for (int index = 0; index < 4; index++)
        if (scenario.slip_symbol[index] >= 0 && slipped_blocks[index] == 0)
          $fatal(1, "%s: step %0d did not slip the unwrap", scenario.name, index);
    end
  endtask

  task automatic check_known(input int words);
    int    expected;
    real   rms;
    string note;

    expected = 0;
    for (longint word = 8; word < words; word++)
      for (int block = 0; block < NBLOCK; block++)
        if (word + CPR_DEPTH > quadrant_set_cycle + 12 && training_window(word * P + BLOCK * block))
          expected += NPOL;

    rms  = known_blocks > 0 ? $sqrt(known_square_sum / real'(known_blocks)) : 0.0;
    note = scenario.known_check ? "" : "  (reported only)";
    $display(
        "%-14s training level %0d  windows %0d  rms %.4f rad  worst %.4f rad  limit %.4f rad  quadrant slips %0d%s",
        scenario.name, scenario.known_level, known_blocks, rms, known_worst, known_limit,
        quadrant_slips, note);

    if (known_blocks < expected)
      $fatal(
          1,
          "%s: %0d training windows measured, %0d expected",
          scenario.name,
          known_blocks,
          expected
      );
    if (!scenario.known_check) return;
    if (known_failures != 0 || known_worst > known_limit)
      $fatal(1, "%s: training phase error %f rad", scenario.name, known_worst);
    if (quadrant_slips != 0) $fatal(1, "%s: %0d quadrant slips", scenario.name, quadrant_slips);
  endtask

  function automatic scenario_t base(string name, int mode_16qam, int symbols);
    scenario_t s;
    s.name = name;
    s.mode_16qam = mode_16qam;
    s.enable = 1;
    s.esn0_qpsk_db = 14.0;
    s.esn0_qam_db = 20.0;
    s.worst_limit = 0.25;
    s.scale = 1.0;
    s.theta0 = 0.3;
    s.ramp = 0.0;
    s.step_symbol = -1;
    s.step = 0.0;
    s.step2_symbol = -1;
    s.step2 = 0.0;
    s.symbols = symbols;
    s.invalid_every = 0;
    s.unclean_every = 0;
    s.freeze_from = -1;
    s.freeze_to = -1;
    s.noise_in_freeze = 0;
    s.switch_cycle = -1;
    s.accuracy = 1;
    s.known_level = 0;
    s.known_first = -1;
    s.known_period = 0;
    s.known_check = 1;
    s.ref_map = 0;
    s.slip_symbol = '{-1, -1, -1, -1};
    s.slip_turn = '{0.0, 0.0, 0.0, 0.0};
    s.pilot_kick = 0;
    s.expected_slips = -1;
    return s;
  endfunction

  real training_phase[4] = '{0.05, 0.46, 0.8, 1.3};
  real training_esn0 [4] = '{20.0, 20.0, 20.0, 17.0};

  initial begin
    scenario_t s;
    string test_name;
    int shift;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // "search" runs every scenario but the pilot slips, "default" runs them all
    if (!$value$plusargs("test=%s", test_name)) test_name = "default";
    $display("kd_cpr unit test, P = %0d, seed %0d", P, seed);
    random_state = {32'h9e3779b9, seed};
    rst_n = 1'b0;
    total_cycles = 0;
    foe_cpr_data = '0;
    foe_cpr_sb = '0;
    ctrl_all_cfg = '0;
    ctrl_all_seq = '0;
    frame_cpr_ref_map = '0;
    frame_cpr_quadrant = '0;
    frame_cpr_quadrant_valid = 1'b0;
    cycle = 0;
    scenario = base("idle", 0, 0);
    repeat (4) @(negedge clk);

    // Scenarios without symbol events are given in words, so the absolute quadrant check and
    // the events in clocks fall inside them at every P.
    s = base("qpsk_const", 0, 500 * P);
    list.push_back(s);

    s = base("qam_const", 1, 500 * P);
    s.theta0 = 1.2;
    list.push_back(s);

    // steps across a quadrant edge, inside a block and on a word boundary
    shift = after_quadrant(3 * 1024);
    s = base("qam_steps", 1, 12000 + shift);
    s.theta0 = 1.35;
    s.step_symbol = 4005 + shift;
    s.step = 0.35;
    s.step2_symbol = 8 * 1024 + shift;
    s.step2 = -0.6;
    list.push_back(s);

    s = base("qpsk_steps", 0, 12000 + shift);
    s.theta0 = -0.2;
    s.step_symbol = 3 * 1024 + shift;
    s.step = 0.45;
    s.step2_symbol = 7001 + shift;
    s.step2 = -0.55;
    list.push_back(s);

    // slow ramps through several quarter turns
    s = base("qam_ramp_up", 1, 48000);
    s.ramp = 2.5 * 2.0 * PI / 48000.0;
    list.push_back(s);

    s = base("qpsk_ramp_down", 0, 32000);
    s.theta0 = 0.7;
    s.ramp = -1.5 * 2.0 * PI / 32000.0;
    list.push_back(s);

    s = base("qam_ramp_fast", 1, 24000);
    s.ramp = 2.0e-3;
    list.push_back(s);

    // gaps, unclean words and a freeze on a ramp
    // The ramp is set per clock, because a freeze of 20 clocks over 3e-4 rad per symbol at
    // P = 128 moves the phase by more than the unwrap can follow across a hold.
    s = base("qam_gaps", 1, 1500 * P);
    s.ramp = 3.0e-4 * 16.0 / real'(P);
    s.invalid_every = 97;
    s.unclean_every = 61;
    s.freeze_from = 400;
    s.freeze_to = 420;
    list.push_back(s);

    s = base("qam_los", 1, 1000 * P);
    s.theta0 = 0.7;
    s.freeze_from = 300;
    s.freeze_to = 340;
    s.noise_in_freeze = 1;
    list.push_back(s);

    // 16QAM at the operating point, where single blocks can be far off but must not slip
    s = base("qam_14db", 1, 32000);
    s.esn0_qam_db = 14.0;
    s.ramp = 1.0e-4;
    s.worst_limit = PI / 4.0;
    list.push_back(s);

    s = base("qpsk_to_qam", 0, 750 * P);
    s.switch_cycle = 300;
    s.ramp = -2.0e-4;
    list.push_back(s);

    s = base("bypass", 1, 4000);
    s.enable = 0;
    s.accuracy = 0;
    list.push_back(s);

    s = base("overload", 0, 4000);
    s.scale = 7.0;  // symbols at the rail of the word, which only an overload reaches
    s.theta0 = 0.6;
    s.accuracy = 0;
    list.push_back(s);

    // Forced slips: steps of a quarter or half turn, alone or with a small extra angle, inside one
    // symbol. The search sees only the extra angle, so the unwrap keeps the old quadrant. Single
    // pilots a quarter off must not correct anything. Every reference map is covered.
    shift = after_quadrant(4000);
    for (int map = 0; map < 4 && test_name != "search"; map++) begin
      s = base($sformatf("pilot_slip_%0d", map), 0, 28000 + shift);
      s.esn0_qpsk_db = 12.0;
      s.theta0 = 0.2 + 0.3 * real'(map);
      s.accuracy = 0;
      s.ref_map = map;
      s.slip_symbol = '{
          4000 + 37 * map + shift,
          9300 + 11 * map + shift,
          16399 + shift,
          22000 + 5 * map + shift
      };
      s.slip_turn = '{PI / 2.0 + 0.2, -PI / 2.0, PI, -PI / 2.0 - 0.15};
      s.pilot_kick = 1;
      s.expected_slips = 8;
      list.push_back(s);
    end

    unwrap_hold = 1'b1;
    unwrap_raw = '0;
    unwrap_quadrant = '0;
    unwrap_quadrant_valid = 1'b0;
    run_unwrap(20000);

    foreach (list[index]) run(list[index]);

    // 16QAM training on corner points, then the same windows with QPSK points at mean power
    // The training starts on lanes 5, 10 and 15, and both runs of a pair see the same signs and
    // noise because the generator is rewound.
    foreach (training_phase[index]) begin
      logic [63:0] state;
      shift = after_quadrant(2405);
      s = base($sformatf("train_corner_%0d", index), 1, 13312 + shift);
      s.theta0 = training_phase[index];
      s.esn0_qam_db = training_esn0[index];
      s.known_level = 768;
      s.known_first = 2405 + shift;
      s.known_period = 4101;
      state = random_state;
      run(s);

      s.name = $sformatf("train_qpsk_%0d", index);
      s.known_level = 572;
      s.accuracy = 0;
      s.known_check = 0;
      random_state = state;
      run(s);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
