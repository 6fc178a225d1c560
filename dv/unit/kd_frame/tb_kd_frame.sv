// Unit testbench of kd_frame with a symbol-level channel model.
module tb_kd_frame;
  import kd_pkg::*;
  import kd_seq_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int CPR_DELAY = FOE_DEPTH + CPR_DEPTH;
  localparam int ALIGN_DELAY = 4;  // kd_mimo applies a new setting four words later
  localparam int POS_DELAY = 1;
  localparam int MAX_SF = 40;
  localparam int NSYM = MAX_SF * SF_SYMBOLS;
  localparam int HISTORY = 8;
  localparam longint WATCHDOG = 64'd80 * SF_WORDS;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  kd_sym_t     [    NPOL-1:0][      P-1:0] mimo_frame_data;
  kd_sb_t                                  mimo_frame_sb;
  kd_sym_t     [    NPOL-1:0][      P-1:0] cpr_frame_data;
  kd_sb_t                                  cpr_frame_sb;
  kd_cfg_t                                 ctrl_all_cfg;
  kd_seq_t                                 ctrl_all_seq;
  logic        [SF_POS_W-1:0]              frame_mimo_pos;
  logic                                    frame_mimo_pos_valid;
  logic        [    NPOL-1:0][        2:0] frame_mimo_align;
  logic signed [   NCO_W-1:0]              frame_foe_coarse_inc;
  logic                                    frame_foe_coarse_valid;
  logic        [    NPOL-1:0][        1:0] frame_cpr_quadrant;
  logic                                    frame_cpr_quadrant_valid;
  logic        [               1:0]        frame_cpr_ref_map;
  logic                                    frame_demap_swap;
  logic                                    frame_demap_conj;
  logic        [    NPOL-1:0][SCALE_W-1:0] frame_demap_scale;
  logic                                    frame_demap_locked;
  logic                                    frame_adapt_same_pol;
  logic                                    adapt_frame_reinit = 1'b0;
  logic                                    frame_ctrl_lock_lost;
  logic                                    frame_ctrl_lock_gained;
  logic                                    frame_ctrl_detected;
  logic        [    NPOL-1:0][  SNR_W-1:0] frame_ctrl_snr;

  kd_frame u_dut (.*);


  // SCENARIO
  // A wrong link delivers symbols that pass the training checks on the MIMO side but are not the
  // ones the phase-search output should carry: conjugated, one symbol late, or half of each
  // neighbour as after a T/2 timing error under static taps.
  typedef enum int {
    FAULT_NONE,
    FAULT_CONJ,
    FAULT_SHIFT,
    FAULT_HALF
  } fault_e;

  int mode_16qam;
  real esn0_db;
  real omega;  // rad per symbol
  real phase[NPOL];
  int swap;
  int conj;
  int skew_y;  // Y output runs this many symbols ahead
  real leak;  // amplitude of the other polarization on each MIMO output
  real leak_phase;
  int quadrant[NPOL];
  int early;  // symbols before each training that repeat the end of the first half
  longint base;  // transmitted index of stream symbol 0
  bit corrupt_sf[MAX_SF];
  bit nonclean_sf[MAX_SF];
  int failures;
  bit same_source;  // both outputs carry polarization X
  real cpr_gain;  // phase-search output amplitude against the grid
  real cpr_esn0_db;  // Es/N0 at the phase-search output, 200 for none
  fault_e cpr_fault;  // wrong link at the phase-search output
  longint fault_cycle;  // first word built with the fault
  real cpr_omega;  // frequency residual that kd_cpr follows block by block, rad per symbol
  int cpr_slip_every;  // a slip that turns two pilots starts on every this many pilots, 0 for none

  // TRANSMITTER
  logic [3:0] data_bits[NPOL][];

  task automatic make_data();
    logic [30:0] state;
    for (int pol = 0; pol < NPOL; pol++) begin
      data_bits[pol] = new[NSYM];
      state = (pol == 0) ? 31'h2545_F491 : 31'h1D87_2B41;
      for (int sym = 0; sym < NSYM; sym++) begin
        logic [3:0] bits;
        for (int bit_index = 0; bit_index < 4; bit_index++) begin
          bits[bit_index] = state[30] ^ state[27];
          state = {state[29:0], bits[bit_index]};
        end
        data_bits[pol][sym] = bits;
      end
    end
  endtask

  function automatic void known_symbol(input logic c0, input logic c1, output real re,
                                       output real im);
    real level;
    level = mode_16qam ? 768.0 : 512.0;
    re = c0 ? -level : level;
    im = c1 ? -level : level;
  endfunction

  // Phase step from the differential correlation, with its fine part from the halves
  function automatic real coarse_step(input real step_re, input real step_im, input real half_re,
                                      input real half_im);
    real step;
    real residual;
    step = $atan2(step_im, step_re);
    residual = $atan2(half_im, half_re) - real'(TRAIN_HALF) * step;
    residual = residual - 2.0 * PI * $floor(residual / (2.0 * PI) + 0.5);
    return step + residual / real'(TRAIN_HALF);
  endfunction

  function automatic bit is_training(input longint index);
    longint sf;
    longint sym;
    sf  = index / SF_SYMBOLS;
    sym = index % SF_SYMBOLS;
    return sym < TRAIN_LEN && !corrupt_sf[sf];
  endfunction

  function automatic void tx_symbol(input int pol, input longint index, output real re,
                                    output real im);
    longint sf;
    int sym;
    logic [3:0] bits;
    sf  = index / SF_SYMBOLS;
    sym = int'(index % SF_SYMBOLS);
    if (sym < TRAIN_LEN && !corrupt_sf[sf]) begin
      int k;
      k = sym % TRAIN_HALF;
      if (pol == 0) known_symbol(TRAIN_X[2*k], TRAIN_X[2*k+1], re, im);
      else known_symbol(TRAIN_Y[2*k], TRAIN_Y[2*k+1], re, im);
    end else if (sym >= SF_SYMBOLS - early) begin
      int k;
      k = TRAIN_HALF - (SF_SYMBOLS - sym);
      if (pol == 0) known_symbol(TRAIN_X[2*k], TRAIN_X[2*k+1], re, im);
      else known_symbol(TRAIN_Y[2*k], TRAIN_Y[2*k+1], re, im);
    end else if (sym >= TRAIN_LEN && sym % PILOT_SPACING == 0) begin
      int k;
      k = (sym - TRAIN_LEN) / PILOT_SPACING;
      if (pol == 0) known_symbol(PILOT_X[2*k], PILOT_X[2*k+1], re, im);
      else known_symbol(PILOT_Y[2*k], PILOT_Y[2*k+1], re, im);
    end else begin
      bits = data_bits[pol][index];
      if (mode_16qam) begin
        re = (bits[0] ? -1.0 : 1.0) * (bits[2] ? 3.0 : 1.0) * 256.0;
        im = (bits[1] ? -1.0 : 1.0) * (bits[3] ? 3.0 : 1.0) * 256.0;
      end else begin
        re = bits[0] ? -512.0 : 512.0;
        im = bits[1] ? -512.0 : 512.0;
      end
    end
  endfunction

  // Differential reference step of training index k, as a unit phasor j^m.
  function automatic int train_quadrant(input int pol, input int k);
    logic c0;
    logic c1;
    int   index;
    index = k % TRAIN_HALF;
    c0 = pol ? TRAIN_Y[2*index] : TRAIN_X[2*index];
    c1 = pol ? TRAIN_Y[2*index+1] : TRAIN_X[2*index+1];
    if (!c0 && !c1) return 0;
    if (c0 && !c1) return 1;
    if (c0 && c1) return 2;
    return 3;
  endfunction

  // NOISE
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic signed [SYM_W-1:0] quantize(input real value);
    real rounded;
    rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 2047.0) rounded = 2047.0;
    if (rounded < -2048.0) rounded = -2048.0;
    return SYM_W'($rtoi(rounded));
  endfunction

  // STREAM AND HISTORY OF DUT OUTPUTS
  longint cycle;
  logic [SF_POS_W-1:0] pos_history[HISTORY];
  logic pos_valid_history[HISTORY];
  logic [NPOL-1:0][2:0] align_history[HISTORY];
  kd_sym_t [NPOL-1:0][P-1:0] cpr_pipe[CPR_DELAY];
  kd_sb_t cpr_sb_pipe[CPR_DELAY];
  real last_re[NPOL];
  real last_im[NPOL];
  real ref_re[MAX_SF];  // double-precision differential correlation
  real ref_im[MAX_SF];
  real halves_re[MAX_SF];  // second training half against the first
  real halves_im[MAX_SF];
  real first_re[NPOL][TRAIN_HALF];
  real first_im[NPOL][TRAIN_HALF];
  int train_ends;  // trainings completed on output X
  longint train_end_sf;
  longint pos_checks;
  longint pos_skips;
  bit drive_reacquire;
  bit commit_next;
  int cpr_turn[NPOL];
  longint cpr_last_pipe[CPR_DELAY];  // transmitted index of lane P-1 of output X

  // KNOWN-SYMBOL SUMS
  // Kept per transmitted superframe and phase-search output, against the symbol the channel
  // really sent there, in double precision.
  real noise_corner[MAX_SF][NPOL];
  real noise_magnitude[MAX_SF][NPOL];
  real noise_energy[MAX_SF][NPOL];
  int noise_count[MAX_SF][NPOL];
  logic [NPOL-1:0][SCALE_W-1:0] scale_seen;
  logic [NPOL-1:0][SNR_W-1:0] snr_seen;
  int updates;
  int update_checks;
  real snr_db_min;
  real snr_db_max;

  // Each pilot is taken on the corner of its own quadrant and by its magnitude rounded to an
  // integer, as the note states.
  function automatic void noise_account(input int out_pol, input longint index,
                                        input kd_sym_t value);
    int  sf;
    int  sym;
    real re;
    real im;
    sf  = int'(index / SF_SYMBOLS);
    sym = int'(index % SF_SYMBOLS);
    if (sym < TRAIN_LEN || sym % PILOT_SPACING != 0) return;
    re = real'(value.re);
    im = real'(value.im);
    noise_corner[sf][out_pol] += (re < 0.0 ? -re : re) + (im < 0.0 ? -im : im);
    noise_magnitude[sf][out_pol] += $floor($sqrt(re * re + im * im) + 0.5);
    noise_energy[sf][out_pol] += re * re + im * im;
    noise_count[sf][out_pol]++;
  endfunction

  localparam int NOISE_K2 = 2 * NPILOT;  // twice the pilots of a superframe

  // Values that superframe sf should produce on phase-search output pol, from its pilots. W is
  // the corner noise held to at most 4.5 times the radial noise.
  task automatic expected_noise(input int sf, input int pol, output real scale, output real snr);
    real corner_noise;
    real radial_noise;
    real w;
    corner_noise = real'(NOISE_K2) * noise_energy[sf][pol] - noise_corner[sf][pol] ** 2;
    radial_noise = real'(NPILOT) * noise_energy[sf][pol] - noise_magnitude[sf][pol] ** 2;
    if (corner_noise < 0.0) corner_noise = 0.0;
    if (radial_noise < 0.0) radial_noise = 0.0;
    radial_noise = 4.0 * radial_noise + $floor(radial_noise / 2.0);
    w = corner_noise <= radial_noise ? corner_noise : radial_noise;
    if (w <= 0.0) begin
      scale = 65535.0;
      snr   = 65535.0;
    end else begin
      scale = (mode_16qam ? 2.0 : 1.0) * 8388608.0 * real'(NOISE_K2) * real'(NOISE_K2) / w;
      snr   = (mode_16qam ? 5.0 / 9.0 : 1.0) * 64.0 * (real'(NOISE_K2) * noise_energy[sf][pol] - w)
          / w;
    end
    if (scale > 65535.0) scale = 65535.0;
    if (snr > 65535.0) snr = 65535.0;
  endtask

  function automatic bit close_below(input real seen, input real expected);
    return seen <= expected + 1e-6 && seen >= expected * 0.999 - 1.0;
  endfunction

  // The new values must arrive with the word that holds symbol 0 of superframe m and come from
  // superframe m - 2.
  task automatic check_noise_update(input longint last_index);
    int  first;
    int  sf;
    real scale;
    real snr;
    if (frame_demap_scale == scale_seen && frame_ctrl_snr == snr_seen) return;
    scale_seen = frame_demap_scale;
    snr_seen   = frame_ctrl_snr;
    updates++;
    first = int'(last_index % SF_SYMBOLS);
    sf    = int'(last_index / SF_SYMBOLS) - 2;
    check(first < P, $sformatf("scale changed on a word without a superframe start (lane %0d at %0d)",
                               P - 1, first));
    if (sf < 0 || corrupt_sf[sf] || nonclean_sf[sf]) return;
    check(noise_count[sf][0] == NPILOT && noise_count[sf][1] == NPILOT, $sformatf(
          "superframe %0d has %0d and %0d pilots in the testbench", sf, noise_count[sf][0],
          noise_count[sf][1]));
    for (int pol = 0; pol < NPOL; pol++) begin
      real snr_db;
      int  out_pol;
      expected_noise(sf, pol, scale, snr);
      check(close_below(real'(frame_demap_scale[pol]), scale), $sformatf(
            "scale of output %0d from superframe %0d: 0x%04h, expected %0.2f", pol, sf,
            frame_demap_scale[pol], scale));
      out_pol = pol ^ swap;
      check(close_below(real'(frame_ctrl_snr[out_pol]), snr), $sformatf(
            "SNR %0d from superframe %0d: %0d, expected %0.2f", out_pol, sf,
            frame_ctrl_snr[out_pol], snr));
      snr_db = 10.0 * $log10(real'(frame_ctrl_snr[pol]) / 64.0 + 1e-9);
      if (snr_db < snr_db_min) snr_db_min = snr_db;
      if (snr_db > snr_db_max) snr_db_max = snr_db;
    end
    update_checks++;
  endtask

  function automatic longint tx_index(input int out_pol, input longint stream_index,
                                      input logic [2:0] align);
    longint skew;
    skew = (out_pol == 1) ? skew_y : 0;
    return stream_index + base + skew - longint'($signed(align));
  endfunction

  task automatic reset_stream();
    cycle = 0;
    train_ends = 0;
    train_end_sf = -1;
    pos_checks = 0;
    pos_skips = 0;
    for (int index = 0; index < HISTORY; index++) begin
      pos_history[index] = '0;
      pos_valid_history[index] = 1'b0;
      align_history[index] = '0;
    end
    for (int index = 0; index < CPR_DELAY; index++) begin
      cpr_pipe[index] = '0;
      cpr_sb_pipe[index] = '0;
    end
    for (int index = 0; index < MAX_SF; index++) begin
      ref_re[index] = 0.0;
      ref_im[index] = 0.0;
      halves_re[index] = 0.0;
      halves_im[index] = 0.0;
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      last_re[pol] = 0.0;
      last_im[pol] = 0.0;
      cpr_turn[pol] = quadrant[pol];
    end
    for (int sf = 0; sf < MAX_SF; sf++) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        noise_corner[sf][pol] = 0.0;
        noise_magnitude[sf][pol] = 0.0;
        noise_energy[sf][pol] = 0.0;
        noise_count[sf][pol] = 0;
      end
    end
    for (int index = 0; index < CPR_DELAY; index++) cpr_last_pipe[index] = 0;
    scale_seen = {NPOL{16'h0100}};
    snr_seen = '0;
    updates = 0;
    update_checks = 0;
    snr_db_min = 1000.0;
    snr_db_max = -1000.0;
  endtask

  // One word per clock, driven at the falling edge. The DUT outputs seen at this edge belong
  // to the current cycle. The word driven now uses the position of the cycle before and the
  // aligner setting of ALIGN_DELAY cycles before, as kd_mimo does.
  always @(negedge clk) begin
    if (rst_n) begin
      logic    [SF_POS_W-1:0]        word_pos;
      logic                          word_pos_valid;
      logic    [    NPOL-1:0][  2:0] word_align;
      real                           sigma;
      real                           level;
      kd_sb_t                        sb;
      kd_sym_t [    NPOL-1:0][P-1:0] cpr_word;
      bit                            skip;
      real                           cpr_sigma;

      word_pos       = pos_history[POS_DELAY-1];
      word_pos_valid = pos_valid_history[POS_DELAY-1];
      word_align     = align_history[ALIGN_DELAY-1];
      level          = mode_16qam ? 655360.0 : 524288.0;
      sigma          = $sqrt(level / (2.0 * (10.0 ** (esn0_db / 10.0))));
      cpr_sigma      = cpr_gain * $sqrt(level / (2.0 * (10.0 ** (cpr_esn0_db / 10.0))));

      sb             = '0;
      sb.valid       = 1'b1;
      sb.clean       = 1'b1;
      sb.pos         = word_pos;
      sb.pos_valid   = word_pos_valid;
      sb.commit      = commit_next;
      commit_next    = 1'b0;

      skip           = word_align != frame_mimo_align_now();
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        int source;
        source = same_source ? 0 : out_pol ^ swap;
        for (int lane = 0; lane < P; lane++) begin
          longint stream_index;
          longint index;
          int sym;
          real re;
          real im;
          real angle;
          real rx_re;
          real rx_im;
          stream_index = cycle * P + lane;
          index = tx_index(out_pol, stream_index, word_align[out_pol]);
          sym = int'(index % SF_SYMBOLS);
          tx_symbol(source, index, re, im);
          if (conj) im = -im;

          // Position against the superframe symbol really carried
          if (lane == 0 && word_pos_valid) begin
            if (skip) begin
              pos_skips++;
            end else begin
              pos_checks++;
              if (int'(word_pos) != sym) begin
                failures++;
                $display("ERROR cycle %0d output %0d: position %0d, carries symbol %0d", cycle,
                         out_pol, word_pos, sym);
              end
            end
          end

          // Phase-search output, turned by the quadrant left in kd_cpr, with its own gain and
          // noise
          begin
            real turned_re;
            real turned_im;
            int  turn;
            real out_re;
            real out_im;
            out_re = re;
            out_im = im;
            if (cycle >= fault_cycle) begin
              real prev_re;
              real prev_im;
              tx_symbol(source, index - 1, prev_re, prev_im);
              if (conj) prev_im = -prev_im;
              case (cpr_fault)
                FAULT_CONJ: out_im = -im;
                FAULT_SHIFT: begin
                  out_re = prev_re;
                  out_im = prev_im;
                end
                FAULT_HALF: begin
                  out_re = 0.5 * (re + prev_re);
                  out_im = 0.5 * (im + prev_im);
                end
                default: ;
              endcase
            end
            // A slip of the phase search turns the output by a quarter turn until kd_cpr turns
            // it back on the second agreeing pilot, so it covers two pilots and the data
            // between them.
            turn = cpr_turn[out_pol];
            if (cpr_slip_every != 0 && sym >= TRAIN_LEN) begin
              int pilot;
              pilot = (sym - TRAIN_LEN + PILOT_SPACING / 2) / PILOT_SPACING;
              if (pilot < NPILOT && pilot % cpr_slip_every < 2)
                turn = (turn + ((pilot / cpr_slip_every) % 2 == 0 ? 1 : 3)) % 4;
            end
            case (turn)
              0: begin
                turned_re = out_re;
                turned_im = out_im;
              end
              1: begin
                turned_re = -out_im;
                turned_im = out_re;
              end
              2: begin
                turned_re = -out_re;
                turned_im = -out_im;
              end
              default: begin
                turned_re = out_im;
                turned_im = -out_re;
              end
            endcase
            if (cpr_omega != 0.0) begin
              real residual;
              real spun_re;
              residual = cpr_omega * (real'(stream_index % 16) - 7.5);
              spun_re = turned_re * $cos(residual) - turned_im * $sin(residual);
              turned_im = turned_re * $sin(residual) + turned_im * $cos(residual);
              turned_re = spun_re;
            end
            cpr_word[out_pol][lane].re = quantize(cpr_gain * turned_re + cpr_sigma * gauss());
            cpr_word[out_pol][lane].im = quantize(cpr_gain * turned_im + cpr_sigma * gauss());
            noise_account(out_pol, index, cpr_word[out_pol][lane]);
          end

          // Channel: crosstalk, carrier phase, offset and noise
          if (leak != 0.0) begin
            real other_re;
            real other_im;
            tx_symbol(source ^ 1, index, other_re, other_im);
            if (conj) other_im = -other_im;
            re = re + leak * (other_re * $cos(leak_phase) - other_im * $sin(leak_phase));
            im = im + leak * (other_re * $sin(leak_phase) + other_im * $cos(leak_phase));
          end
          angle = omega * real'(stream_index) + phase[out_pol];
          rx_re = re * $cos(angle) - im * $sin(angle) + sigma * gauss();
          rx_im = re * $sin(angle) + im * $cos(angle) + sigma * gauss();
          mimo_frame_data[out_pol][lane].re = quantize(rx_re);
          mimo_frame_data[out_pol][lane].im = quantize(rx_im);

          // Double-precision differential correlation of every complete training
          if (sym >= 1 && sym < TRAIN_LEN && is_training(index)) begin
            int  step;
            real diff_re;
            real diff_im;
            real ref_cos;
            real ref_sin;
            step = (train_quadrant(source, sym) - train_quadrant(source, sym - 1) + 4) % 4;
            if (conj) step = (4 - step) % 4;
            diff_re = rx_re * last_re[out_pol] + rx_im * last_im[out_pol];
            diff_im = rx_im * last_re[out_pol] - rx_re * last_im[out_pol];
            ref_cos = $cos(-PI / 2.0 * step);
            ref_sin = $sin(-PI / 2.0 * step);
            ref_re[index/SF_SYMBOLS] += diff_re * ref_cos - diff_im * ref_sin;
            ref_im[index/SF_SYMBOLS] += diff_re * ref_sin + diff_im * ref_cos;
          end
          if (sym < TRAIN_HALF && is_training(index)) begin
            first_re[out_pol][sym] = rx_re;
            first_im[out_pol][sym] = rx_im;
          end else if (sym < TRAIN_LEN && is_training(index)) begin
            real early_re;
            real early_im;
            early_re = first_re[out_pol][sym-TRAIN_HALF];
            early_im = first_im[out_pol][sym-TRAIN_HALF];
            halves_re[index/SF_SYMBOLS] += rx_re * early_re + rx_im * early_im;
            halves_im[index/SF_SYMBOLS] += rx_im * early_re - rx_re * early_im;
          end
          last_re[out_pol] = rx_re;
          last_im[out_pol] = rx_im;

          if (out_pol == 0 && sym == TRAIN_LEN - 1) begin
            train_ends++;
            train_end_sf = index / SF_SYMBOLS;
          end
          if (out_pol == 0 && sym == 100 && nonclean_sf[index/SF_SYMBOLS]) begin
            sb.clean = 1'b0;
          end
        end
      end
      mimo_frame_sb  = sb;

      cpr_frame_data = cpr_pipe[CPR_DELAY-1];
      cpr_frame_sb   = cpr_sb_pipe[CPR_DELAY-1];
      check_noise_update(cpr_last_pipe[CPR_DELAY-1]);
      for (int index = CPR_DELAY - 1; index > 0; index--) begin
        cpr_pipe[index]      = cpr_pipe[index-1];
        cpr_sb_pipe[index]   = cpr_sb_pipe[index-1];
        cpr_last_pipe[index] = cpr_last_pipe[index-1];
      end
      cpr_pipe[0]      = cpr_word;
      cpr_sb_pipe[0]   = sb;
      cpr_last_pipe[0] = tx_index(0, cycle * P + P - 1, word_align[0]);

      for (int index = HISTORY - 1; index > 0; index--) begin
        pos_history[index]       = pos_history[index-1];
        pos_valid_history[index] = pos_valid_history[index-1];
        align_history[index]     = align_history[index-1];
      end
      pos_history[0]         = frame_mimo_pos;
      pos_valid_history[0]   = frame_mimo_pos_valid;
      align_history[0]       = frame_mimo_align;

      ctrl_all_seq.reacquire = drive_reacquire;
      drive_reacquire        = 1'b0;
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles in one scenario", cycle);
    end
  end

  // The word is checked only once kd_mimo applies the setting that goes with the position.
  function automatic logic [NPOL-1:0][2:0] frame_mimo_align_now();
    return align_history[POS_DELAY-1];
  endfunction

  // EXPECTATIONS
  function automatic int true_start_stream(input int out_pol);
    longint skew;
    longint first;
    skew  = (out_pol == 1) ? skew_y : 0;
    first = (SF_SYMBOLS - ((base + skew) % SF_SYMBOLS)) % SF_SYMBOLS;
    return int'(first % SF_SYMBOLS);
  endfunction

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      failures++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic start_scenario(input string name);
    rst_n = 1'b0;
    ctrl_all_seq = '0;
    ctrl_all_seq.frame_search = 1'b1;
    ctrl_all_cfg = '0;
    ctrl_all_cfg.mode_16qam = mode_16qam[0];
    commit_next = 1'b1;
    drive_reacquire = 1'b0;
    mimo_frame_sb = '0;
    cpr_frame_sb = '0;
    repeat (4) @(negedge clk);
    reset_stream();
    @(posedge clk);
    #2;
    $display("SCENARIO %s: P=%0d esn0=%0.1f dB omega=%0.3f swap=%0d conj=%0d skew=%0d early=%0d",
             name, P, esn0_db, omega, swap, conj, skew_y, early);
    check(frame_demap_scale == {NPOL{16'h0100}} && frame_ctrl_snr == '0,
          "scale or SNR not at the reset value");
    rst_n = 1'b1;
  endtask

  // Waits for one clock of the named pulse, counting trainings, and gives up after a bound.
  task automatic wait_lock_gained(input longint limit, output longint at_cycle);
    at_cycle = -1;
    while (cycle < limit) begin
      @(negedge clk);
      if (frame_ctrl_lock_gained) begin
        at_cycle = cycle;
        return;
      end
      if (frame_ctrl_lock_lost) check(0, "lock lost while waiting for lock");
    end
  endtask

  longint coarse_seen;
  int     quadrant_seen;
  int     early_seen;
  int     early_expected;

  // Detected flag and same-polarization reports
  longint detected_first;
  int     same_pol_seen;

  always @(negedge clk) begin
    if (rst_n && (frame_mimo_pos_valid || frame_demap_locked)) begin
      check(frame_ctrl_detected, "detected low with a valid position");
    end
    if (rst_n && frame_ctrl_detected && detected_first < 0) detected_first = cycle;
    if (rst_n && frame_ctrl_lock_lost) check(!frame_ctrl_detected, "detected held after loss");
    if (rst_n && frame_adapt_same_pol) same_pol_seen++;
    if (rst_n) begin
      check(frame_cpr_ref_map == {frame_demap_swap, frame_demap_conj}, $sformatf(
            "reference map %b with swap %0d and conj %0d", frame_cpr_ref_map, frame_demap_swap,
            frame_demap_conj));
    end
  end

  // Coarse offset, quadrant and coarse detection monitors
  always @(negedge clk) begin
    if (rst_n && frame_foe_coarse_valid) begin
      real expected;
      real reference;
      real measured;
      real error_true;
      real error_reference;
      longint sf;
      sf = train_end_sf;
      measured = real'(frame_foe_coarse_inc) * 2.0 * PI / 16777216.0;
      expected = omega;
      reference = coarse_step(ref_re[sf], ref_im[sf], halves_re[sf], halves_im[sf]);
      error_true = measured - expected;
      error_reference = measured - reference;
      $display("RESULT coarse offset: %0.6f rad/symbol, double reference %0.6f, true %0.6f, %s",
               measured, reference, expected, $sformatf("differential correlation alone %0.6f",
                                                        $atan2(ref_im[sf], ref_re[sf])));
      check(error_reference < 0.001 && error_reference > -0.001, $sformatf(
            "coarse offset %0.5f is off the double reference %0.5f", measured, reference));
      check(error_true < 0.003 && error_true > -0.003, $sformatf(
            "coarse offset %0.5f is off the true %0.5f", measured, expected));
      coarse_seen++;
    end
    if (rst_n && frame_cpr_quadrant_valid) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        check(int'(frame_cpr_quadrant[pol]) == cpr_turn[pol], $sformatf(
              "quadrant of output %0d: %0d, expected %0d", pol, frame_cpr_quadrant[pol],
              cpr_turn[pol]));
        cpr_turn[pol] = (cpr_turn[pol] - int'(frame_cpr_quadrant[pol]) + 4) % 4;
      end
      quadrant_seen++;
    end
    if (rst_n && u_dut.g_pol[0].u_detect.detect_frame_peak) begin
      int found;
      found = int'(u_dut.g_pol[0].u_detect.detect_frame_start);
      $display("RESULT coarse start X: stream %0d, training at %0d", found, true_start_stream(0));
      if (found == (true_start_stream(0) - early_expected + SF_SYMBOLS) % SF_SYMBOLS) begin
        early_seen++;
      end
    end
  end

  // MAIN FLOW
  // Lock cycle of the last acquisition
  longint acquired_cycle;

  task automatic acquire(input string name);
    int ends_at_pos;
    longint start;
    longint lock_cycle;
    start_scenario(name);
    coarse_seen = 0;
    quadrant_seen = 0;
    early_seen = 0;
    detected_first = -1;
    same_pol_seen = 0;
    while (!frame_mimo_pos_valid && cycle < 4 * SF_WORDS) @(negedge clk);
    ends_at_pos = train_ends;
    check(detected_first >= 0 && detected_first < cycle, "detected did not rise before the first confirmation");
    check(frame_mimo_pos_valid, "no first confirmation within four superframes");
    check(ends_at_pos == 2, $sformatf(
          "first confirmation after %0d trainings, expected 2", ends_at_pos));
    check(frame_demap_swap == swap[0] && frame_demap_conj == conj[0], $sformatf(
          "swap %0d conj %0d, expected %0d %0d", frame_demap_swap, frame_demap_conj, swap, conj));
    check(frame_cpr_ref_map == {swap[0], conj[0]}, $sformatf(
          "reference map %b, expected swap %0d conj %0d", frame_cpr_ref_map, swap, conj));
    start = cycle;
    wait_lock_gained(cycle + 2 * SF_WORDS, lock_cycle);
    check(lock_cycle >= 0, "no lock within two superframes of the first confirmation");
    check(train_ends == 3, $sformatf("lock after %0d trainings, expected 3", train_ends));
    check(coarse_seen == 1, "no coarse offset at the first confirmation");
    $display("RESULT %s: first confirmation at cycle %0d, lock at cycle %0d", name, start,
             lock_cycle);
    acquired_cycle = lock_cycle;
    // The quadrant is taken from the next clean training at the phase-search output.
    repeat (SF_WORDS + 64) @(negedge clk);
    check(quadrant_seen == 1, $sformatf("quadrant reported %0d times after lock", quadrant_seen));
    check(same_pol_seen == 0, "same-polarization report with both polarizations present");
  endtask

  // Steady lock: from the second superframe after the quadrant on, every superframe start
  // brings new values, checked against the testbench sums.
  task automatic run_noise_test(input string name, input int superframes);
    int checks_before;
    checks_before = update_checks;
    repeat (superframes * SF_WORDS) @(negedge clk);
    check(update_checks - checks_before >= superframes - 1, $sformatf(
          "%0d noise updates checked in %0d superframes", update_checks - checks_before,
          superframes));
    check(snr_db_min > cpr_esn0_db - 0.8 && snr_db_max < cpr_esn0_db + 0.8, $sformatf(
          "SNR readings %0.2f to %0.2f dB, channel %0.2f dB", snr_db_min, snr_db_max, cpr_esn0_db));
    $display("RESULT %s: %0d updates, %0d checked, SNR %0.2f to %0.2f dB at %0.2f dB", name,
             updates, update_checks, snr_db_min, snr_db_max, cpr_esn0_db);
  endtask

  // Both outputs carry X: every paired detection ends in a same-polarization report one
  // training later, and the unit never confirms.
  task automatic run_same_pol_test();
    start_scenario("same_pol");
    same_pol_seen = 0;
    repeat (6 * SF_WORDS) begin
      @(negedge clk);
      check(!frame_mimo_pos_valid, "first confirmation with one polarization on both outputs");
    end
    check(same_pol_seen >= 2, $sformatf("%0d same-polarization reports in six superframes",
                                        same_pol_seen));
    $display("RESULT same_pol: %0d reports", same_pol_seen);
  endtask

  // First superframe whose training has not started on either output.
  function automatic longint next_free_sf();
    return (cycle * P + base + 300) / SF_SYMBOLS + 1;
  endfunction

  task automatic expect_no_loss_until(input longint until_cycle);
    while (cycle < until_cycle) begin
      @(negedge clk);
      check(!frame_ctrl_lock_lost, $sformatf("lock lost at cycle %0d too early", cycle));
    end
  endtask

  task automatic wait_train_ends(input int count);
    int target;
    target = train_ends + count;
    while (train_ends < target) @(negedge clk);
  endtask

  task automatic run_loss_test();
    longint first_bad;
    longint lost_cycle;
    int ends_before;
    // Three misses, one good training, then still locked
    first_bad = next_free_sf();
    for (int sf = 0; sf < 3; sf++) corrupt_sf[first_bad+sf] = 1'b1;
    while (train_end_sf < first_bad + 3) begin
      @(negedge clk);
      check(!frame_ctrl_lock_lost, "lock lost after fewer than four misses");
    end
    repeat (SF_WORDS / 2) @(negedge clk);
    check(frame_demap_locked, "not locked after three misses and a good training");

    // Two misses, a corrupt training that is not clean, then two more misses
    first_bad = next_free_sf();
    for (int sf = 0; sf < 5; sf++) corrupt_sf[first_bad+sf] = 1'b1;
    nonclean_sf[first_bad+2] = 1'b1;
    while (train_end_sf < first_bad + 4) begin
      @(negedge clk);
      check(!frame_ctrl_lock_lost, "lock lost before the fourth counted miss");
    end
    ends_before = train_ends;
    lost_cycle  = -1;
    while (train_ends < ends_before + 2 && lost_cycle < 0) begin
      @(negedge clk);
      if (frame_ctrl_lock_lost) lost_cycle = cycle;
    end
    check(lost_cycle >= 0 && train_ends == ends_before,
          "lock not lost within a superframe of the fourth counted miss");
    $display("RESULT loss after four misses at cycle %0d", lost_cycle);
    check(!frame_mimo_pos_valid, "position still valid after loss of lock");
  endtask

  task automatic relock(input string name);
    longint lock_cycle;
    int ends;
    ends = train_ends;
    wait_lock_gained(cycle + 5 * SF_WORDS, lock_cycle);
    check(lock_cycle >= 0, $sformatf("%s: no relock", name));
    check(train_ends - ends == 3, $sformatf(
          "%s: relock after %0d trainings, expected 3", name, train_ends - ends));
  endtask

  // WRONG LINK
  // The MIMO side stays right, so every training confirms and only the pilot check can refuse
  // the link. Before lock it must fail every confirmation.
  task automatic run_wrong_before_lock(input string name, input fault_e fault);
    int  confirmations;
    bit  was_valid;
    longint confirmed_at;
    cpr_fault   = fault;
    fault_cycle = 0;
    start_scenario(name);
    confirmations = 0;
    was_valid = 1'b0;
    confirmed_at = 0;
    repeat (8 * SF_WORDS) begin
      @(negedge clk);
      check(!frame_demap_locked && !frame_ctrl_lock_gained, "lock gained on a wrong link");
      if (frame_mimo_pos_valid && !was_valid) begin
        confirmations++;
        confirmed_at = cycle;
      end
      if (!frame_mimo_pos_valid && was_valid) begin
        check(cycle - confirmed_at < SF_WORDS, $sformatf(
              "confirmation held for %0d clocks on a wrong link", cycle - confirmed_at));
      end
      was_valid = frame_mimo_pos_valid;
    end
    check(confirmations >= 2, $sformatf("%0d first confirmations in eight superframes",
                                        confirmations));
    $display("RESULT %s: %0d first confirmations, each refused, no lock", name, confirmations);
    cpr_fault = FAULT_NONE;
  endtask

  // A link that goes wrong in lock must be lost within three pilot groups of the first wrong
  // pilot, plus the training gap, the 65-pilot groups of P = 128 and the pipeline.
  task automatic run_wrong_in_lock(input string name, input fault_e fault);
    longint onset;
    longint bound;
    longint lost;
    acquire(name);
    repeat (SF_WORDS) @(negedge clk);
    check(frame_demap_locked, "right link not locked before the fault");
    cpr_fault   = fault;
    fault_cycle = cycle;
    onset = cycle + CPR_DELAY;
    bound = (3 * 65 * PILOT_SPACING + TRAIN_LEN + P - 1) / P + CPR_DELAY + 8;
    lost = -1;
    while (lost < 0 && cycle < onset + 2 * bound) begin
      @(negedge clk);
      if (frame_ctrl_lock_lost) lost = cycle;
    end
    check(lost >= 0 && lost - fault_cycle <= bound, $sformatf(
          "lock lost %0d clocks after the fault, bound %0d", lost - fault_cycle, bound));
    $display("RESULT %s: lock lost %0d clocks after the fault (bound %0d)", name,
             lost - fault_cycle, bound);
    cpr_fault   = FAULT_NONE;
    fault_cycle = WATCHDOG;
  endtask

  // A right link must lock and hold lock with the frequency residual of a settling loop, which
  // the phase search leaves as a sawtooth over each block of 16 symbols, and with slips that
  // kd_cpr turns back on the second agreeing pilot.
  task automatic run_hold_test(input string name, input real residual, input int slip_every);
    cpr_omega = residual;
    cpr_slip_every = slip_every;
    acquire(name);
    repeat (6 * SF_WORDS) begin
      @(negedge clk);
      check(!frame_ctrl_lock_lost && frame_demap_locked, $sformatf(
            "lock lost with %0.4f rad/symbol and a slip every %0d pilots", residual, slip_every));
    end
    $display("RESULT %s: locked at cycle %0d, held six superframes, %0.4f rad/symbol, slip every %0d",
             name, acquired_cycle, residual, slip_every);
    cpr_omega = 0.0;
    cpr_slip_every = 0;
  endtask

  task automatic clear_flags();
    for (int sf = 0; sf < MAX_SF; sf++) begin
      corrupt_sf[sf]  = 1'b0;
      nonclean_sf[sf] = 1'b0;
    end
  endtask

  initial begin
    failures = 0;
    early_expected = 0;
    same_source = 1'b0;
    cpr_gain = 1.0;
    cpr_esn0_db = 200.0;
    cpr_fault = FAULT_NONE;
    fault_cycle = WATCHDOG;
    cpr_omega = 0.0;
    cpr_slip_every = 0;
    leak = 0.0;
    leak_phase = 0.0;
    make_data();
    clear_flags();

    // QPSK, swapped and conjugated, Y one symbol ahead, loss and reacquire
    mode_16qam = 0;
    esn0_db = 12.0;
    omega = 0.2;
    phase[0] = 0.7;
    phase[1] = -2.1;
    swap = 1;
    conj = 1;
    skew_y = 1;
    quadrant[0] = 1;
    quadrant[1] = 3;
    early = 0;
    base = 64'd13001;
    cpr_gain = 0.9;
    cpr_esn0_db = 9.0;
    acquire("qpsk_swap_conj");
    run_noise_test("qpsk_swap_conj", 4);
    run_loss_test();
    clear_flags();
    relock("after loss");
    repeat (SF_WORDS / 3) @(negedge clk);
    drive_reacquire = 1'b1;
    @(negedge clk);
    @(negedge clk);
    check(!frame_demap_locked && !frame_mimo_pos_valid && !frame_ctrl_detected,
          "still locked or detected after reacquire");
    relock("after reacquire");
    // Three first confirmations, each with ALIGN_DELAY - POS_DELAY words on both outputs
    check(pos_skips <= 3 * (ALIGN_DELAY - POS_DELAY) * NPOL, $sformatf(
          "%0d position checks skipped", pos_skips));
    $display("RESULT qpsk_swap_conj: %0d positions checked", pos_checks);

    // 16QAM, conjugated only, Y two symbols behind, negative offset
    mode_16qam = 1;
    esn0_db = 18.0;
    omega = -0.3;
    phase[0] = -0.4;
    phase[1] = 2.5;
    swap = 0;
    conj = 1;
    skew_y = -2;
    quadrant[0] = 2;
    quadrant[1] = 0;
    base = 64'd7777;
    cpr_gain = 1.05;
    cpr_esn0_db = 16.0;
    // Crosstalk of -10 dB, as from an equalizer that has not settled, which moves the
    // differential correlation alone by up to 0.014 rad/symbol.
    leak = 0.316;
    leak_phase = 1.0;
    acquire("qam16_conj");
    leak = 0.0;
    run_noise_test("qam16_conj", 4);
    $display("RESULT qam16_conj: %0d positions checked", pos_checks);

    // QPSK at high SNR and low gain
    mode_16qam = 0;
    esn0_db = 15.0;
    omega = 0.05;
    swap = 0;
    conj = 0;
    skew_y = 0;
    quadrant[0] = 3;
    quadrant[1] = 1;
    base = 64'd3210;
    cpr_gain = 0.8;
    cpr_esn0_db = 20.0;
    acquire("qpsk_20db");
    run_noise_test("qpsk_20db", 3);

    same_source = 1'b1;
    run_same_pol_test();
    same_source = 1'b0;
    cpr_gain = 1.0;
    cpr_esn0_db = 200.0;

    // One symbol early: the symbol before each training repeats the end of the first half, so
    // the autocorrelation ties one symbol early and the earlier position wins.
    mode_16qam = 0;
    esn0_db = 200.0;
    omega = 0.0;
    phase[0] = 0.3;
    phase[1] = 0.3;
    swap = 0;
    conj = 0;
    skew_y = 0;
    quadrant[0] = 0;
    quadrant[1] = 2;
    early = 1;
    early_expected = 1;
    base = 64'd5000 + P / 2;
    acquire("one_early");
    check(early_seen >= 1, "the coarse start was never one symbol early");
    $display("RESULT one_early: coarse start one early %0d times, %0d positions checked",
             early_seen, pos_checks);

    // Two symbols early, Y swapped and one symbol behind
    swap = 1;
    skew_y = -1;
    early = 2;
    early_expected = 2;
    base = 64'd9000 + 3;
    acquire("two_early");
    check(early_seen >= 1, "the coarse start was never two symbols early");

    // Wrong links with QPSK at 9.18 dB at the phase-search output
    early = 0;
    early_expected = 0;
    swap = 0;
    conj = 1;
    skew_y = 1;
    omega = 0.1;
    esn0_db = 12.0;
    cpr_gain = 0.9;
    cpr_esn0_db = 9.18;
    base = 64'd4321;
    run_wrong_before_lock("wrong_conj", FAULT_CONJ);
    run_wrong_before_lock("wrong_shift", FAULT_SHIFT);
    run_wrong_before_lock("wrong_half", FAULT_HALF);
    run_wrong_in_lock("wrong_half_in_lock", FAULT_HALF);
    run_wrong_in_lock("wrong_shift_in_lock", FAULT_SHIFT);
    run_hold_test("residual_plus", 0.005, 0);
    run_hold_test("residual_minus", -0.005, 0);

    // 16QAM at 8 dB at the phase-search output, where the check counts lone pilots. The slips
    // start on every fourth pilot, which gives 32 changes in a group and no lone pilot.
    mode_16qam = 1;
    cpr_esn0_db = 8.0;
    base = 64'd6543;
    run_hold_test("qam_slips", 0.0, 4);
    run_wrong_before_lock("qam_wrong_conj", FAULT_CONJ);
    run_wrong_before_lock("qam_wrong_shift", FAULT_SHIFT);
    run_wrong_before_lock("qam_wrong_half", FAULT_HALF);
    run_wrong_in_lock("qam_wrong_conj_in_lock", FAULT_CONJ);
    run_wrong_in_lock("qam_wrong_shift_in_lock", FAULT_SHIFT);
    run_wrong_in_lock("qam_wrong_half_in_lock", FAULT_HALF);

    // A reinit of the Y row ends the lock and starts the search again
    mode_16qam = 0;
    esn0_db = 15.0;
    omega = 0.05;
    cpr_gain = 0.8;
    cpr_esn0_db = 20.0;
    base = 64'd3210;
    acquire("reinit_in_lock");
    adapt_frame_reinit = 1'b1;
    @(negedge clk);
    adapt_frame_reinit = 1'b0;
    check(frame_ctrl_lock_lost, "no loss of lock on a reinit in lock");
    check(!frame_demap_locked && !frame_mimo_pos_valid && !frame_ctrl_detected,
          "still locked or detected after a reinit");
    relock("after a reinit");
    $display("RESULT reinit_in_lock: lock lost on the reinit and gained again");

    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
