module tb_top;
  import kd_pkg::*;
  import kd_regs_pkg::*;

  `include "kd_model_dpi.svh"

  // SIZES
  localparam int LLR_BITS = NPOL * P * LLR_PER_SYM * LLR_W;
  localparam int SYM_BITS = LLR_PER_SYM * LLR_W;
  localparam int LOCK_BIT = 2 * P;
  localparam int TAG_BIT = 2 * P + 1;
  localparam int HIST = 512;  // input and output clocks kept for the checks
  localparam int RESET_SYNC_CLOCKS = 2;  // release on the second edge after rst_n rises
  localparam int LATENCY_LIMIT = 120;
  localparam int HALF_PERIOD_PS = 1302;  // 384 MHz

  // Latency must be constant and inside the specification's limit
  initial begin
    if (LATENCY > LATENCY_LIMIT)
      $fatal(1, "kd_pkg::LATENCY %0d exceeds %0d", LATENCY, LATENCY_LIMIT);
    if ($bits(dut.m_axis_tdata) != 2 * P * SYM_BITS)
      $fatal(1, "TDATA is %0d bits, expected %0d", $bits(dut.m_axis_tdata), 2 * P * SYM_BITS);
  end

  // CLOCK
  logic clk = 1'b0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  // DUT
  logic                       rst_n;
  logic                       adc_valid;
  logic                       adc_tag;
  kd_adc_t     [       S-1:0] adc_xi;
  kd_adc_t     [       S-1:0] adc_xq;
  kd_adc_t     [       S-1:0] adc_yi;
  kd_adc_t     [       S-1:0] adc_yq;
  logic signed [CLKCTL_W-1:0] clkctl_word;
  logic                       m_axis_tvalid;
  logic        [LLR_BITS-1:0] m_axis_tdata;
  logic        [     2*P+1:0] m_axis_tuser;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic        [        15:0] paddr;
  logic        [        31:0] pwdata;
  logic        [         3:0] pstrb;
  logic        [         2:0] pprot;
  logic                       pready;
  logic        [        31:0] prdata;
  logic                       pslverr;
  logic                       irq;

  kd_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_tag      (adc_tag),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .clkctl_word  (clkctl_word),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ERRORS
  int error_count;

  function automatic void tb_error(input string message);
    error_count++;
    if (error_count <= 30) $display("[%0t] ERROR %s", $time, message);
    if (error_count == 30) $display("[%0t] further errors are counted, not printed", $time);
  endfunction

  `include "kd_apb_driver.svh"

  // TEST CONTROLS
  bit model_ready;
  bit mode_16qam;
  bit drive_valid = 1'b1;
  bit random_tags = 1'b1;
  int invalid_pending;  // the next words driven have adc_valid low
  bit tag_next;  // one-shot, the next driven word carries a tag
  bit check_erasures = 1'b1;
  bit conjugate_input;  // Q lanes negated, a spectrally inverted link
  int unsigned tag_lfsr = 32'h1;

  // CLOCK BOOKKEEPING
  // cycle is the index of the clock that starts at the current edge. Inputs driven at this edge
  // belong to clock cycle; outputs sampled at this edge belong to clock cycle - 1.
  longint cycle;
  bit seen_reset;
  int high_run;  // consecutive clocks with rst_n high, up to the last finished clock
  longint last_reset_clock = -1;

  bit in_valid[HIST];
  bit in_tag[HIST];
  bit in_accepted[HIST];
  longint tag_queue[$];

  bit out_valid[HIST];
  bit out_all_zero[HIST];  // every LLR slot in use is zero
  bit out_any_zero[HIST];
  bit out_sf_start[HIST];
  int out_clkctl[HIST];

  // LLR state of valid beats (0 all zero, 1 none zero, 2 mixed) and where it changed
  typedef struct {
    longint clock;
    int     state;
  } llr_change_t;

  llr_change_t llr_changes                                               [$];
  int          llr_state = -1;
  longint      invalid_clocks                                            [$];

  // RESULTS
  longint      tags_in;
  longint      tags_out;
  longint      tvalid_checks;
  longint      beats_seen;
  bit          out_locked;

  // SCOREBOARD
  bit          sb_enable;
  bit          aligned;
  longint      align_base;  // transmitted index of lane 0 at align_clock
  longint      align_clock;
  longint      data_bits;
  longint      bit_errors;
  longint      pol_errors[NPOL];
  longint      erasures;
  longint      known_bits;
  longint      known_errors;
  longint      flag_checks;
  longint      flag_errors;
  longint      beats_checked;
  longint      lock_losses;
  longint      missing_tx;
  longint      beat_error_first;  // transmitted index of the first and last wrong bit of the beat
  longint      beat_error_last;
  real         clkctl_sum;
  longint      clkctl_count;

  function automatic int hist_slot(input longint clock);
    return int'(clock % longint'(HIST));
  endfunction

  function automatic logic signed [LLR_W-1:0] llr_at(input int pol, input int lane, input int slot);
    return m_axis_tdata[SYM_BITS*(pol*P+lane)+LLR_W*slot+:LLR_W];
  endfunction

  function automatic bit pos_known(input int pos);
    return pos < TRAIN_LEN || (pos % PILOT_SPACING) == 0;
  endfunction

  task automatic scoreboard_reset();
    data_bits = 0;
    bit_errors = 0;
    pol_errors = '{0, 0};
    erasures = 0;
    known_bits = 0;
    known_errors = 0;
    flag_checks = 0;
    flag_errors = 0;
    beats_checked = 0;
    missing_tx = 0;
    lock_losses = 0;
    clkctl_sum = 0.0;
    clkctl_count = 0;
  endtask

  // Lane 0 of the output clock carries the transmitted symbol align_base + (clock -
  // align_clock) * P. The start flag marks superframe symbol 0 of the newest superframe that
  // began at least LATENCY * P / 2 symbols before the current transmit count.
  function automatic bit start_base(output longint base);
    longint limit;
    int lane;
    int pos;
    lane = -1;
    for (int j = 0; j < P; j++) if (m_axis_tuser[j] && lane < 0) lane = j;
    if (lane < 0) return 1'b0;
    limit = kd_model_tx_count() - longint'(LATENCY * P / 2);
    pos   = kd_model_tx_pos(limit);
    if (pos < 0) return 1'b0;
    base = limit - pos - lane;
    return 1'b1;
  endfunction

  task automatic try_align(input longint clock);
    longint base;
    if (!start_base(base)) return;
    align_base = base;
    align_clock = clock;
    aligned = 1'b1;
    $display("[%0t] aligned: output clock %0d lane 0 is transmitted symbol %0d", $time, clock,
             base);
  endtask

  function automatic void note_error(input longint index);
    if (beat_error_first < 0 || index < beat_error_first) beat_error_first = index;
    if (index > beat_error_last) beat_error_last = index;
  endfunction

  task automatic check_beat(input longint clock);
    int zero_slots;
    int used_slots;
    int slots;
    slots = mode_16qam ? 4 : 2;
    zero_slots = 0;
    used_slots = 0;

    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        for (int slot = 0; slot < LLR_PER_SYM; slot++) begin
          logic signed [LLR_W-1:0] llr;
          llr = llr_at(pol, lane, slot);
          if (llr == -32)
            tb_error($sformatf("LLR -32 at clock %0d pol %0d lane %0d", clock, pol, lane));
          if (slot >= slots) begin
            if (llr != 0)
              tb_error(
                  $sformatf(
                  "QPSK slot %0d not zero at clock %0d pol %0d lane %0d", slot, clock, pol, lane));
          end else begin
            used_slots++;
            if (llr == 0) zero_slots++;
          end
        end
      end
    end
    out_all_zero[hist_slot(clock)] = zero_slots == used_slots;
    out_any_zero[hist_slot(clock)] = zero_slots != 0;
    begin
      int state;
      state = zero_slots == used_slots ? 0 : (zero_slots != 0 ? 2 : 1);
      if (state != llr_state) begin
        llr_change_t change;
        change.clock = clock;
        change.state = state;
        llr_changes.push_back(change);
        llr_state = state;
      end
    end

    beat_error_first = -1;
    beat_error_last = -1;
    if (!aligned || !sb_enable) return;
    beats_checked++;

    for (int lane = 0; lane < P; lane++) begin
      longint index;
      int pos;
      bit known;
      index = align_base + (clock - align_clock) * P + lane;
      pos   = kd_model_tx_pos(index);
      known = pos_known(pos);

      // flags
      flag_checks++;
      if (m_axis_tuser[lane] != (pos == 0) || m_axis_tuser[P+lane] != known) begin
        flag_errors++;
        if (flag_errors <= 5)
          tb_error($sformatf(
                   "flags at clock %0d lane %0d: sf_start %0b known %0b, position %0d",
                   clock,
                   lane,
                   m_axis_tuser[lane],
                   m_axis_tuser[P+lane],
                   pos
                   ));
      end

      // bits from the LLR signs
      for (int pol = 0; pol < NPOL; pol++) begin
        int sent;
        sent = kd_model_tx_bits(pol, index);
        if (sent < 0) begin
          missing_tx++;
          continue;
        end
        for (int slot = 0; slot < slots; slot++) begin
          logic signed [LLR_W-1:0] llr;
          bit decided;
          llr = llr_at(pol, lane, slot);
          decided = llr < 0;
          if (known) begin
            known_bits++;
            if (llr != 0 && decided != sent[slot]) begin
              known_errors++;
              note_error(index);
            end
          end else begin
            data_bits++;
            if (llr == 0) erasures++;
            else if (decided != sent[slot]) begin
              bit_errors++;
              pol_errors[pol]++;
              note_error(index);
            end
          end
        end
      end
    end
  endtask

  // LOCK BURST CHECK
  // Every rise of locked opens a window of LOCK_WINDOW_CLOCKS clocks. Its beats wait in
  // lock_pending until the first superframe start after the rise gives the alignment, which can
  // come a superframe later. A polarization of a beat is a burst when its wrong bits reach
  // lock_limit, which noise at the channel Es/N0 reaches with a probability of LOCK_FALSE_RATE
  // at most. The window stays short so that the slips of a low Es/N0 rarely fall in it.
  localparam int LOCK_WINDOW_CLOCKS = 64;
  localparam real LOCK_FALSE_RATE = 1.0e-9;  // per polarization and beat
  localparam real LOCK_BER_MARGIN = 4.0;  // on the theoretical BER
  localparam int LOCK_ALIGN_CLOCKS = SF_WORDS + LATENCY;

  typedef struct {
    longint              clock;
    logic [LLR_BITS-1:0] data;
  } lock_beat_t;

  lock_beat_t lock_pending[$];
  bit         lock_open;
  bit         lock_aligned;
  bit         lock_was_high;
  longint     lock_rise;
  longint     lock_base;
  longint     lock_clock;  // output clock whose lane 0 is lock_base
  int         lock_limit;
  int         lock_bits;  // bits per polarization and beat
  real        lock_esn0_db;
  int         lock_windows;
  int         lock_checked;
  int         lock_unchecked;
  int         lock_blind;  // windows whose Es/N0 leaves no room for the check
  longint     lock_beats;
  longint     lock_missing;
  longint     lock_bursts;
  longint     lock_window_bursts;
  longint     lock_burst_first;  // clocks from the rise
  longint     lock_burst_last;
  int         lock_worst = -1;
  int         lock_worst_pol;
  longint     lock_worst_after;  // clocks from the rise
  int         lock_worst_limit;
  real        lock_lowest_esn0_db = 99.0;

  // Smallest count that Binomial(bits, rate) reaches with a probability of LOCK_FALSE_RATE or less
  function automatic int noise_limit(input int bits, input real rate);
    real pmf[];
    real tail;
    pmf = new[bits + 1];
    pmf[0] = (1.0 - rate) ** bits;
    for (int count = 0; count < bits; count++)
      pmf[count+1] = pmf[count] * real'(bits - count) / real'(count + 1) * rate / (1.0 - rate);
    tail = 0.0;
    for (int count = bits; count >= 0; count--) begin
      if (tail + pmf[count] > LOCK_FALSE_RATE) return count + 1;
      tail += pmf[count];
    end
    return 0;
  endfunction

  task automatic lock_window_open(input longint clock);
    real rate;
    lock_open = 1'b1;
    lock_aligned = 1'b0;
    lock_rise = clock;
    lock_pending.delete();
    lock_windows++;
    lock_window_bursts = 0;
    lock_bits = P * (mode_16qam ? 4 : 2);
    lock_esn0_db = 10.0 * $log10(kd_model_get("esn0_linear"));
    if (lock_esn0_db < lock_lowest_esn0_db) lock_lowest_esn0_db = lock_esn0_db;
    rate = LOCK_BER_MARGIN * kd_model_theory_ber(int'(mode_16qam), lock_esn0_db);
    if (rate > 0.5) rate = 0.5;
    lock_limit = noise_limit(lock_bits, rate);
    if (lock_limit < lock_bits / 8) lock_limit = lock_bits / 8;
    $display("[%0t] locked rose at output clock %0d: burst limit %0d of %0d bits per polarization at %0.2f dB",
             $time, clock, lock_limit, lock_bits, lock_esn0_db);
  endtask

  function automatic void lock_window_close(input string reason);
    if (!lock_open) return;
    lock_open = 1'b0;
    lock_pending.delete();
    if (lock_window_bursts != 0)
      $display("[%0t] lock window of clock %0d: %0d polarization beats with a burst, from %0d to %0d clocks after the rise",
               $time, lock_rise, lock_window_bursts, lock_burst_first, lock_burst_last);
    if (lock_limit * 2 > lock_bits) begin
      lock_blind++;
      $display("[%0t] lock window of clock %0d not judged: limit %0d of %0d bits at %0.2f dB",
               $time, lock_rise, lock_limit, lock_bits, lock_esn0_db);
    end else if (lock_aligned) begin
      lock_checked++;
    end else begin
      lock_unchecked++;
      $display("[%0t] lock window of clock %0d not checked: %s", $time, lock_rise, reason);
    end
  endfunction

  function automatic void lock_check_word(input longint clock, input logic [LLR_BITS-1:0] data);
    int slots;
    slots = mode_16qam ? 4 : 2;
    lock_beats++;
    for (int pol = 0; pol < NPOL; pol++) begin
      int wrong;
      wrong = 0;
      for (int lane = 0; lane < P; lane++) begin
        int sent;
        sent = kd_model_tx_bits(pol, lock_base + (clock - lock_clock) * P + lane);
        if (sent < 0) begin
          lock_missing++;
          continue;
        end
        for (int slot = 0; slot < slots; slot++) begin
          logic signed [LLR_W-1:0] llr;
          llr = data[SYM_BITS*(pol*P+lane)+LLR_W*slot+:LLR_W];
          if (llr != 0 && (llr < 0) != sent[slot]) wrong++;
        end
      end
      if (wrong > lock_worst) begin
        lock_worst = wrong;
        lock_worst_pol = pol;
        lock_worst_after = clock - lock_rise;
        lock_worst_limit = lock_limit;
      end
      if (wrong >= lock_limit && lock_limit * 2 <= lock_bits) begin
        lock_bursts++;
        if (lock_window_bursts == 0) lock_burst_first = clock - lock_rise;
        lock_burst_last = clock - lock_rise;
        lock_window_bursts++;
        if (lock_window_bursts <= 2)
          tb_error($sformatf(
                 "burst after lock: output clock %0d (%0d after locked rose) pol %s has %0d of %0d bits wrong, limit %0d",
                 clock,
                 clock - lock_rise,
                 pol == 0 ? "X" : "Y",
                 wrong,
                 lock_bits,
                 lock_limit
                 ));
      end
    end
  endfunction

  task automatic lock_watch(input longint clock);
    bit high;
    high = m_axis_tuser[LOCK_BIT];
    if (!high) lock_window_close("locked fell before the first superframe start");
    if (high && !lock_was_high) lock_window_open(clock);
    lock_was_high = high;
    if (!lock_open || !m_axis_tvalid) return;

    if (!lock_aligned) begin
      longint base;
      if (start_base(base)) begin
        lock_base = base;
        lock_clock = clock;
        lock_aligned = 1'b1;
        foreach (lock_pending[index])
          lock_check_word(lock_pending[index].clock, lock_pending[index].data);
        lock_pending.delete();
      end else if (clock - lock_rise >= LOCK_ALIGN_CLOCKS) begin
        tb_error($sformatf("no superframe start within %0d clocks of the rise of locked at clock %0d",
                           LOCK_ALIGN_CLOCKS, lock_rise));
        lock_window_close("no superframe start");
        return;
      end else begin
        if (clock - lock_rise < LOCK_WINDOW_CLOCKS) begin
          lock_beat_t beat;
          beat.clock = clock;
          beat.data  = m_axis_tdata;
          lock_pending.push_back(beat);
        end
        return;
      end
    end
    if (clock - lock_rise < LOCK_WINDOW_CLOCKS) lock_check_word(clock, m_axis_tdata);
    if (clock - lock_rise + 1 >= LOCK_WINDOW_CLOCKS) lock_window_close("");
  endtask

  // Gives an open window time to close, then reports. A test that saw locked rise must have
  // checked at least one window.
  task automatic lock_check_finish();
    longint start;
    start = cycle;
    while (lock_open && cycle - start < LOCK_ALIGN_CLOCKS + LOCK_WINDOW_CLOCKS + 8) @(posedge clk);
    if (lock_open) lock_window_close("the test ended first");
    $display(
        "RESULT lock_burst windows=%0d checked=%0d worst=%0d pol=%s after=%0d limit=%0d bits=%0d beats=%0d unchecked=%0d blind=%0d lowest_esn0=%0.2f",
        lock_windows, lock_checked, lock_worst, lock_worst_pol == 0 ? "X" : "Y", lock_worst_after,
        lock_worst_limit, lock_bits, lock_beats, lock_unchecked, lock_blind, lock_lowest_esn0_db);
    if (lock_windows != 0 && lock_checked == 0)
      tb_error("locked rose but no window after it was checked");
    if (lock_missing != 0)
      tb_error($sformatf("%0d symbols after lock no longer kept by the model", lock_missing));
    if (lock_bursts != 0) tb_error($sformatf("%0d polarization beats with a burst after lock", lock_bursts));
  endtask

  // OUTPUT MONITOR
  task automatic monitor_output(input longint clock);
    longint entered;
    bit expected_valid;
    bit in_reset_now;

    in_reset_now = !rst_n;
    beats_seen++;
    out_valid[hist_slot(clock)] = m_axis_tvalid;
    out_sf_start[hist_slot(clock)] = |m_axis_tuser[P-1:0];
    out_clkctl[hist_slot(clock)] = int'(clkctl_word);
    out_all_zero[hist_slot(clock)] = 1'b0;
    out_any_zero[hist_slot(clock)] = 1'b0;

    if (!seen_reset) return;

    if (in_reset_now) begin
      lock_was_high = 1'b0;
      lock_window_close("reset");
      if (m_axis_tvalid !== 1'b0) tb_error($sformatf("TVALID high in reset at clock %0d", clock));
      if (m_axis_tuser !== '0) tb_error($sformatf("TUSER not zero in reset at clock %0d", clock));
      if (clkctl_word !== '0)
        tb_error($sformatf("clkctl_word not zero in reset at clock %0d", clock));
      if (pready !== 1'b0) tb_error($sformatf("PREADY high in reset at clock %0d", clock));
      return;
    end

    if ($isunknown({m_axis_tvalid, m_axis_tuser, clkctl_word, irq, pready, pslverr}))
      tb_error($sformatf("unknown output at clock %0d", clock));

    // tags
    if (m_axis_tuser[TAG_BIT]) begin
      tags_out++;
      if (tag_queue.size() == 0) begin
        tb_error($sformatf("tag out at clock %0d without a tag in", clock));
      end else begin
        entered = tag_queue.pop_front();
        if (clock - entered != LATENCY)
          tb_error($sformatf(
                   "tag latency %0d (in %0d, out %0d), expected %0d",
                   clock - entered,
                   entered,
                   clock,
                   LATENCY
                   ));
      end
    end
    while (tag_queue.size() != 0 && tag_queue[0] + LATENCY < clock) begin
      tb_error($sformatf("tag of clock %0d never came out", tag_queue[0]));
      void'(tag_queue.pop_front());
    end

    // TVALID follows the input word of LATENCY clocks earlier
    entered = clock - LATENCY;
    if (entered >= 0 && cycle - entered < HIST) begin
      expected_valid = in_accepted[hist_slot(entered)] && in_valid[hist_slot(entered)] &&
          entered > last_reset_clock;
      tvalid_checks++;
      if (m_axis_tvalid !== expected_valid)
        tb_error($sformatf(
                 "TVALID %0b at clock %0d, expected %0b", m_axis_tvalid, clock, expected_valid));
    end

    // lock and scoreboard
    out_locked = m_axis_tuser[LOCK_BIT];
    lock_watch(clock);
    if (sb_enable && aligned && !out_locked && m_axis_tvalid) begin
      lock_losses++;
      aligned = 1'b0;
      $display("[%0t] lock lost at output clock %0d", $time, clock);
    end
    if (m_axis_tvalid) begin
      if (!aligned && out_locked && sb_enable) try_align(clock);
      check_beat(clock);
    end
    if (sb_enable && aligned) begin
      clkctl_sum += real'(clkctl_word);
      clkctl_count++;
    end
  endtask

  // TRAFFIC
  // A negated -128 saturates to +127, as a clip would.
  function automatic int adc_quadrature(input int lane, input int index);
    int value;
    value = kd_model_adc(lane, index);
    if (!conjugate_input) return value;
    return value == -128 ? 127 : -value;
  endfunction

  task automatic drive_word(input longint clock);
    bit valid;
    bit tag;

    kd_model_step(int'(clkctl_word));
    for (int index = 0; index < S; index++) begin
      adc_xi[index] <= kd_adc_t'(kd_model_adc(0, index));
      adc_xq[index] <= kd_adc_t'(adc_quadrature(1, index));
      adc_yi[index] <= kd_adc_t'(kd_model_adc(2, index));
      adc_yq[index] <= kd_adc_t'(adc_quadrature(3, index));
    end

    valid = drive_valid && invalid_pending == 0;
    if (invalid_pending != 0) begin
      invalid_pending--;
      invalid_clocks.push_back(clock);
    end

    // tags on about one word in seven, on the two clocks around the reset release, and on demand
    tag_lfsr = {tag_lfsr[30:0], tag_lfsr[31] ^ tag_lfsr[21] ^ tag_lfsr[1] ^ tag_lfsr[0]};
    tag = (random_tags && (tag_lfsr % 7) == 0) || tag_next;
    if (rst_n && (high_run == 1 || high_run == 2)) tag = 1'b1;
    tag_next = 1'b0;

    adc_valid <= valid;
    adc_tag   <= tag;
    in_valid[hist_slot(clock)] = valid;
    in_tag[hist_slot(clock)] = tag;
    in_accepted[hist_slot(clock)] = 1'b0;
  endtask

  always @(posedge clk) begin
    // the clock that just ended
    if (rst_n === 1'b1) begin
      high_run++;
    end else begin
      high_run = 0;
      seen_reset = 1'b1;
      last_reset_clock = cycle - 1;
      tag_queue.delete();
    end
    if (cycle >= 1 && high_run > RESET_SYNC_CLOCKS) begin
      in_accepted[hist_slot(cycle-1)] = 1'b1;
      if (in_tag[hist_slot(cycle-1)]) begin
        tag_queue.push_back(cycle - 1);
        tags_in++;
      end
    end

    if (cycle >= 1) monitor_output(cycle - 1);

    if (model_ready) begin
      drive_word(cycle);
    end else begin
      adc_valid <= 1'b0;
      adc_tag   <= 1'b0;
      in_valid[hist_slot(cycle)] = 1'b0;
      in_tag[hist_slot(cycle)]   = 1'b0;
    end
    cycle <= cycle + 1;
  end

  // WATCHDOG
  longint max_cycles = 400000;

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d clocks without the end of the test", cycle);
  end

  // Es/N0 of the accuracy and tracking targets, where the double-precision model gives DP-16QAM a
  // BER of 1.0e-2 (make theory)
  function automatic real accuracy_esn0();
    return kd_model_esn0_for_ber(1, 1.0e-2);
  endfunction

  `include "kd_tb_tests_carrier.svh"
  `include "kd_tb_tests_acq.svh"
  `include "kd_tb_tests_seeds.svh"
  `include "kd_tb_tests_lock.svh"
  `include "kd_tb_tests.svh"

endmodule
