module tb_kd_ingest;
  import kd_pkg::*;
  import kd_ingest_skew_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int BULK = 10;
  localparam int TONES = 24;
  localparam real ADC_RMS = 28.0;

  // SCHEDULE
  localparam int EXACT_END = 2400;  // bit-exact section with the estimators off
  localparam int RESET_AT = 2300;
  localparam int TRACK_COMMIT = EXACT_END;  // corrections on, channel impairments
  localparam int MEASURE_START = 9400;
  localparam int ZERO_START = 10400;
  localparam int ZERO_END = 10700;
  localparam int RETURN_END = 11000;
  localparam int WORDS = RETURN_END;
  localparam int WATCHDOG = WORDS + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  kd_adc_t [   S-1:0]        adc_ingest_xi;
  kd_adc_t [   S-1:0]        adc_ingest_xq;
  kd_adc_t [   S-1:0]        adc_ingest_yi;
  kd_adc_t [   S-1:0]        adc_ingest_yq;
  kd_sb_t                    adc_ingest_sb;
  kd_cfg_t                   ctrl_all_cfg;
  kd_seq_t                   ctrl_all_seq;
  kd_smp_t [NPOL-1:0][S-1:0] ingest_cdcomp_data;
  kd_sb_t                    ingest_cdcomp_sb;
  logic                      ingest_ctrl_los;
  logic                      ingest_ctrl_low_power;
  logic    [    15:0]        ingest_ctrl_clips;
  logic                      ingest_ctrl_sat;

  kd_ingest dut (.*);

  // EXPECTED WORDS
  typedef struct {
    bit     lost;              // in flight or driven during reset
    kd_sb_t sb;
    bit     exact;             // data and saturation follow the bit-exact model
    int     data[NPOL][S][2];
    bit     sat;
    bit     low_power;
    bit     los;
    int     clips;
  } word_t;

  word_t expected[WORDS];

  // MODEL STATE
  int lane_prev[NLANE][S];
  bit clean_last;
  int model_deskew[NLANE];
  int model_skew[NLANE];
  bit model_corrections;  // DC, AGC and IQ enables, all three together here
  int model_threshold;
  int model_count;
  bit model_los;
  int model_run;

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  task automatic model_reset();
    for (int lane = 0; lane < NLANE; lane++) begin
      model_deskew[lane] = 0;
      model_skew[lane]   = 0;
      for (int n = 0; n < S; n++) lane_prev[lane][n] = 0;
    end
    clean_last = 1'b0;
    model_corrections = 1'b1;
    model_threshold = 64;
    model_count = 256;
    model_los = 1'b0;
    model_run = 0;
  endtask

  // Output of one lane with every correction bypassed: deskew window, interpolator, 10-bit.
  function automatic int lane_output(int lane, int n, int word[NLANE][S], ref bit sat);
    int stream[2*S];
    int start;
    longint total;
    int row;
    for (int k = 0; k < S; k++) begin
      stream[k]   = lane_prev[lane][k];
      stream[S+k] = word[lane][k];
    end
    start = S - BULK - 2 - model_deskew[lane];
    row   = clamp(model_skew[lane], -32, 32) + 32;
    total = 0;
    for (int tap = 0; tap < 5; tap++) begin
      total += longint'(stream[start+n+4-tap]) * longint'(SKEW_COEF[row][tap]);
    end
    total = (total + 32) >>> 6;
    if (total > 511 || total < -512) sat = 1'b1;
    return clamp(int'(total), -512, 511);
  endfunction

  // MULTITONE CHANNEL
  real tone_frequency[NPOL][TONES];
  real tone_phase[NPOL][TONES];
  real tone_amplitude;
  real lane_delay[NLANE];
  real lane_dc[NLANE];
  real iq_gain[NPOL];
  real iq_phase[NPOL];

  function automatic void signal(int pol, real t, output real re, output real im);
    re = 0.0;
    im = 0.0;
    for (int tone = 0; tone < TONES; tone++) begin
      real angle;
      angle = 2.0 * PI * tone_frequency[pol][tone] * t + tone_phase[pol][tone];
      re += tone_amplitude * $cos(angle);
      im += tone_amplitude * $sin(angle);
    end
  endfunction

  function automatic int quantize(real value);
    return clamp(int'($floor(value + 0.5)), -128, 127);
  endfunction

  function automatic int channel_sample(int lane, int index);
    int  pol;
    real re;
    real im;
    real value;
    pol = lane / 2;
    signal(pol, real'(index) - lane_delay[lane], re, im);
    if (lane % 2 == 0) begin
      value = re;
    end else begin
      value = iq_gain[pol] * ($sin(iq_phase[pol]) * re + $cos(iq_phase[pol]) * im);
    end
    return quantize(value + lane_dc[lane]);
  endfunction

  // STIMULUS
  int errors;
  int exact_words;
  int clip_total;
  int low_words;
  int los_words;
  int sat_words;

  task automatic drive_word(int index);
    kd_sb_t sideband;
    bit     commit;
    int     word     [NLANE][S];
    bit     sat;
    longint power;

    sideband = SB_IDLE;
    sideband.tag = 1'($urandom_range(1));
    commit = 1'b0;

    if (index < EXACT_END) begin
      sideband.valid = $urandom_range(11) != 0;
      // deskew and interpolator settings change every 300 words, including both ends
      if (index % 300 == 10) begin
        commit = 1'b1;
        ctrl_all_cfg.dc_enable = 1'b0;
        ctrl_all_cfg.agc_enable = 1'b0;
        ctrl_all_cfg.iq_enable = 1'b0;
        for (int lane = 0; lane < NLANE; lane++) begin
          int deskew;
          int skew;
          case ((index / 300 + lane) % 4)
            0: deskew = 8;
            1: deskew = -8;
            2: deskew = 0;
            default: deskew = $urandom_range(16) - 8;
          endcase
          case ((index / 300 + lane) % 5)
            0: skew = 32;
            1: skew = -32;
            2: skew = 0;
            3: skew = 63;  // clamps to 32
            default: skew = $urandom_range(64) - 32;
          endcase
          ctrl_all_cfg.deskew[lane]  = 5'(deskew);
          ctrl_all_cfg.iq_skew[lane] = 7'(skew);
        end
        ctrl_all_cfg.los_threshold = 16'(40 + $urandom_range(40));
        ctrl_all_cfg.los_count = 16'($urandom_range(4));
      end
      for (int lane = 0; lane < NLANE; lane++) begin
        for (int n = 0; n < S; n++) begin
          case ((index / 37) % 3)
            0: word[lane][n] = $urandom_range(255) - 128;
            1: word[lane][n] = $urandom_range(15) - 8;  // low power
            default:
            word[lane][n] = $urandom_range(3) == 0 ? ($urandom_range(1) != 0 ? 127 : -128) :
                $urandom_range(120) - 60;
          endcase
        end
      end
    end else begin
      sideband.valid = 1'b1;
      if (index == TRACK_COMMIT) begin
        commit = 1'b1;
        ctrl_all_cfg.dc_enable = 1'b1;
        ctrl_all_cfg.agc_enable = 1'b1;
        ctrl_all_cfg.iq_enable = 1'b1;
        ctrl_all_cfg.deskew[0] = 5'(-8);  // XI arrives 8 samples late
        ctrl_all_cfg.deskew[1] = 5'(0);
        ctrl_all_cfg.deskew[2] = 5'(0);
        ctrl_all_cfg.deskew[3] = 5'(8);  // YQ arrives 8 samples early
        ctrl_all_cfg.iq_skew[0] = 7'(0);
        ctrl_all_cfg.iq_skew[1] = 7'(-16);  // XQ arrives a quarter sample late
        ctrl_all_cfg.iq_skew[2] = 7'(0);
        ctrl_all_cfg.iq_skew[3] = 7'(0);
        ctrl_all_cfg.los_threshold = 16'd64;
        ctrl_all_cfg.los_count = 16'd16;
        ctrl_all_cfg.agc_target = 16'd4096;
        ctrl_all_cfg.agc_shift = 4'd10;
      end
      for (int lane = 0; lane < NLANE; lane++) begin
        for (int n = 0; n < S; n++) begin
          if (index >= ZERO_START && index < ZERO_END) word[lane][n] = 0;
          else word[lane][n] = channel_sample(lane, index * S + n);
        end
      end
    end

    // pending fields that move without a marker must not reach the data path
    if (!commit && $urandom_range(3) == 0) begin
      ctrl_all_cfg.deskew[$urandom_range(3)] = 5'($urandom);
      ctrl_all_cfg.dc_enable = 1'($urandom_range(1));
      ctrl_all_cfg.los_count = 16'($urandom);
    end

    sideband.clean  = sideband.valid;
    sideband.commit = commit;
    adc_ingest_sb   = sideband;
    for (int n = 0; n < S; n++) begin
      adc_ingest_xi[n] = ADC_W'(word[0][n]);
      adc_ingest_xq[n] = ADC_W'(word[1][n]);
      adc_ingest_yi[n] = ADC_W'(word[2][n]);
      adc_ingest_yq[n] = ADC_W'(word[3][n]);
    end

    // invalid words enter as zeros
    if (!sideband.valid) begin
      for (int lane = 0; lane < NLANE; lane++) begin
        for (int n = 0; n < S; n++) word[lane][n] = 0;
      end
    end

    if (commit) begin
      for (int lane = 0; lane < NLANE; lane++) begin
        model_deskew[lane] = clamp(int'(signed'(ctrl_all_cfg.deskew[lane])), -8, 8);
        model_skew[lane]   = int'(signed'(ctrl_all_cfg.iq_skew[lane]));
      end
      model_corrections = ctrl_all_cfg.dc_enable;
      model_threshold = int'(ctrl_all_cfg.los_threshold);
      model_count = int'(ctrl_all_cfg.los_count);
    end

    expected[index].lost = 1'b0;
    expected[index].sb = sideband;
    expected[index].sb.clean = sideband.clean && clean_last;
    expected[index].exact = !model_corrections;
    sat = 1'b0;
    power = 0;
    expected[index].clips = 0;
    for (int lane = 0; lane < NLANE; lane++) begin
      for (int n = 0; n < S; n++) begin
        power += longint'(word[lane][n]) * word[lane][n];
        expected[index].clips += (word[lane][n] == 127 || word[lane][n] == -128);
      end
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int n = 0; n < S; n++) begin
        expected[index].data[pol][n][0] = lane_output(2 * pol, n, word, sat);
        expected[index].data[pol][n][1] = lane_output(2 * pol + 1, n, word, sat);
      end
    end
    expected[index].sat = sat && sideband.valid && expected[index].exact;
    expected[index].low_power = sideband.valid && power < 80 * P / 16 * model_threshold;

    // LOS qualification on valid words
    if (sideband.valid) begin
      if (expected[index].low_power == model_los) begin
        model_run = 0;
      end else if (model_run + 1 >= model_count) begin
        model_run = 0;
        model_los = !model_los;
      end else begin
        model_run++;
      end
    end
    expected[index].los = model_los;

    for (int lane = 0; lane < NLANE; lane++) begin
      for (int n = 0; n < S; n++) lane_prev[lane][n] = word[lane][n];
    end
    clean_last = sideband.clean;
  endtask

  // MEASUREMENT
  // Least-squares fit y = M r per polarization: y is the output, r the ideal signal at the
  // output time. M splits into a wanted gain and an image term.
  real fit_rr[NPOL][2][2];
  real fit_yr[NPOL][2][2];
  real fit_yy[NPOL][2];
  real lane_sum[NLANE];
  real lane_square[NLANE];
  int measured;

  task automatic measure_word(int index);
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int n = 0; n < S; n++) begin
        real r[2];
        real y[2];
        signal(pol, real'(index * S + n - BULK), r[0], r[1]);
        y[0] = real'(ingest_cdcomp_data[pol][n].re);
        y[1] = real'(ingest_cdcomp_data[pol][n].im);
        for (int a = 0; a < 2; a++) begin
          lane_sum[2*pol+a] += y[a];
          lane_square[2*pol+a] += y[a] * y[a];
          fit_yy[pol][a] += y[a] * y[a];
          for (int b = 0; b < 2; b++) begin
            fit_rr[pol][a][b] += r[a] * r[b];
            fit_yr[pol][a][b] += y[a] * r[b];
          end
        end
      end
    end
    measured++;
  endtask

  task automatic report_fit(int pol, output real image_db, output real residual_db);
    real det;
    real m[2][2];
    real fitted;
    real residual;
    real alpha_re;
    real alpha_im;
    real beta_re;
    real beta_im;
    det = fit_rr[pol][0][0] * fit_rr[pol][1][1] - fit_rr[pol][0][1] * fit_rr[pol][1][0];
    fitted = 0.0;
    for (int a = 0; a < 2; a++) begin
      m[a][0] = (fit_yr[pol][a][0] * fit_rr[pol][1][1] - fit_yr[pol][a][1] * fit_rr[pol][1][0]) / det;
      m[a][1] = (fit_yr[pol][a][1] * fit_rr[pol][0][0] - fit_yr[pol][a][0] * fit_rr[pol][0][1]) / det;
      fitted += m[a][0] * fit_yr[pol][a][0] + m[a][1] * fit_yr[pol][a][1];
    end
    residual = fit_yy[pol][0] + fit_yy[pol][1] - fitted;
    alpha_re = (m[0][0] + m[1][1]) / 2.0;
    alpha_im = (m[1][0] - m[0][1]) / 2.0;
    beta_re = (m[0][0] - m[1][1]) / 2.0;
    beta_im = (m[1][0] + m[0][1]) / 2.0;
    image_db = 10.0 * $log10((alpha_re ** 2 + alpha_im ** 2) / (beta_re ** 2 + beta_im ** 2));
    residual_db = 10.0 * $log10(fitted / residual);
  endtask

  // CHECKS
  task automatic check_word(int index);
    if (expected[index].lost) begin
      if (ingest_cdcomp_sb !== SB_IDLE || ingest_ctrl_sat !== 1'b0 || ingest_ctrl_clips !== '0) begin
        $error("word %0d: lost in reset but left the unit", index);
        errors++;
      end
      return;
    end
    if (ingest_cdcomp_sb !== expected[index].sb) begin
      $error("word %0d: sideband %h, expected %h", index, ingest_cdcomp_sb, expected[index].sb);
      errors++;
    end
    if (ingest_ctrl_clips !== 16'(expected[index].sb.valid ? expected[index].clips : 0)) begin
      $error("word %0d: clips %0d, expected %0d", index, ingest_ctrl_clips, expected[index].clips);
      errors++;
    end
    if (ingest_ctrl_low_power !== expected[index].low_power || ingest_ctrl_los !== expected[index].los) begin
      $error("word %0d: low_power %b los %b, expected %b %b", index, ingest_ctrl_low_power,
             ingest_ctrl_los, expected[index].low_power, expected[index].los);
      errors++;
    end
    if (ingest_ctrl_sat !== expected[index].sat) begin
      $error("word %0d: sat %b, expected %b", index, ingest_ctrl_sat, expected[index].sat);
      errors++;
    end
    clip_total += expected[index].clips;
    low_words += expected[index].low_power;
    los_words += expected[index].los;
    sat_words += expected[index].sat;
    if (expected[index].exact && expected[index].sb.valid) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int n = 0; n < S; n++) begin
          if (int'(ingest_cdcomp_data[pol][n].re) != expected[index].data[pol][n][0]
              || int'(ingest_cdcomp_data[pol][n].im) != expected[index].data[pol][n][1]) begin
            if (errors < 20) begin
              $error("word %0d pol %0d sample %0d: got (%0d, %0d), expected (%0d, %0d)", index, pol,
                     n, int'(ingest_cdcomp_data[pol][n].re), int'(ingest_cdcomp_data[pol][n].im),
                     expected[index].data[pol][n][0], expected[index].data[pol][n][1]);
            end
            errors++;
          end
        end
      end
      exact_words++;
    end
    if (index >= MEASURE_START && index < ZERO_START) measure_word(index);
  endtask

  // Estimator state, compared only with itself across the zero-input gap.
  function automatic longint estimator_state();
    return longint'(dut.g_lane[0].u_lane.gain_acc) ^ (longint'(dut.g_lane[1].u_lane.gain_acc) << 8)
         ^ (longint'(dut.g_lane[2].u_lane.gain_acc) << 16) ^ (longint'(dut.g_lane[3].u_lane.gain_acc) << 24)
         ^ (longint'(dut.g_lane[0].u_lane.dc_acc) << 3) ^ (longint'(dut.g_lane[3].u_lane.dc_acc) << 5)
         ^ (longint'(dut.g_pol[0].u_iq.rho_acc) << 30) ^ (longint'(dut.g_pol[1].u_iq.qgain_acc) << 33);
  endfunction

  initial begin
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "watchdog expired");
      end
    join_none
  end

  longint state_before_zero;
  longint state_after_zero;
  int     gain_before_zero;
  int     sat_during_tracking;
  real    return_power;
  int     return_samples;

  initial begin
    real image_db[NPOL];
    real residual_db[NPOL];

    ctrl_all_cfg = '0;
    ctrl_all_cfg.agc_target = 16'd4096;
    ctrl_all_cfg.agc_shift = 4'd10;
    ctrl_all_seq = '0;
    adc_ingest_sb = SB_IDLE;
    adc_ingest_xi = '0;
    adc_ingest_xq = '0;
    adc_ingest_yi = '0;
    adc_ingest_yq = '0;
    errors = 0;
    model_reset();

    tone_amplitude = ADC_RMS * $sqrt(2.0 / TONES);
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int tone = 0; tone < TONES; tone++) begin
        tone_frequency[pol][tone] = (real'($urandom_range(8000)) - 4000.0) / 10000.0;
        tone_phase[pol][tone] = 2.0 * PI * real'($urandom_range(9999)) / 10000.0;
      end
    end
    lane_delay = '{8.0, 0.25, 0.0, -8.0};
    lane_dc = '{6.0, -4.0, 3.0, -7.0};
    iq_gain = '{$pow(10.0, 1.0 / 20.0), $pow(10.0, -0.8 / 20.0)};
    iq_phase = '{5.0 * PI / 180.0, -15.0 * PI / 180.0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < WORDS + INGEST_DEPTH; cycle++) begin
      @(negedge clk);
      if (cycle >= INGEST_DEPTH) begin
        int index;
        index = cycle - INGEST_DEPTH;
        check_word(index);
        if (index >= TRACK_COMMIT + 200 && ingest_ctrl_sat) sat_during_tracking++;
        if (index > ZERO_END && index <= ZERO_END + 100) begin
          for (int pol = 0; pol < NPOL; pol++) begin
            for (int n = 0; n < S; n++) begin
              return_power += real'(ingest_cdcomp_data[pol][n].re) ** 2
                            + real'(ingest_cdcomp_data[pol][n].im) ** 2;
              return_samples += 2;
            end
          end
        end
      end
      // Estimator state well inside the gap, and before the DC update of the second word after
      // it (stage 10 of word ZERO_END + 1 updates at the edge after this negedge's cycle + 11).
      if (cycle == ZERO_START + 40) begin
        state_before_zero = estimator_state();
        gain_before_zero  = int'(dut.g_lane[0].u_lane.gain_acc) >>> kd_ingest_pkg::GAIN_FRAC;
      end
      if (cycle == ZERO_END + 11) state_after_zero = estimator_state();

      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        for (int index = RESET_AT - INGEST_DEPTH + 1; index < RESET_AT; index++) begin
          expected[index].lost = 1'b1;
        end
      end
      if (cycle == RESET_AT + 3) rst_n = 1'b1;
      if (cycle < WORDS) begin
        if (!rst_n) begin
          drive_word(cycle);
          expected[cycle].lost = 1'b1;
          model_reset();
        end else begin
          drive_word(cycle);
        end
      end else begin
        adc_ingest_sb = SB_IDLE;
      end
    end

    for (int pol = 0; pol < NPOL; pol++) report_fit(pol, image_db[pol], residual_db[pol]);
    $display(
        "bit-exact words %0d, clips %0d, low-power words %0d, LOS words %0d, saturated words %0d",
        exact_words, clip_total, low_words, los_words, sat_words);
    for (int lane = 0; lane < NLANE; lane++) begin
      $display("lane %0d: mean %.3f LSB, power %.1f LSB^2 per component", lane,
               lane_sum[lane] / (measured * S), lane_square[lane] / (measured * S));
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      $display("pol %0d: image rejection %.1f dB, residual %.1f dB below the signal", pol,
               image_db[pol], residual_db[pol]);
    end
    $display("output power in the first 100 words after the gap %.1f LSB^2, gain %0d",
             return_power / return_samples, gain_before_zero);

    if (exact_words < 1500 || clip_total == 0 || low_words < 100 || los_words < 100
        || sat_words == 0) begin
      $fatal(1, "stimulus did not reach every case");
    end
    if (sat_during_tracking != 0)
      $fatal(1, "%0d saturated words with in-range input", sat_during_tracking);
    if (state_before_zero != state_after_zero) $fatal(1, "estimators moved during the zero input");
    for (int lane = 0; lane < NLANE; lane++) begin
      real mean;
      real power;
      mean  = lane_sum[lane] / (measured * S);
      power = lane_square[lane] / (measured * S);
      if (mean > 0.5 || mean < -0.5) $fatal(1, "lane %0d keeps a DC of %.2f LSB", lane, mean);
      if (power < 4096.0 * 0.93 || power > 4096.0 * 1.07) begin
        $fatal(1, "lane %0d power %.1f is off the AGC target", lane, power);
      end
    end
    // Uncorrected, the imbalance leaves an image 23 dB (X) and 17 dB (Y) down, and Y without
    // its Q gain about 35 dB down. Loop noise of the estimates allows about 50 dB.
    // X carries the quarter-sample skew, whose 5-tap interpolation error is about -28 dB
    // against the complex signal. Y is limited by 8-bit quantization (about 40 dB).
    if (image_db[0] < 40.0 || image_db[1] < 42.0) $fatal(1, "I/Q imbalance not removed");
    if (residual_db[0] < 25.0 || residual_db[1] < 33.0) $fatal(1, "residual error too large");
    if (return_power / return_samples < 4096.0 * 0.89 || return_power / return_samples > 4096.0 * 1.12) begin
      $fatal(1, "output power after the gap is off the target");
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
