module tb_kd_ctrl;
  import kd_pkg::*;

  // ENVIRONMENT
  localparam int CAP_WORDS = 4096 / P;
  localparam int TO_MIMO = INGEST_DEPTH + CDCOMP_DEPTH + TIMING_DEPTH + MIMO_DEPTH;
  localparam int TO_DONE = TO_MIMO + FOE_DEPTH + CPR_DEPTH + DEMAP_DEPTH;
  localparam int NUM_TAPS = 60;
  localparam int SF_LEN = 16384;
  localparam longint WATCHDOG = 3_000_000;

  // REGISTER MAP, TYPED IN FROM THE MAP
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_PARAM = 16'h0004;
  localparam logic [15:0] A_CMD = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_MASK = 16'h0014;
  localparam logic [15:0] A_MODE = 16'h0100;
  localparam logic [15:0] A_CD = 16'h0104;
  localparam logic [15:0] A_LLR = 16'h0128;
  localparam logic [15:0] A_ADAPT_RATE = 16'h012C;
  localparam logic [15:0] A_CLIPS = 16'h030C;
  localparam logic [15:0] A_SLIPS = 16'h0300;
  localparam logic [15:0] A_REACQS = 16'h0308;
  localparam logic [15:0] A_ACQ_CD_SCAN = 16'h0240;
  localparam logic [15:0] A_ACQ_DD = 16'h0254;
  localparam logic [15:0] A_ACQ_TOTAL = 16'h0258;
  localparam logic [15:0] A_TAP = 16'h1000;
  localparam logic [15:0] A_CAPTURE = 16'h8000;

  localparam int NUM_STAGED = 12;
  localparam logic [31:0] STAGED_MASK[NUM_STAGED] = '{
      32'h0000_0FFF,
      32'h0000_FFFF,
      32'h1F1F_1F1F,
      32'h7F7F_7F7F,
      32'h000F_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hF7FF_FFFF,
      32'h00FF_FFFF,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_00FF
  };
  localparam logic [31:0] STAGED_RESET[NUM_STAGED] = '{
      32'h0000_0E48,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h000A_1000,
      32'h0100_0040,
      (kd_pkg::P <= 16) ? 32'h0000_0096 : 32'h0000_0086,
      32'h808F_3244,
      32'h0000_0000,
      32'h0000_00EE,
      32'h0000_0100,
      32'h0000_00BD
  };

  localparam logic [15:0] MONITOR_ADDR[8] = '{
      16'h0200,
      16'h0204,
      16'h0208,
      16'h020C,
      16'h0210,
      16'h0214,
      16'h0218,
      16'h021C
  };
  // Sequencer bounds and DD sub-mode times, in clocks
  localparam int SEQ_BOUND[7] = '{0, 1024, 512, 2304 + SF_WORDS, 64 + SF_WORDS, 64 + SF_WORDS, 256};
  localparam int SEQ_FOE_RETRY = 64 + 2 * SF_WORDS;  // FOE bound after a missed confirmation
  localparam int SEQ_REINIT_BOUND = 1024 + SF_WORDS;  // CMA bound after a reinit
  localparam int RDE_CLOCKS = 64;
  localparam int PILOT_UNTIL = 128;
  localparam int CMA_PICK_END = 64;  // start measure, start load and first adapting clock
  localparam int CMA_LOAD_AT = 69;
  localparam int CMA_RUN_FROM = 81;
  localparam int CONVERGE_WINDOW = 64;

  // 0x033C is reserved. It is decoded as read-only and its model counter never counts.
  localparam logic [15:0] COUNTER_ADDR[13] = '{
      16'h0300,
      16'h0304,
      16'h0308,
      16'h030C,
      16'h0310,
      16'h0320,
      16'h0324,
      16'h0328,
      16'h032C,
      16'h0330,
      16'h0334,
      16'h0338,
      16'h033C
  };

  typedef enum {
    K_NONE,
    K_RO,
    K_WO,
    K_RW,
    K_RW1C,
    K_STAGED,
    K_TAP,
    K_CAPTURE
  } kind_e;

  typedef enum {
    C_IDLE,
    C_WAIT,
    C_FLIGHT
  } commit_state_e;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  kd_cfg_t ctrl_all_cfg;
  kd_seq_t ctrl_all_seq;
  logic    ctrl_lock_acquired;
  logic ctrl_ingest_commit;
  logic ingest_ctrl_los = 1'b0;
  logic ingest_ctrl_low_power = 1'b0;
  logic [15:0] ingest_ctrl_clips = '0;
  logic ingest_ctrl_sat = 1'b0;
  logic signed [CD_W-1:0] cdcomp_ctrl_cd_in_use = '0;
  logic signed [CD_W-1:0] cdcomp_ctrl_scan_result = '0;
  logic cdcomp_ctrl_scan_busy = 1'b0;
  logic cdcomp_ctrl_scan_done = 1'b0;
  logic cdcomp_ctrl_sat = 1'b0;
  logic signed [CLKCTL_W-1:0] timing_ctrl_clkctl = '0;
  logic timing_ctrl_locked = 1'b0;
  logic timing_ctrl_sat = 1'b0;
  kd_sym_t [NPOL-1:0][P-1:0] mimo_ctrl_data;
  kd_sb_t mimo_ctrl_sb;
  logic mimo_ctrl_sat = 1'b0;
  logic signed [NCO_W-1:0] foe_ctrl_inc = '0;
  logic foe_ctrl_sat = 1'b0;
  kd_sym_t [NPOL-1:0][P-1:0] cpr_ctrl_data;
  kd_sb_t cpr_ctrl_sb;
  logic [7:0] cpr_ctrl_slips = '0;
  logic cpr_ctrl_sat = 1'b0;
  logic frame_ctrl_locked = 1'b0;
  logic frame_ctrl_detected = 1'b0;
  logic frame_foe_coarse_valid = 1'b0;
  logic frame_ctrl_lock_lost = 1'b0;
  logic lock_ctrl_locked = 1'b0;
  logic lock_ctrl_gained = 1'b0;
  logic [NPOL-1:0][SNR_W-1:0] frame_ctrl_snr = '0;
  logic demap_ctrl_commit_done;
  logic ctrl_adapt_tap_write;
  logic [5:0] ctrl_adapt_tap_addr;
  kd_tap_t ctrl_adapt_tap_wdata;
  logic ctrl_adapt_tap_load;
  kd_tap_t adapt_ctrl_tap_rdata;
  logic adapt_ctrl_reinit = 1'b0;
  logic adapt_ctrl_sat = 1'b0;
  logic [DGD_W-1:0] dgd_ctrl_value = '0;

  kd_ctrl u_dut (.*);

  // CLOCK, CYCLE COUNT AND WATCHDOG
  longint cycle = 0;
  int errors = 0;
  longint checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // DATA PATH STAND-IN
  // The marker reaches the MIMO output TO_MIMO clocks after launch and leaves demap after
  // TO_DONE clocks. Superframe positions run P symbols per clock from sf_offset.
  logic [TO_DONE-1:0] marker_line;
  logic pos_valid_drive = 1'b0;
  int sf_offset = 5;
  bit random_data = 1'b1;
  // Symbols at the MIMO output for the convergence test: 0 random bits, 1 clean 16QAM, 2 16QAM
  // with the other polarization mixed in at equal power, 3 clean QPSK, 4 16QAM with Gaussian
  // noise at 14.4 dB Es/N0, 5 16QAM with a quarter of its power from the other polarization, 6
  // clean symbols of the mode in the pending set, 7 QPSK with Gaussian noise at 7.33 dB, 8 QPSK
  // with the other polarization mixed in at equal power
  int mimo_shape = 0;

  // The symbol process draws from a generator of its own (xorshift32), so the stimulus does not
  // depend on the order in which the simulator resumes it and the test sequence in one time
  // step. That order differs between builds, and on one shared $urandom stream the RTL and the
  // netlist ran different register traffic from one seed.
  int unsigned data_state = 32'h1;

  // The synthesized netlist keeps the convergence verdict only in its flop, which resets through
  // the preset of an inverting cell, so QN holds the inverse.
  function automatic logic dut_converged();
`ifdef KD_NETLIST
    return !u_dut.\u_converge.converge_seq_done$_DFFE_PN0P_ .QN;
`else
    return u_dut.converge_seq_done;
`endif
  endfunction

  function automatic int unsigned data_random();
    data_state ^= data_state << 13;
    data_state ^= data_state >> 17;
    data_state ^= data_state << 5;
    return data_state;
  endfunction

  // Sum of twelve uniform draws, zero mean and a standard deviation of 1024
  function automatic int gaussian();
    int sum = 0;
    for (int draw = 0; draw < 12; draw++) sum += int'(data_random() % 1024);
    return sum - 6138;
  endfunction

  function automatic kd_sym_t shaped_symbol(input int shape);
    int level[4] = '{-768, -256, 256, 768};
    kd_sym_t symbol;
    int re;
    int im;
    if (shape == 6) shape = ctrl_all_cfg.mode_16qam ? 1 : 3;
    re = level[data_random() % 4];
    im = level[data_random() % 4];
    if (shape == 2) begin
      // the second 16QAM symbol at a quarter turn, both scaled by 1/sqrt(2)
      int re2 = level[data_random() % 4];
      int im2 = level[data_random() % 4];
      re = (re - im2) * 181 / 256;
      im = (im + re2) * 181 / 256;
    end else if (shape == 5) begin
      int re2 = level[data_random() % 4];
      int im2 = level[data_random() % 4];
      re = (re * 222 - im2 * 128) / 256;
      im = (im * 222 + re2 * 128) / 256;
    end else if (shape == 4) begin
      // 109 is the noise deviation per component for a symbol energy of 655,360 at 14.4 dB
      re = re + gaussian() * 109 / 1024;
      im = im + gaussian() * 109 / 1024;
    end else if (shape == 3 || shape == 7) begin
      re = re < 0 ? -512 : 512;
      im = im < 0 ? -512 : 512;
      // 220 is the noise deviation per component for a symbol energy of 524,288 at 7.33 dB
      if (shape == 7) begin
        re = re + gaussian() * 220 / 1024;
        im = im + gaussian() * 220 / 1024;
      end
    end else if (shape == 8) begin
      int re2 = data_random() % 2 != 0 ? -512 : 512;
      int im2 = data_random() % 2 != 0 ? -512 : 512;
      re = re < 0 ? -512 : 512;
      im = im < 0 ? -512 : 512;
      re = (re - im2) * 181 / 256;
      im = (im + re2) * 181 / 256;
    end
    symbol.re = SYM_W'(re);
    symbol.im = SYM_W'(im);
    return symbol;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_line <= '0;
    end else begin
      marker_line <= {marker_line[TO_DONE-2:0], ctrl_ingest_commit};
    end
  end

  assign demap_ctrl_commit_done = marker_line[TO_DONE-1];

  always @(posedge clk) begin
    #1;
    mimo_ctrl_sb           = '0;
    mimo_ctrl_sb.valid     = 1'b1;
    mimo_ctrl_sb.clean     = 1'b1;
    mimo_ctrl_sb.commit    = marker_line[TO_MIMO-1];
    mimo_ctrl_sb.pos_valid = pos_valid_drive;
    mimo_ctrl_sb.pos       = SF_POS_W'((longint'(sf_offset) + longint'(P) * cycle) % SF_LEN);
    cpr_ctrl_sb            = '0;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        if (mimo_shape != 0) mimo_ctrl_data[pol][lane] = shaped_symbol(mimo_shape);
        else mimo_ctrl_data[pol][lane] = random_data ? 24'(data_random()) : '0;
        cpr_ctrl_data[pol][lane] = random_data ? 24'(data_random()) : '0;
      end
    end
  end

  // TAP STORE STAND-IN
  kd_tap_t tap_store[64];

  initial begin
    for (int index = 0; index < 64; index++) begin
      tap_store[index] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_adapt_tap_write) begin
      tap_store[ctrl_adapt_tap_addr] <= ctrl_adapt_tap_wdata;
    end
    adapt_ctrl_tap_rdata <= tap_store[ctrl_adapt_tap_addr];
  end

  // MAP DECODE
  function automatic kind_e kind_of(input logic [15:0] address);
    logic [15:0] word;
    word = {address[15:2], 2'b00};
    if (word >= A_CAPTURE) return K_CAPTURE;
    if (word >= A_TAP && word < A_TAP + 16'(4 * NUM_TAPS)) return K_TAP;
    if (word == A_ID || word == A_PARAM || word == A_STATUS) return K_RO;
    if (word == A_CMD) return K_WO;
    if (word == A_IRQ_STATUS) return K_RW1C;
    if (word == A_IRQ_MASK) return K_RW;
    if (word >= A_MODE && word <= A_ADAPT_RATE) return K_STAGED;
    for (int index = 0; index < 8; index++) begin
      if (word == MONITOR_ADDR[index]) return K_RO;
    end
    for (int index = 0; index < 13; index++) begin
      if (word == COUNTER_ADDR[index]) return K_RO;
    end
    if (word >= A_ACQ_CD_SCAN && word <= A_ACQ_TOTAL) return K_RO;
    return K_NONE;
  endfunction

  function automatic kd_cfg_t cfg_from_regs(input logic [31:0] regs[NUM_STAGED]);
    kd_cfg_t cfg;
    cfg.mode_16qam         = regs[0][0];
    cfg.seq_enable         = regs[0][1];
    cfg.cd_scan_enable     = regs[0][2];
    cfg.timing_enable      = regs[0][3];
    cfg.adapt_enable       = regs[0][4];
    cfg.foe_track_enable   = regs[0][5];
    cfg.cpr_enable         = regs[0][6];
    cfg.llr_scale_auto     = regs[0][7];
    cfg.capture_at_cpr     = regs[0][8];
    cfg.dc_enable          = regs[0][9];
    cfg.agc_enable         = regs[0][10];
    cfg.iq_enable          = regs[0][11];
    cfg.cd_value           = regs[1][15:0];
    for (int lane = 0; lane < 4; lane++) begin
      cfg.deskew[lane]  = regs[2][8*lane+:5];
      cfg.iq_skew[lane] = regs[3][8*lane+:7];
    end
    cfg.agc_target         = regs[4][15:0];
    cfg.agc_shift          = regs[4][19:16];
    cfg.los_threshold      = regs[5][15:0];
    cfg.los_count          = regs[5][31:16];
    cfg.timing_kp_shift    = regs[6][3:0];
    cfg.timing_ki_shift    = regs[6][7:4];
    cfg.adapt_mu_cma       = regs[7][3:0];
    cfg.adapt_mu_rde       = regs[7][7:4];
    cfg.adapt_mu_pilot     = regs[7][11:8];
    cfg.adapt_mu_dd        = regs[7][15:12];
    cfg.adapt_leak_shift   = regs[7][19:16];
    cfg.adapt_cog_shift    = regs[7][23:20];
    cfg.adapt_force_mode   = kd_adapt_mode_e'(regs[7][25:24]);
    cfg.adapt_force        = regs[7][26];
    cfg.adapt_mu_cma_track = regs[7][31:28];
    cfg.foe_inc            = regs[8][23:0];
    cfg.foe_kp_shift       = regs[9][3:0];
    cfg.foe_ki_shift       = regs[9][7:4];
    cfg.llr_scale          = regs[10][15:0];
    cfg.adapt_rate_shift   = regs[11][3:0];
    cfg.adapt_rate_leak    = regs[11][7:4];
    return cfg;
  endfunction

  // REFERENCE MODEL STATE
  logic [31:0] m_staged[NUM_STAGED];
  logic [7:0] m_irq_status;
  logic [7:0] m_irq_mask;
  logic [31:0] m_counter[13];
  // Hardware state is read as it was in the clock before the access.
  logic [31:0] m_counter_read[13];
  logic [31:0] m_status_read;
  logic [7:0] m_irq_status_read;
  int m_acq_time_read[6];
  logic [31:0] m_acq_total_read;
  commit_state_e m_commit;
  bit m_held;
  kd_cfg_t m_pending;
  bit m_marker;
  bit m_adapt_in_use;
  longint m_timer;
  bit m_cap_busy;
  bit m_cap_done;
  bit m_cap_armed;
  bit m_cap_at_cpr;
  bit m_cap_source;
  int m_cap_index;
  kd_sym_t [NPOL-1:0][P-1:0] m_cap_buffer[CAP_WORDS];
  bit m_prev_select;  // PSEL in the clock before, out of reset
  bit m_prev_cap_read;
  bit m_los_prev;
  // Completion pulses, which reach IRQ_STATUS one clock after the event
  bit m_commit_done_prev;
  bit m_cap_finished_prev;
  kd_seq_t m_seq;
  bit m_seq_counted;  // the pulse in m_seq counts in REACQS and sets the REACQ irq
  int m_seq_time;
  bit m_detected_prev;  // frame_ctrl_detected of the clock before
  bit m_foe_retried;  // FOE has restarted its time in this visit
  bit m_reinit_used;  // a reinit has restarted CMA in this attempt
  bit m_converged;  // the convergence test's verdict, checked on its own in test_seq_converge
  bit m_acquired;
  bit m_acquiring;
  bit m_scan_enable_prev;
  int m_acq_time[6];
  logic [31:0] m_acq_total;
  longint m_completions;
  longint m_marker_cycle[$];
  longint m_cap_finish_count;
  longint m_launch_checked;

  // Events seen by directed tests
  longint marker_count = 0;

  function automatic void model_reset();
    for (int index = 0; index < NUM_STAGED; index++) begin
      m_staged[index] = STAGED_RESET[index];
    end
    m_irq_status = '0;
    m_irq_mask   = '0;
    for (int index = 0; index < 13; index++) begin
      m_counter[index] = '0;
    end
    m_commit           = C_IDLE;
    m_held             = 1'b0;
    m_pending          = cfg_from_regs(STAGED_RESET);
    m_marker           = 1'b0;
    m_adapt_in_use     = 1'b0;
    m_timer            = 0;
    m_cap_busy         = 1'b0;
    m_cap_done         = 1'b0;
    m_cap_armed        = 1'b1;
    m_cap_at_cpr       = 1'b0;
    m_cap_source       = 1'b0;
    m_cap_index        = 0;
    m_prev_select      = 1'b0;
    m_prev_cap_read    = 1'b0;
    m_los_prev         = 1'b0;
    m_commit_done_prev = 1'b0;
    m_cap_finished_prev = 1'b0;
    m_seq              = '0;
    m_seq.state        = SEQ_IDLE;
    m_seq.timing_track = 1'b1;
    m_seq.frame_search = 1'b1;
    m_seq.adapt_run    = 1'b1;
    m_seq.foe_track    = 1'b1;
    m_seq.adapt_mode   = ADAPT_CMA;
    m_seq_counted      = 1'b0;
    m_seq_time         = 0;
    m_detected_prev    = 1'b0;
    m_foe_retried      = 1'b0;
    m_reinit_used      = 1'b0;
    m_acquired         = 1'b0;
    m_acquiring        = 1'b0;
    m_scan_enable_prev = 1'b0;
    m_acq_total        = '0;
    for (int index = 0; index < 6; index++) begin
      m_acq_time[index] = 0;
    end
    m_counter_read   = m_counter;
    m_acq_time_read  = m_acq_time;
    m_acq_total_read = m_acq_total;
    m_status_read      = model_status(unit_view());
    m_irq_status_read  = m_irq_status;
  endfunction

  function automatic logic [31:0] symbol_word(input kd_sym_t symbol);
    logic [31:0] word;
    word = '0;
    word[SYM_W-1:0] = symbol.re;
    word[16+:SYM_W] = symbol.im;
    return word;
  endfunction

  // Unit ports that a register read shows, as they were in the clock before the access
  typedef struct {
    logic los;
    logic out_locked;
    logic timing_locked;
    logic scan_busy;
    logic [15:0] cd_in_use;
    logic [15:0] scan_result;
    logic [23:0] foe_inc;
    logic [15:0] snr[2];
    logic [15:0] clkctl;
    logic pos_valid;
    logic [SF_POS_W-1:0] pos;
  } unit_view_t;

  unit_view_t m_units_prev;

  function automatic unit_view_t unit_view();
    unit_view_t view;
    view.los           = ingest_ctrl_los;
    view.out_locked    = lock_ctrl_locked;
    view.timing_locked = timing_ctrl_locked;
    view.scan_busy     = cdcomp_ctrl_scan_busy;
    view.cd_in_use     = cdcomp_ctrl_cd_in_use;
    view.scan_result   = cdcomp_ctrl_scan_result;
    view.foe_inc       = foe_ctrl_inc;
    view.snr[0]        = frame_ctrl_snr[0];
    view.snr[1]        = frame_ctrl_snr[1];
    view.clkctl        = timing_ctrl_clkctl;
    view.pos_valid     = mimo_ctrl_sb.pos_valid;
    view.pos           = mimo_ctrl_sb.pos;
    return view;
  endfunction

  function automatic logic [31:0] model_status(input unit_view_t units);
    return {
      17'd0,
      3'(m_seq.state),
      1'b0,
      m_acquired,
      m_seq.scan_forced,
      units.scan_busy,
      m_cap_armed,
      m_cap_done,
      m_cap_busy,
      units.timing_locked,
      units.out_locked,
      units.los,
      (m_commit == C_WAIT) || m_held,
      m_commit != C_IDLE
    };
  endfunction

  function automatic logic [31:0] model_read(input logic [15:0] address);
    unit_view_t units;
    logic [15:0] word;
    int index;
    int symbol;
    word = {address[15:2], 2'b00};
    units = m_units_prev;
    case (kind_of(
        address
    ))
      K_CAPTURE: begin
        index  = int'(address[14:2]);
        symbol = index / 2;
        return symbol_word(m_cap_buffer[symbol/P][index%2][symbol%P]);
      end
      K_TAP: return {4'h0, tap_store[(word-A_TAP)/4].im, 4'h0, tap_store[(word-A_TAP)/4].re};
      K_STAGED: return m_staged[(word-A_MODE)/4];
      default: ;
    endcase
    case (word)
      A_ID: return 32'h4B44_0001;
      A_PARAM: return {8'd0, 8'd105, 8'd15, 8'(P)};
      A_CMD: return '0;
      A_STATUS: return m_status_read;
      A_IRQ_STATUS: return {24'd0, m_irq_status_read};
      A_IRQ_MASK: return {24'd0, m_irq_mask};
      16'h0200: return {16'd0, units.cd_in_use};
      16'h0204: return {16'd0, units.scan_result};
      16'h0208: return {8'd0, units.foe_inc};
      16'h020C: return {16'd0, units.snr[0]};
      16'h0210: return {16'd0, units.snr[1]};
      16'h0214: return '0;
      16'h0218: return {16'd0, units.clkctl};
      16'h021C: return {15'd0, units.pos_valid, 2'd0, units.pos};
      A_ACQ_TOTAL: return m_acq_total_read;
      default: ;
    endcase
    if (word >= A_ACQ_CD_SCAN && word < A_ACQ_TOTAL) begin
      return 32'(m_acq_time_read[(word-A_ACQ_CD_SCAN)/4]);
    end
    for (int counter = 0; counter < 13; counter++) begin
      if (word == COUNTER_ADDR[counter]) return m_counter_read[counter];
    end
    return '0;
  endfunction

  function automatic logic [31:0] saturate_add(input logic [31:0] value, input int increment);
    longint sum;
    sum = longint'(value) + longint'(increment);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  // SEQUENCER MODEL
  // Written from the sequencer section of the unit note, one clock per call, with the inputs
  // and the pending set of the current clock.
  function automatic kd_seq_state_e restart_state(input kd_cfg_t cfg, input bit forced);
    return (cfg.cd_scan_enable || forced) ? SEQ_CD_SCAN : SEQ_TIMING;
  endfunction

  function automatic void model_sequencer(input kd_cfg_t cfg, input bit command,
                                          input bit clear);
    kd_seq_state_e state;
    kd_seq_state_e next;
    bit settled;
    bit own_pulse;
    bit launch;
    bit forced;
    bit exit;
    bit loss;
    bit bounded;
    bit miss;
    bit retry;
    bit reinit;
    bit reconverge;
    bit rerun;
    int bound;
    bit attempt;
    bit complete;
    int time_next;
    kd_seq_t out;

    state   = m_seq.state;
    settled = m_seq_time >= 1;
    forced  = m_seq.scan_forced && !command;
    bounded = state inside {SEQ_CD_SCAN, SEQ_TIMING, SEQ_CMA, SEQ_FOE, SEQ_FRAME};
    case (state)
      SEQ_CD_SCAN: exit = cdcomp_ctrl_scan_done;
      SEQ_TIMING:  exit = settled && timing_ctrl_locked;
      SEQ_CMA:     exit = settled && m_seq.frame_search && frame_ctrl_detected;
      SEQ_FOE:     exit = frame_foe_coarse_valid;
      SEQ_FRAME:   exit = settled && frame_ctrl_locked;
      default:     exit = 1'b0;
    endcase
    miss  = state == SEQ_FOE && m_detected_prev && !frame_ctrl_detected;
    bound = (state == SEQ_FOE && m_foe_retried) ? SEQ_FOE_RETRY : SEQ_BOUND[state];
    if (state == SEQ_CMA && m_reinit_used) bound = SEQ_REINIT_BOUND;
    reinit = adapt_ctrl_reinit && state inside {SEQ_CMA, SEQ_FOE, SEQ_FRAME, SEQ_DD};
    loss = settled && ((state inside {SEQ_CMA, SEQ_FOE, SEQ_FRAME, SEQ_DD} && !timing_ctrl_locked)
                    || (state == SEQ_DD && !frame_ctrl_locked));

    next = state;
    own_pulse = 1'b0;
    launch = 1'b0;
    retry = 1'b0;
    reconverge = 1'b0;
    if (!cfg.seq_enable) begin
      next = SEQ_IDLE;
    end else if (state == SEQ_IDLE) begin
      next = restart_state(cfg, forced);
      launch = 1'b1;
    end else if (ingest_ctrl_los) begin
      next = SEQ_LOS_WAIT;
    end else if (state == SEQ_LOS_WAIT) begin
      if (settled) begin
        next = restart_state(cfg, forced);
        own_pulse = 1'b1;
      end
    end else if (command) begin
      next = restart_state(cfg, forced);
      own_pulse = 1'b1;
    end else if (loss) begin
      next = SEQ_TIMING;
      own_pulse = 1'b1;
    end else if (reinit && m_reinit_used && state != SEQ_CMA) begin
      next = SEQ_TIMING;
      own_pulse = 1'b1;
    end else if (reinit && !m_reinit_used) begin
      next = SEQ_CMA;
      reconverge = 1'b1;
    end else if (exit && !reinit) begin
      next = kd_seq_state_e'(state + 1);
    end else if (miss && !m_foe_retried) begin
      retry = 1'b1;
    end else if (bounded && m_seq_time == bound - 1) begin
      forced = forced || !cfg.cd_scan_enable;
      next = restart_state(cfg, forced);
      own_pulse = 1'b1;
    end

    time_next = (next != state || own_pulse || command || retry || reconverge) ? 0 :
        m_seq_time + 1;
    complete = state == SEQ_DD && next == SEQ_DD && m_seq_time == SEQ_BOUND[SEQ_DD] - 1;
    if (complete) m_completions++;

    // State times and total
    attempt = next != SEQ_IDLE && (state == SEQ_IDLE || own_pulse || command
                                   || (reconverge && !m_acquiring));
    rerun = next != SEQ_IDLE && (reconverge || (m_reinit_used && !attempt && !complete));
    if (attempt) begin
      for (int index = 0; index < 6; index++) m_acq_time[index] = 0;
      if (!m_acquiring) m_acq_total = '0;
      else m_acq_total = saturate_add(m_acq_total, 1);
    end else if (m_acquiring) begin
      if (state inside {[SEQ_CD_SCAN : SEQ_DD]}) m_acq_time[state-1]++;
      m_acq_total = saturate_add(m_acq_total, 1);
    end
    m_acquired  = next == SEQ_DD && (m_acquired || complete);
    m_acquiring = next != SEQ_IDLE && (attempt || (m_acquiring && !complete));

    // Outputs
    out               = '0;
    out.state         = next;
    out.freeze        = ingest_ctrl_los;
    out.reacquire     = (own_pulse || command || launch) && !m_seq.reacquire;
    out.counter_clear = clear;
    out.scan_forced   = forced;
    out.adapt_mode    = ADAPT_CMA;
    out.timing_track  = next != SEQ_CD_SCAN;
    out.adapt_run     = next inside {SEQ_IDLE, SEQ_CMA, SEQ_FOE, SEQ_FRAME, SEQ_DD};
    out.foe_track     = next inside {SEQ_IDLE, SEQ_FRAME, SEQ_DD};
    out.frame_search  = next inside {SEQ_IDLE, SEQ_FOE, SEQ_FRAME, SEQ_DD};
    if (next == SEQ_CMA) begin
      out.frame_search = !reinit && m_converged;
      out.start_pick   = !rerun && time_next < CMA_PICK_END;
      out.start_load   = !rerun && time_next == CMA_LOAD_AT;
      out.adapt_run    = rerun || time_next >= CMA_RUN_FROM;
    end
    if (next == SEQ_DD) begin
      if (time_next >= PILOT_UNTIL) out.adapt_mode = ADAPT_DD;
      else if (cfg.mode_16qam && time_next < RDE_CLOCKS) out.adapt_mode = ADAPT_RDE;
      else out.adapt_mode = ADAPT_PILOT;
    end
    if (next == SEQ_CD_SCAN) begin
      out.scan_start = time_next == 0;
    end else if (!cfg.seq_enable) begin
      out.scan_start = cfg.cd_scan_enable && (!m_scan_enable_prev || command);
    end

    m_seq_counted = (own_pulse || command) && !m_seq.reacquire;
    m_seq = out;
    m_seq_time = time_next;
    m_foe_retried = next == SEQ_FOE && (m_foe_retried || retry);
    m_reinit_used = rerun;
    m_detected_prev = frame_ctrl_detected;
    m_scan_enable_prev = cfg.cd_scan_enable;
  endfunction

  // REFERENCE MODEL
  // Runs at the falling edge, where inputs and the bus are settled, and computes what the
  // next rising edge will do.
  always @(negedge clk) begin
    kind_e kind;
    bit access;
    bit expect_ready;
    bit expect_error;
    bit write_done;
    logic [5:0] cmd;
    logic [7:0] irq_clear;
    logic [7:0] irq_set;
    bit launch;
    bit boundary;
    bit finish;
    bit commit_done;
    bit auto_start;
    bit capture_start;
    bit capture_last;
    kd_cfg_t cfg_now;
    int increment[13];

    if (!rst_n) begin
      if (pready !== 1'b0) fail("PREADY high in reset");
      if (pslverr !== 1'b0) fail("PSLVERR high in reset");
      model_reset();
    end else begin
      cfg_now      = m_pending;
      kind         = kind_of(paddr);
      access       = psel && penable;
      expect_ready = 1'b1;
      if (access && !m_prev_select) expect_ready = 1'b0;
      if (access && !pwrite && kind == K_CAPTURE && !m_cap_busy && !m_prev_cap_read) begin
        expect_ready = 1'b0;
      end

      if (pwrite) begin
        expect_error = pstrb != 4'hF || kind == K_NONE || kind == K_RO || kind == K_CAPTURE
                    || (kind == K_STAGED && (m_commit == C_WAIT || m_held))
                    || (kind == K_TAP && (m_adapt_in_use || m_pending.adapt_enable));
      end else begin
        expect_error = kind == K_NONE || (kind == K_CAPTURE && m_cap_busy);
      end

      write_done = 1'b0;

      // BUS CHECKS
      if (!access) begin
        if (pready !== 1'b0) fail("PREADY outside the access phase");
        if (pslverr !== 1'b0) fail("PSLVERR outside the access phase");
      end else if (pready !== expect_ready) begin
        fail($sformatf("PREADY %b, expected %b at 0x%04h", pready, expect_ready, paddr));
      end else if (pready) begin
        checks++;
        if (pslverr !== expect_error) begin
          fail($sformatf(
               "PSLVERR %b, expected %b, %s 0x%04h",
               pslverr,
               expect_error,
               pwrite ? "write" : "read",
               paddr
               ));
        end
        if (!pwrite && !expect_error && prdata !== model_read(paddr)) begin
          fail($sformatf(
               "read 0x%04h returned 0x%08h, expected 0x%08h", paddr, prdata, model_read(paddr)));
        end
        if (!pwrite && expect_error && prdata !== '0) fail("PRDATA not zero on an error");
        write_done = pwrite && !expect_error;
      end

      // OUTPUT CHECKS
      cmd = (write_done && kind == K_WO) ? pwdata[5:0] : '0;

      if (ctrl_adapt_tap_load !== cmd[5]) fail("TAP_LOAD pulse");
      if (ctrl_adapt_tap_write !== (write_done && kind == K_TAP)) fail("tap write strobe");
      if (write_done && kind == K_TAP) begin
        if (ctrl_adapt_tap_addr !== 6'((paddr - A_TAP) / 4)) fail("tap write address");
        if (ctrl_adapt_tap_wdata.re !== pwdata[11:0] || ctrl_adapt_tap_wdata.im !== pwdata[27:16])
          fail("tap write data");
      end
      if (ctrl_ingest_commit !== m_marker) begin
        fail($sformatf("marker %b, expected %b", ctrl_ingest_commit, m_marker));
      end
      if (ctrl_all_cfg !== m_pending) fail("pending set differs from the model");
      if (ctrl_all_seq !== m_seq) fail("sequencer outputs differ from the model");
      if (ctrl_lock_acquired !== m_acquired) fail("acquired output differs from the model");
      if (irq !== |(m_irq_status & m_irq_mask)) fail("irq is not status AND mask");

      // COMMIT
      boundary = pos_valid_drive
               ? ((longint'(mimo_ctrl_sb.pos) + longint'(TO_MIMO + 1) * P) % SF_LEN < P)
               : ((m_timer + 1) % SF_WORDS == 0);
      launch = m_commit == C_WAIT && boundary;
      finish = m_commit == C_FLIGHT && demap_ctrl_commit_done;
      commit_done = finish && !m_held && !cmd[0];
      if (demap_ctrl_commit_done && m_commit != C_FLIGHT) fail("marker left without a commit");

      // CAPTURE
      auto_start = frame_ctrl_lock_lost && m_cap_armed && !m_cap_busy;
      capture_start = cmd[2] || auto_start;
      capture_last = m_cap_busy && m_cap_index == CAP_WORDS - 1;

      // INTERRUPT SETS
      irq_set = '0;
      irq_set[0] = ingest_ctrl_los && !m_los_prev;
      irq_set[1] = frame_ctrl_lock_lost;
      irq_set[2] = lock_ctrl_gained;
      irq_set[3] = m_seq_counted;
      irq_set[4] = m_cap_finished_prev;
      irq_set[5] = cpr_ctrl_slips != 0;
      irq_set[6] = ingest_ctrl_sat || cdcomp_ctrl_sat || timing_ctrl_sat || mimo_ctrl_sat
                || adapt_ctrl_sat || foe_ctrl_sat || cpr_ctrl_sat;
      irq_set[7] = m_commit_done_prev;
      irq_clear = (write_done && paddr[15:2] == A_IRQ_STATUS[15:2]) ? pwdata[7:0] : '0;

      // UPDATE: REGISTERS
      m_status_read     = model_status(unit_view());
      m_irq_status_read = m_irq_status;
      m_counter_read    = m_counter;
      m_acq_time_read  = m_acq_time;
      m_acq_total_read = m_acq_total;
      if (write_done && kind == K_STAGED) begin
        m_staged[(paddr[15:2]-A_MODE[15:2])] = pwdata & STAGED_MASK[paddr[15:2]-A_MODE[15:2]];
      end
      if (write_done && paddr[15:2] == A_IRQ_MASK[15:2]) m_irq_mask = pwdata[7:0];
      m_irq_status = (m_irq_status & ~irq_clear) | irq_set;

      // UPDATE: COUNTERS
      increment = '{
          int'(cpr_ctrl_slips),
          int'(adapt_ctrl_reinit),
          int'(m_seq_counted),
          int'(ingest_ctrl_clips),
          int'(frame_ctrl_lock_lost),
          int'(ingest_ctrl_sat),
          int'(cdcomp_ctrl_sat),
          int'(timing_ctrl_sat),
          int'(mimo_ctrl_sat),
          int'(adapt_ctrl_sat),
          int'(foe_ctrl_sat),
          int'(cpr_ctrl_sat),
          0
      };
      for (int counter = 0; counter < 13; counter++) begin
        m_counter[counter] = cmd[3] ? '0 : saturate_add(m_counter[counter], increment[counter]);
      end

      // UPDATE: COMMIT
      if (launch) m_pending = cfg_from_regs(m_staged);
      m_marker = launch;
      if (finish) m_adapt_in_use = m_pending.adapt_enable;
      case (m_commit)
        C_IDLE: if (cmd[0]) m_commit = C_WAIT;
        C_WAIT: if (launch) m_commit = C_FLIGHT;
        default: begin
          if (finish) begin
            m_commit = (m_held || cmd[0]) ? C_WAIT : C_IDLE;
            m_held   = 1'b0;
          end else if (cmd[0]) begin
            m_held = 1'b1;
          end
        end
      endcase
      m_timer++;

      // UPDATE: CAPTURE
      if (m_cap_busy) begin
        m_cap_buffer[m_cap_index] = m_cap_source ? cpr_ctrl_data : mimo_ctrl_data;
      end
      m_prev_cap_read = psel && !pwrite && kind == K_CAPTURE && !m_cap_busy;
      if (cmd[4]) m_cap_armed = 1'b1;
      else if (auto_start || (capture_last && !capture_start)) m_cap_armed = 1'b0;
      if (capture_start) begin
        m_cap_busy   = 1'b1;
        m_cap_done   = 1'b0;
        m_cap_index  = 0;
        m_cap_source = m_cap_at_cpr;
      end else if (capture_last) begin
        m_cap_busy = 1'b0;
        m_cap_done = 1'b1;
        m_cap_finish_count++;
      end else if (m_cap_busy) begin
        m_cap_index++;
      end
      if (mimo_ctrl_sb.commit) m_cap_at_cpr = m_pending.capture_at_cpr;

      // UPDATE: SEQUENCER AND MISCELLANEOUS
      m_converged = dut_converged();
      model_sequencer(cfg_now, cmd[1], cmd[3]);
      m_los_prev             = ingest_ctrl_los;
      m_commit_done_prev     = commit_done;
      m_cap_finished_prev    = capture_last && !capture_start;
      m_prev_select          = psel;
    end
    m_units_prev = unit_view();
  end

  // MARKER ALIGNMENT
  // Independent of the launch rule: the marker must meet the word after a boundary at the
  // MIMO output.
  always @(negedge clk) begin
    if (rst_n && ctrl_ingest_commit) begin
      marker_count++;
    end
    if (rst_n && mimo_ctrl_sb.commit && mimo_ctrl_sb.pos_valid) begin
      m_launch_checked++;
      if (mimo_ctrl_sb.pos >= P) begin
        fail($sformatf("marker reached the MIMO output at position %0d", mimo_ctrl_sb.pos));
      end
    end
  end

  bit commit_at_done;

  always @(negedge clk) begin
    if (psel && penable && pwrite && paddr == A_CMD && pwdata[0] && demap_ctrl_commit_done) begin
      commit_at_done = 1'b1;
    end
  end

  // APB MASTER
  // Each access leaves its read data, PSLVERR and wait states here for the caller to check.
  logic [31:0] apb_rdata;
  logic apb_error;
  int apb_waits;

  // Waits for PREADY in the access phase, keeps the results and returns the bus to idle
  task automatic finish_access(input logic [15:0] address);
    apb_waits = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      apb_waits++;
      if (apb_waits > 8) $fatal(1, "APB transfer to 0x%04h never completed", address);
    end
    apb_rdata = prdata;
    apb_error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 16'($urandom);
    pwdata  = $urandom;
    pwrite  = 1'($urandom);
  endtask

  task automatic drive_setup(input bit write, input logic [15:0] address, input logic [31:0] data,
                             input logic [3:0] strobe);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = strobe;
    pprot   = 3'($urandom);
  endtask

  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe);
    @(posedge clk);
    #1;
    drive_setup(write, address, data, strobe);
    @(posedge clk);
    #1;
    penable = 1'b1;
    finish_access(address);
  endtask

  task automatic write_reg(input logic [15:0] address, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    apb_access(1'b1, address, data, 4'hF);
    if (apb_error !== expect_error) begin
      fail($sformatf("write 0x%04h: PSLVERR %b, expected %b", address, apb_error, expect_error));
    end
  endtask

  // A read whose data only the bus monitor compares with the model
  task automatic read_access(input logic [15:0] address, input bit expect_error = 1'b0);
    apb_access(1'b0, address, '0, 4'h0);
    if (apb_error !== expect_error) begin
      fail($sformatf("read 0x%04h: PSLVERR %b, expected %b", address, apb_error, expect_error));
    end
  endtask

  task automatic read_reg(input logic [15:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    read_access(address, expect_error);
    data = apb_rdata;
  endtask

  task automatic expect_reg(input logic [15:0] address, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(address, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("0x%04h reads 0x%08h, expected 0x%08h", address, data, expected));
    end
  endtask

  // Called in a reset clock: the setup phase falls in it and the access phase starts in the
  // first clock after reset. Leaves the data, PSLVERR and wait states in the apb_* results.
  task automatic access_as_reset_ends(input bit write, input logic [15:0] address,
                                      input logic [31:0] data = '0);
    #1;
    drive_setup(write, address, data, 4'hF);
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    penable = 1'b1;
    finish_access(address);
  endtask

  // Asserts reset just after an edge and returns two edges later, with reset still low
  task automatic enter_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic apply_reset(input int clocks = 4);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic wait_commit_idle();
    logic [31:0] status;
    int polls = 0;
    do begin
      read_reg(A_STATUS, status);
      polls++;
      if (polls > 2000) $fatal(1, "COMMIT_PENDING never cleared");
    end while (status[0]);
  endtask

  task automatic wait_capture_idle();
    logic [31:0] status;
    int polls = 0;
    do begin
      read_reg(A_STATUS, status);
      polls++;
      if (polls > 2000) $fatal(1, "capture never finished");
    end while (status[5]);
  endtask

  // TESTS
  task automatic test_reset_values();
    $display("test: reset values");
    for (int index = 0; index < NUM_STAGED; index++) begin
      expect_reg(A_MODE + 16'(4 * index), STAGED_RESET[index]);
    end
    expect_reg(A_ID, 32'h4B44_0001);
    expect_reg(A_PARAM, {8'd0, 8'd105, 8'd15, 8'(P)});
    expect_reg(A_CMD, '0);
    expect_reg(A_STATUS, 32'h0000_0080);
    expect_reg(A_IRQ_STATUS, '0);
    expect_reg(A_IRQ_MASK, '0);
    for (int index = 0; index < 8; index++) begin
      read_access(MONITOR_ADDR[index]);
    end
    for (int index = 0; index < 13; index++) begin
      expect_reg(COUNTER_ADDR[index], '0);
    end
    expect_reg(16'h0002, 32'h4B44_0001);
  endtask

  task automatic test_access_types();
    logic [31:0] value;
    $display("test: access types");

    // Staging read back through the field masks
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < NUM_STAGED; index++) begin
        value = $urandom;
        write_reg(A_MODE + 16'(4 * index), value);
        expect_reg(A_MODE + 16'(4 * index), value & STAGED_MASK[index]);
      end
    end
    for (int index = 0; index < NUM_STAGED; index++) begin
      write_reg(A_MODE + 16'(4 * index), STAGED_RESET[index]);
    end

    // Read-only registers refuse writes
    write_reg(A_ID, 32'h1234_5678, 1'b1);
    write_reg(A_STATUS, '1, 1'b1);
    for (int index = 0; index < 8; index++) write_reg(MONITOR_ADDR[index], '1, 1'b1);
    for (int index = 0; index < 13; index++) write_reg(COUNTER_ADDR[index], '1, 1'b1);
    write_reg(A_CAPTURE + 16'h0100, '1, 1'b1);
    expect_reg(A_ID, 32'h4B44_0001);

    // Write-only command reads zero
    expect_reg(A_CMD, '0);

    // Interrupt mask and write-one-to-clear
    write_reg(A_IRQ_MASK, 32'hFFFF_FF5A);
    expect_reg(A_IRQ_MASK, 32'h0000_005A);
    @(posedge clk);
    #1;
    frame_ctrl_lock_lost   = 1'b1;
    lock_ctrl_gained       = 1'b1;
    cpr_ctrl_slips         = 8'd3;
    @(posedge clk);
    #1;
    frame_ctrl_lock_lost   = 1'b0;
    lock_ctrl_gained       = 1'b0;
    cpr_ctrl_slips         = 8'd0;
    expect_reg(A_IRQ_STATUS, 32'h0000_0026);
    if (irq !== 1'b1) fail("irq low with LOCK_LOST unmasked");
    write_reg(A_IRQ_STATUS, 32'h0000_0004);
    expect_reg(A_IRQ_STATUS, 32'h0000_0022);
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(A_IRQ_STATUS, '0);
    if (irq !== 1'b0) fail("irq high with an empty status");

    // Hardware set in the clearing cycle wins
    fork
      write_reg(A_IRQ_STATUS, 32'h0000_0004);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        lock_ctrl_gained = 1'b1;
        @(posedge clk);
        #1;
        lock_ctrl_gained = 1'b0;
      end
    join
    expect_reg(A_IRQ_STATUS, 32'h0000_0004);
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    write_reg(A_IRQ_MASK, '0);
  endtask

  task automatic test_errors();
    $display("test: error responses");
    read_access(16'h0018, 1'b1);
    read_access(16'h0130, 1'b1);
    read_access(16'h0220, 1'b1);
    read_access(16'h0314, 1'b1);
    read_access(16'h0340, 1'b1);
    read_access(16'h10F0, 1'b1);
    read_access(16'h2000, 1'b1);
    write_reg(16'h0018, '1, 1'b1);
    write_reg(16'h10FC, '1, 1'b1);
    write_reg(16'h4000, '1, 1'b1);
    write_reg(A_ACQ_TOTAL, '1, 1'b1);
    write_reg(A_ACQ_CD_SCAN, '1, 1'b1);
    read_access(16'h025C, 1'b1);

    // Partial writes have no effect
    for (int strobe = 0; strobe < 15; strobe++) begin
      apb_access(1'b1, A_CD, 32'h0000_5A5A, 4'(strobe));
      if (apb_error !== 1'b1) fail("partial write accepted");
      apb_access(1'b1, A_IRQ_MASK, 32'h0000_00FF, 4'(strobe));
      apb_access(1'b1, A_CMD, 32'h0000_0008, 4'(strobe));
    end
    expect_reg(A_CD, '0);
    expect_reg(A_IRQ_MASK, '0);
  endtask

  task automatic test_counters();
    logic [31:0] data;
    $display("test: counters");

    // Random events
    for (int step = 0; step < 400; step++) begin
      @(posedge clk);
      #1;
      cpr_ctrl_slips       = ($urandom % 4 == 0) ? 8'($urandom) : 8'd0;
      adapt_ctrl_reinit    = 1'($urandom);
      ingest_ctrl_clips    = ($urandom % 2 == 0) ? 16'($urandom) : 16'd0;
      frame_ctrl_lock_lost = ($urandom % 8 == 0);
      ingest_ctrl_sat      = 1'($urandom);
      cdcomp_ctrl_sat      = 1'($urandom);
      timing_ctrl_sat      = 1'($urandom);
      mimo_ctrl_sat        = 1'($urandom);
      adapt_ctrl_sat       = 1'($urandom);
      foe_ctrl_sat         = 1'($urandom);
      cpr_ctrl_sat         = 1'($urandom);
    end
    for (int index = 0; index < 13; index++) read_reg(COUNTER_ADDR[index], data);

    // Clear while every event fires, then read while they keep firing
    write_reg(A_CMD, 32'h0000_0008);
    for (int index = 0; index < 13; index++) read_reg(COUNTER_ADDR[index], data);

    // REACQUIRE pulses count
    write_reg(A_CMD, 32'h0000_0002);
    write_reg(A_CMD, 32'h0000_0002);

    @(posedge clk);
    #1;
    {cpr_ctrl_slips, adapt_ctrl_reinit, frame_ctrl_lock_lost} = '0;
    {ingest_ctrl_sat, cdcomp_ctrl_sat, timing_ctrl_sat, mimo_ctrl_sat} = '0;
    {adapt_ctrl_sat, foe_ctrl_sat, cpr_ctrl_sat} = '0;
    ingest_ctrl_clips = '0;
    write_reg(A_CMD, 32'h0000_0008);
    expect_reg(A_SLIPS, '0);
    write_reg(A_CMD, 32'h0000_0002);
    expect_reg(A_REACQS, 32'd1);

    // Saturation through the widest increment
    @(posedge clk);
    #1;
    ingest_ctrl_clips = 16'hFFFF;
    repeat (65540) @(posedge clk);
    #1;
    expect_reg(A_CLIPS, 32'hFFFF_FFFF);
    idle(20);
    expect_reg(A_CLIPS, 32'hFFFF_FFFF);
    write_reg(A_CMD, 32'h0000_0008);
    read_reg(A_CLIPS, data);
    if (data == 32'hFFFF_FFFF || data == 0) fail("CLIPS did not restart after the clear");
    ingest_ctrl_clips = 16'h0000;
    write_reg(A_CMD, 32'h0000_0008);
    expect_reg(A_CLIPS, '0);
  endtask

  task automatic write_config(input logic [31:0] regs[NUM_STAGED]);
    for (int index = 0; index < NUM_STAGED; index++) begin
      write_reg(A_MODE + 16'(4 * index), regs[index]);
    end
  endtask

  function automatic void random_config(output logic [31:0] regs[NUM_STAGED]);
    for (int index = 0; index < NUM_STAGED; index++) begin
      regs[index] = $urandom & STAGED_MASK[index];
    end
    regs[0][1] = 1'b0;  // manual sequencing
    regs[0][4] = 1'b0;  // keep taps writable
  endfunction

  task automatic test_commit_locked();
    logic [31:0] config_a[NUM_STAGED];
    logic [31:0] config_b[NUM_STAGED];
    logic [31:0] stray;
    longint first_marker;
    kd_cfg_t seen;
    $display("test: commit with the frame position");
    pos_valid_drive = 1'b1;
    random_config(config_a);
    random_config(config_b);

    // A: staging locked from the command to the launch
    write_config(config_a);
    write_reg(A_CMD, 32'h0000_0001);
    expect_reg(A_STATUS, 32'h0000_0003, 32'h0000_0003);
    write_reg(A_CD, 32'h0000_7777, 1'b1);
    write_reg(A_LLR, 32'h0000_7777, 1'b1);
    if (ctrl_all_cfg !== cfg_from_regs(STAGED_RESET)) fail("pending set changed before launch");
    wait (ctrl_ingest_commit === 1'b1);
    @(negedge clk);
    first_marker = cycle;
    if (ctrl_all_cfg !== cfg_from_regs(config_a)) fail("pending set is not A at launch");

    // B: written while A is in flight, then held behind A
    expect_reg(A_STATUS, 32'h0000_0001, 32'h0000_0003);
    write_config(config_b);
    write_reg(A_CMD, 32'h0000_0001);
    expect_reg(A_STATUS, 32'h0000_0003, 32'h0000_0003);
    stray = ~config_b[1] & STAGED_MASK[1];
    write_reg(A_CD, stray, 1'b1);
    write_reg(A_MODE, ~config_b[0] & STAGED_MASK[0], 1'b1);
    if (ctrl_all_cfg !== cfg_from_regs(config_a)) fail("pending set changed in flight");

    // The held commit launches at the next boundary, exactly one superframe later
    seen = ctrl_all_cfg;
    while (!(ctrl_ingest_commit === 1'b1 && cycle > first_marker)) begin
      @(negedge clk);
      if (ctrl_ingest_commit !== 1'b1 && ctrl_all_cfg !== seen) begin
        fail("pending set moved without a marker");
      end
    end
    if (cycle - first_marker != SF_WORDS) begin
      fail($sformatf("held commit launched %0d clocks after the first", cycle - first_marker));
    end
    if (ctrl_all_cfg !== cfg_from_regs(config_b)) fail("pending set is not B at launch");
    wait_commit_idle();
    expect_reg(A_IRQ_STATUS, 32'h0000_0080, 32'h0000_0080);
    write_reg(A_IRQ_STATUS, 32'h0000_0080);
    if (ctrl_all_cfg !== cfg_from_regs(config_b)) fail("pending set is not B after the commit");
  endtask

  task automatic test_commit_offsets();
    logic [31:0] config_c[NUM_STAGED];
    $display("test: commit at several frame offsets");
    pos_valid_drive = 1'b1;
    for (int round = 0; round < 6; round++) begin
      sf_offset = $urandom % SF_LEN;
      random_config(config_c);
      write_config(config_c);
      idle($urandom % 300);
      write_reg(A_CMD, 32'h0000_0001);
      wait_commit_idle();
      if (ctrl_all_cfg !== cfg_from_regs(config_c)) fail("commit did not apply");
    end
  endtask

  task automatic test_commit_unlocked();
    logic [31:0] config_d[NUM_STAGED];
    longint launch_cycle;
    $display("test: commit on the free-running timer");
    pos_valid_drive = 1'b0;
    random_config(config_d);
    write_config(config_d);
    write_reg(A_CMD, 32'h0000_0001);
    wait (ctrl_ingest_commit === 1'b1);
    launch_cycle = cycle;
    wait_commit_idle();
    if (ctrl_all_cfg !== cfg_from_regs(config_d)) fail("commit did not apply before lock");

    // A COMMIT in the clock the marker leaves is held for the next boundary
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    write_reg(A_CMD, 32'h0000_0001);
    wait (ctrl_ingest_commit === 1'b1);
    @(negedge clk);
    launch_cycle   = cycle;
    commit_at_done = 1'b0;
    while (cycle < launch_cycle + TO_DONE - 2) @(negedge clk);
    write_reg(A_CMD, 32'h0000_0001);
    if (!commit_at_done) fail("COMMIT did not meet the marker leaving");
    expect_reg(A_STATUS, 32'h0000_0003, 32'h0000_0003);
    expect_reg(A_IRQ_STATUS, 32'h0000_0000, 32'h0000_0080);
    while (cycle < launch_cycle + SF_WORDS) @(negedge clk);
    if (ctrl_ingest_commit !== 1'b1) fail("held COMMIT missed the next boundary");
    wait_commit_idle();
    expect_reg(A_IRQ_STATUS, 32'h0000_0080, 32'h0000_0080);
  endtask

  task automatic test_taps();
    logic [31:0] value;
    logic [31:0] adapt_on[NUM_STAGED];
    $display("test: tap window");
    for (int index = 0; index < NUM_TAPS; index++) begin
      value = $urandom & 32'h0FFF_0FFF;
      write_reg(A_TAP + 16'(4 * index), value);
    end
    for (int index = NUM_TAPS - 1; index >= 0; index--) begin
      apb_access(1'b0, A_TAP + 16'(4 * index), '0, 4'h0);
      if (apb_waits != 0) fail("tap read took a wait state");
    end
    write_reg(A_CMD, 32'h0000_0020);

    // ADAPT_ENABLE blocks tap writes from the launch until it is committed off again
    pos_valid_drive = 1'b1;
    for (int index = 0; index < NUM_STAGED; index++) adapt_on[index] = STAGED_RESET[index];
    adapt_on[0][4] = 1'b1;
    write_config(adapt_on);
    write_reg(A_CMD, 32'h0000_0001);
    wait_commit_idle();
    write_reg(A_TAP, 32'h0123_0456, 1'b1);
    read_access(A_TAP);
    adapt_on[0][4] = 1'b0;
    write_config(adapt_on);
    write_reg(A_CMD, 32'h0000_0001);
    wait (ctrl_ingest_commit === 1'b1);
    idle(2);
    write_reg(A_TAP, 32'h0123_0456, 1'b1);
    wait_commit_idle();
    write_reg(A_TAP, 32'h0123_0456);
    expect_reg(A_TAP, 32'h0123_0456);
  endtask

  task automatic read_capture_all();
    for (int index = 0; index < 2 * 4096; index++) begin
      read_access(A_CAPTURE + 16'(4 * index));
    end
  endtask

  task automatic test_capture();
    logic [31:0] regs[NUM_STAGED];
    longint finished;
    $display("test: capture buffer");

    // Command start at the MIMO output, read refused while running
    wait_capture_idle();
    write_reg(A_CMD, 32'h0000_0010);
    expect_reg(A_STATUS, 32'h0000_00C0, 32'h0000_00E0);
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
    write_reg(A_CMD, 32'h0000_0004);
    expect_reg(A_STATUS, 32'h0000_00A0, 32'h0000_00E0);
    read_access(A_CAPTURE, 1'b1);
    read_access(A_CAPTURE + 16'h1234, 1'b1);
    wait_capture_idle();
    expect_reg(A_STATUS, 32'h0000_0040, 32'h0000_00E0);
    expect_reg(A_IRQ_STATUS, 32'h0000_0010, 32'h0000_0010);
    read_capture_all();

    // Rearm, then loss of lock fires once
    write_reg(A_CMD, 32'h0000_0010);
    expect_reg(A_STATUS, 32'h0000_00C0, 32'h0000_00E0);
    finished = m_cap_finish_count;
    @(posedge clk);
    #1;
    frame_ctrl_lock_lost = 1'b1;
    @(posedge clk);
    #1;
    frame_ctrl_lock_lost = 1'b0;
    expect_reg(A_STATUS, 32'h0000_0020, 32'h0000_00E0);
    wait_capture_idle();
    if (m_cap_finish_count != finished + 1) fail("loss of lock did not capture");
    read_capture_all();
    @(posedge clk);
    #1;
    frame_ctrl_lock_lost = 1'b1;
    @(posedge clk);
    #1;
    frame_ctrl_lock_lost = 1'b0;
    expect_reg(A_STATUS, 32'h0000_0040, 32'h0000_00E0);

    // CPR tap point, selected by a commit
    pos_valid_drive = 1'b1;
    for (int index = 0; index < NUM_STAGED; index++) regs[index] = STAGED_RESET[index];
    regs[0][8] = 1'b1;
    write_config(regs);
    write_reg(A_CMD, 32'h0000_0001);
    wait_commit_idle();
    write_reg(A_CMD, 32'h0000_0014);
    wait_capture_idle();
    read_capture_all();

    // A command capture also disarms, and a restart while running begins again
    expect_reg(A_STATUS, 32'h0000_0040, 32'h0000_00E0);
    write_reg(A_CMD, 32'h0000_0004);
    idle(CAP_WORDS / 2);
    write_reg(A_CMD, 32'h0000_0004);

    // A read whose setup meets the last capture write waits one clock
    @(negedge clk);
    while (!(m_cap_busy && m_cap_index == CAP_WORDS - 2)) @(negedge clk);
    apb_access(1'b0, A_CAPTURE + 16'h0044, '0, 4'h0);
    if (apb_waits != 1 || apb_error) fail("capture read at the end of a capture");
    read_capture_all();
    regs[0][8] = 1'b0;
    write_config(regs);
    write_reg(A_CMD, 32'h0000_0011);
    wait_commit_idle();
  endtask

  task automatic test_reset_cases();
    $display("test: reset in a transfer and first access after reset");

    // Reset arrives in the access phase of a staging write
    @(posedge clk);
    #1;
    drive_setup(1'b1, A_CD, 32'h0000_1234, 4'hF);
    @(posedge clk);
    #1;
    penable = 1'b1;
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    if (pready !== 1'b0) fail("PREADY high after reset asserted");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (3) @(posedge clk);

    // Setup in the last reset clock, access from the first clock after it
    access_as_reset_ends(1'b0, A_CD);
    if (apb_waits != 1 || apb_error !== 1'b0 || apb_rdata !== 32'h0) begin
      fail($sformatf("first register read after reset: %0d waits, 0x%08h", apb_waits, apb_rdata));
    end

    // A staging write held in its access phase across a reset completes after the release,
    // once, with its effect
    @(posedge clk);
    #1;
    drive_setup(1'b1, A_CD, 32'h0000_0456, 4'hF);
    @(posedge clk);
    #1;
    penable = 1'b1;
    #2;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    access_as_reset_ends(1'b1, A_CD, 32'h0000_0456);
    if (apb_waits != 1 || apb_error !== 1'b0) fail("write held across reset");
    expect_reg(A_CD, 32'h0000_0456);

    // A command whose setup phase falls in reset acts once, in its completing clock
    enter_reset();
    access_as_reset_ends(1'b1, A_CMD, 32'h0000_0002);
    if (apb_waits != 1 || apb_error !== 1'b0) fail("command after reset");
    idle(2);
    expect_reg(A_REACQS, 32'h1);

    // A setup phase in reset that the master abandons leaves nothing behind
    enter_reset();
    #1;
    drive_setup(1'b1, A_IRQ_MASK, 32'h0000_00FF, 4'hF);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    psel  = 1'b0;
    repeat (2) @(posedge clk);
    expect_reg(A_IRQ_MASK, '0);

    // Tap read with its setup in reset takes one wait state
    enter_reset();
    access_as_reset_ends(1'b0, A_TAP + 16'd8);
    if (apb_waits != 1) fail($sformatf("tap read after reset took %0d wait states", apb_waits));

    // The same for the capture window, whose contents survive the reset
    enter_reset();
    access_as_reset_ends(1'b0, A_CAPTURE + 16'h0F0C);
    if (apb_waits != 1) fail($sformatf("capture read after reset took %0d wait states", apb_waits));

    // Writes in the first clock after reset
    apply_reset();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_IRQ_MASK;
    pwdata = 32'h0000_0003;
    pstrb = 4'hF;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0) fail("write after reset");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    expect_reg(A_IRQ_MASK, 32'h0000_0003);
    write_reg(A_IRQ_MASK, '0);
    expect_reg(A_CD, '0);
  endtask

  task automatic test_monitors();
    $display("test: monitors and status inputs");
    @(posedge clk);
    #1;
    cdcomp_ctrl_cd_in_use   = -16'sd1234;
    cdcomp_ctrl_scan_result = 16'sd777;
    foe_ctrl_inc            = -24'sd99999;
    frame_ctrl_snr          = {16'h2345, 16'h1234};
    timing_ctrl_clkctl      = -16'sd5;
    timing_ctrl_locked      = 1'b1;
    frame_ctrl_locked       = 1'b1;
    lock_ctrl_locked        = 1'b1;
    cdcomp_ctrl_scan_busy   = 1'b1;
    ingest_ctrl_los         = 1'b1;
    pos_valid_drive         = 1'b1;
    for (int index = 0; index < 8; index++) begin
      read_access(MONITOR_ADDR[index]);
    end
    expect_reg(A_STATUS, 32'h0000_011C, 32'h0000_011C);
    expect_reg(A_IRQ_STATUS, 32'h0000_0001, 32'h0000_0001);
    if (ctrl_all_seq.freeze !== 1'b1) fail("freeze does not follow LOS");
    @(posedge clk);
    #1;
    ingest_ctrl_los       = 1'b0;
    timing_ctrl_locked    = 1'b0;
    frame_ctrl_locked     = 1'b0;
    lock_ctrl_locked      = 1'b0;
    cdcomp_ctrl_scan_busy = 1'b0;
    write_reg(A_IRQ_STATUS, 32'h0000_00FF);
  endtask

  // SEQUENCER TESTS
  // The model checks every output and read; the tests also check the key results directly.
  localparam logic [31:0] MODE_MANUAL = 32'h0000_0E48;
  localparam logic [31:0] MODE_SEQ = MODE_MANUAL | 32'h2;
  localparam logic [31:0] MODE_SCAN = 32'h4;
  localparam logic [31:0] MODE_16QAM = 32'h1;

  longint scan_starts = 0;
  longint reacquire_pulses = 0;

  always @(negedge clk) begin
    if (rst_n && ctrl_all_seq.scan_start) scan_starts++;
    if (rst_n && ctrl_all_seq.reacquire) reacquire_pulses++;
  end

  task automatic set_reports(input bit timing, input bit detected, input bit frame);
    @(posedge clk);
    #1;
    timing_ctrl_locked  = timing;
    frame_ctrl_detected = detected;
    frame_ctrl_locked   = frame;
  endtask

  task automatic pulse_scan_done();
    @(posedge clk);
    #1;
    cdcomp_ctrl_scan_done = 1'b1;
    @(posedge clk);
    #1;
    cdcomp_ctrl_scan_done = 1'b0;
  endtask

  task automatic pulse_coarse();
    @(posedge clk);
    #1;
    frame_foe_coarse_valid = 1'b1;
    @(posedge clk);
    #1;
    frame_foe_coarse_valid = 1'b0;
  endtask

  task automatic set_los(input bit value);
    @(posedge clk);
    #1;
    ingest_ctrl_los = value;
  endtask

  task automatic wait_state(input kd_seq_state_e state, input int limit = 4000);
    int clocks = 0;
    @(negedge clk);
    while (ctrl_all_seq.state != state) begin
      @(negedge clk);
      clocks++;
      if (clocks > limit) begin
        fail($sformatf("state %s not reached within %0d clocks, in %s", state.name(), limit,
                       ctrl_all_seq.state.name()));
        return;
      end
    end
  endtask

  task automatic expect_state(input kd_seq_state_e state);
    @(negedge clk);
    if (ctrl_all_seq.state != state) begin
      fail($sformatf("state %s, expected %s", ctrl_all_seq.state.name(), state.name()));
    end
  endtask

  task automatic commit_mode(input logic [31:0] mode);
    write_reg(A_MODE, mode);
    write_reg(A_CMD, 32'h1);
    wait_commit_idle();
  endtask

  // Reads every acquisition time and checks that the total is their sum.
  task automatic check_acq_sum(input bit expect_complete, input bit exact_total = 1'b1);
    logic [31:0] data;
    logic [31:0] total;
    longint sum = 0;
    for (int index = 0; index < 6; index++) begin
      read_reg(A_ACQ_CD_SCAN + 16'(4 * index), data);
      sum += data;
    end
    read_reg(A_ACQ_TOTAL, total);
    read_reg(A_ACQ_DD, data);
    if (expect_complete && data != 256) fail($sformatf("ACQ_DD reads %0d after completion", data));
    if (expect_complete && (exact_total ? total != sum : total <= sum)) begin
      fail($sformatf("ACQ_TOTAL %0d is not the sum of the state times %0d", total, sum));
    end
    read_reg(A_STATUS, data);
    if (data[10] !== expect_complete) fail("STATUS.ACQUIRED");
  endtask

  // Takes every exit from the state shown until the acquisition completes.
  task automatic acquire_from_here(input int scan_clocks);
    kd_seq_state_e state;
    int steps = 0;
    while (ctrl_all_seq.state != SEQ_DD && steps < 8) begin
      state = ctrl_all_seq.state;
      case (state)
        SEQ_CD_SCAN: begin
          idle(scan_clocks);
          pulse_scan_done();
        end
        SEQ_TIMING: begin
          idle(30);
          set_reports(1'b1, frame_ctrl_detected, frame_ctrl_locked);
        end
        SEQ_CMA: begin
          idle(200);
          set_reports(1'b1, 1'b1, frame_ctrl_locked);
        end
        SEQ_FOE: begin
          idle(40);
          pulse_coarse();
        end
        SEQ_FRAME: begin
          idle(15);
          set_reports(1'b1, 1'b1, 1'b1);
        end
        default: fail($sformatf("acquisition from %s", state.name()));
      endcase
      while (ctrl_all_seq.state == state) @(negedge clk);
      steps++;
    end
    idle(SEQ_BOUND[SEQ_DD] + 4);
  endtask

  task automatic test_seq_exits();
    longint completions;
    longint pulses;
    logic [31:0] reacqs_before;
    logic [31:0] reacqs_after;
    $display("test: sequencer exits, 16QAM, scan enabled");
    set_reports(1'b0, 1'b0, 1'b0);
    completions = m_completions;
    pulses = reacquire_pulses;
    read_reg(A_REACQS, reacqs_before);
    commit_mode(MODE_SEQ | MODE_SCAN | MODE_16QAM);
    if (ctrl_all_seq.state != SEQ_CD_SCAN) fail("acquisition did not start at CD_SCAN");
    if (reacquire_pulses != pulses + 1) fail("launch without one reacquire pulse");
    read_reg(A_REACQS, reacqs_after);
    if (reacqs_after != reacqs_before) fail("launch counted in REACQS");
    acquire_from_here(150);
    expect_state(SEQ_DD);
    if (m_completions != completions + 1) fail("no completion");
    check_acq_sum(1'b1);
  endtask

  task automatic test_seq_losses();
    logic [31:0] reacqs_before;
    logic [31:0] reacqs_after;
    logic [31:0] irq_status;
    $display("test: sequencer losses of lock");

    // Timing lock lost in DD restarts at TIMING and starts a new acquisition
    read_reg(A_REACQS, reacqs_before);
    set_reports(1'b0, 1'b1, 1'b1);
    wait_state(SEQ_TIMING, 4);
    read_reg(A_REACQS, reacqs_after);
    if (reacqs_after != reacqs_before + 1) fail("timing loss not counted once");
    read_reg(A_IRQ_STATUS, irq_status);
    if (!irq_status[3]) fail("REACQ irq not set");
    write_reg(A_IRQ_STATUS, 32'hFF);
    acquire_from_here(0);
    check_acq_sum(1'b1);

    // Frame lock lost in DD restarts at TIMING
    set_reports(1'b1, 1'b1, 1'b0);
    wait_state(SEQ_TIMING, 4);
    acquire_from_here(0);
    check_acq_sum(1'b1);

    // REACQUIRE after lock
    set_reports(1'b1, 1'b0, 1'b0);
    write_reg(A_CMD, 32'h2);
    acquire_from_here(0);
  endtask

  task automatic test_seq_timeouts();
    logic [31:0] reacqs;
    logic [31:0] data;
    $display("test: sequencer timeouts");
    set_reports(1'b0, 1'b0, 1'b0);
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_CD_SCAN, 4);
    read_reg(A_REACQS, reacqs);

    // CD_SCAN and TIMING time out
    idle(SEQ_BOUND[SEQ_CD_SCAN] + 8);
    expect_state(SEQ_CD_SCAN);
    pulse_scan_done();
    wait_state(SEQ_TIMING, 4);
    wait_state(SEQ_CD_SCAN, SEQ_BOUND[SEQ_TIMING] + 4);

    // CMA times out with timing locked
    set_reports(1'b1, 1'b0, 1'b0);
    pulse_scan_done();
    wait_state(SEQ_CMA, 8);
    wait_state(SEQ_CD_SCAN, SEQ_BOUND[SEQ_CMA] + 4);

    // FOE times out
    pulse_scan_done();
    set_reports(1'b1, 1'b1, 1'b0);
    wait_state(SEQ_FOE, SEQ_BOUND[SEQ_CMA]);
    wait_state(SEQ_CD_SCAN, SEQ_BOUND[SEQ_FOE] + 4);

    // FOE retries on its first missed confirmation only
    pulse_scan_done();
    wait_state(SEQ_FOE, SEQ_BOUND[SEQ_CMA]);
    idle(20);
    set_reports(1'b1, 1'b0, 1'b0);
    idle(4);
    set_reports(1'b1, 1'b1, 1'b0);
    idle(SEQ_BOUND[SEQ_FOE]);
    expect_state(SEQ_FOE);
    set_reports(1'b1, 1'b0, 1'b0);
    idle(4);
    set_reports(1'b1, 1'b1, 1'b0);
    wait_state(SEQ_CD_SCAN, SEQ_FOE_RETRY);

    // FRAME times out
    pulse_scan_done();
    wait_state(SEQ_FOE, SEQ_BOUND[SEQ_CMA]);
    pulse_coarse();
    wait_state(SEQ_FRAME, 4);
    wait_state(SEQ_CD_SCAN, SEQ_BOUND[SEQ_FRAME] + 4);
    read_reg(A_REACQS, data);
    if (data != reacqs + 6) fail($sformatf("%0d timeouts counted, expected 6", data - reacqs));
    if (ctrl_all_seq.scan_forced) fail("scan forced although the scan is enabled");
  endtask

  task automatic test_seq_los();
    $display("test: LOS wait and return");
    set_reports(1'b1, 1'b0, 1'b0);
    pulse_scan_done();
    wait_state(SEQ_CMA, 8);
    idle(20);
    set_los(1'b1);
    wait_state(SEQ_LOS_WAIT, 3);
    if (!ctrl_all_seq.freeze) fail("freeze low in LOS_WAIT");
    idle(60);
    read_access(A_STATUS);
    expect_state(SEQ_LOS_WAIT);
    set_los(1'b0);
    wait_state(SEQ_CD_SCAN, 3);
    if (!ctrl_all_seq.reacquire || ctrl_all_seq.freeze) fail("LOS return without its pulse");
    acquire_from_here(50);
    check_acq_sum(1'b1, 1'b0);

    // LOS in DD after completion, and a one-clock LOS
    set_los(1'b1);
    set_los(1'b0);
    wait_state(SEQ_CD_SCAN, 4);
    acquire_from_here(10);
  endtask

  task automatic test_seq_forced_scan();
    logic [31:0] data;
    longint start_count;
    $display("test: forced scan after a timeout with the scan disabled");
    set_reports(1'b0, 1'b0, 1'b0);
    commit_mode(MODE_SEQ);
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_TIMING, 4);
    start_count = scan_starts;
    wait_state(SEQ_CD_SCAN, SEQ_BOUND[SEQ_TIMING] + 4);
    #1;
    if (!ctrl_all_seq.scan_forced || scan_starts != start_count + 1) begin
      fail($sformatf("timeout did not force the scan (scan_forced %b, %0d scan starts)",
                     ctrl_all_seq.scan_forced, scan_starts - start_count));
    end
    read_reg(A_STATUS, data);
    if (!data[9]) fail("STATUS.SCAN_FORCED low");
    acquire_from_here(100);
    if (!ctrl_all_seq.scan_forced) fail("scan_forced dropped at lock");

    // A later loss keeps the scan forced, and the command clears it
    set_reports(1'b0, 1'b1, 1'b1);
    wait_state(SEQ_TIMING, 4);
    if (!ctrl_all_seq.scan_forced) fail("scan_forced dropped at a loss");
    write_reg(A_CMD, 32'h2);
    expect_state(SEQ_TIMING);
    if (ctrl_all_seq.scan_forced) fail("CMD.REACQUIRE left scan_forced set");
  endtask

  task automatic test_seq_collisions();
    logic [31:0] reacqs;
    $display("test: sequencer collisions");

    // REACQUIRE in the clock TIMING times out with the scan disabled: the command wins
    set_reports(1'b0, 1'b0, 1'b0);
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_TIMING, 4);
    reacqs = m_counter[2];
    while (m_seq_time != SEQ_BOUND[SEQ_TIMING] - 3) @(negedge clk);
    write_reg(A_CMD, 32'h2);
    if (m_counter[2] != reacqs + 1) fail("command and timeout counted twice");
    if (ctrl_all_seq.scan_forced || ctrl_all_seq.state != SEQ_TIMING) begin
      fail("command did not win over the timeout");
    end

    // REACQUIRE in the first clock of a loss reacquisition joins it
    acquire_from_here(0);
    reacqs = m_counter[2];
    @(negedge clk);
    fork
      write_reg(A_CMD, 32'h2);
      begin
        @(posedge clk);
        #1;
        timing_ctrl_locked = 1'b0;
      end
    join
    idle(2);
    if (m_counter[2] != reacqs + 1) fail("joined command counted again");

    // COMMIT during CD_SCAN leaves the scan running
    commit_mode(MODE_SEQ | MODE_SCAN);
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_CD_SCAN, 4);
    write_reg(A_CD, 32'h0000_0123);
    write_reg(A_CMD, 32'h1);
    wait_commit_idle();
    expect_state(SEQ_CD_SCAN);
  endtask

  task automatic test_seq_manual_scan();
    longint start_count;
    longint pulse_count;
    $display("test: manual-mode scan start and sequencer stop");

    // SEQ_ENABLE off in the middle of an acquisition
    commit_mode(MODE_MANUAL);
    expect_state(SEQ_IDLE);
    start_count = scan_starts;
    commit_mode(MODE_MANUAL | MODE_SCAN);
    if (scan_starts != start_count + 1) fail("commit turning the scan on gave no scan_start");
    commit_mode(MODE_MANUAL | MODE_SCAN);
    if (scan_starts != start_count + 1) fail("scan_start without a change");
    pulse_count = reacquire_pulses;
    write_reg(A_CMD, 32'h2);
    idle(2);
    if (scan_starts != start_count + 2 || reacquire_pulses != pulse_count + 1) begin
      fail("REACQUIRE with the scan enabled");
    end
    commit_mode(MODE_MANUAL);
    write_reg(A_CMD, 32'h2);
    idle(2);
    if (scan_starts != start_count + 2) fail("scan_start with the scan disabled");
    expect_state(SEQ_IDLE);
  endtask

  task automatic test_seq_reset();
    $display("test: reset in mid-acquisition");
    set_reports(1'b1, 1'b0, 1'b0);
    commit_mode(MODE_SEQ);
    wait_state(SEQ_CMA, 8);
    idle(100);

    // Setup in the last reset clock, STATUS read from the first clock after it
    enter_reset();
    access_as_reset_ends(1'b0, A_STATUS);
    if (apb_waits != 1 || apb_rdata[14:9] !== '0) fail("first STATUS read after reset");
    expect_reg(A_ACQ_TOTAL, '0);
    expect_reg(A_ACQ_CD_SCAN + 16'h8, '0);
    expect_state(SEQ_IDLE);
    set_reports(1'b0, 1'b0, 1'b0);
  endtask

  // Counts the clocks of the CMA visit shown now, up to the first clock of the next state, and
  // notes whether detection was open in any of them.
  task automatic count_cma(input int bound, output int clocks, output bit opened);
    clocks = 0;
    opened = 1'b0;
    while (ctrl_all_seq.state == SEQ_CMA && clocks <= bound) begin
      opened |= ctrl_all_seq.frame_search;
      @(negedge clk);
      clocks++;
    end
  endtask

  // A visit that the test passes ends in FOE once detection is reported, in earliest to latest
  // clocks. Any other visit must keep detection closed and end on its bound with a reacquisition.
  task automatic judge_cma(input string name, input int bound, input int clocks, input bit opened,
                           input bit passes, input int earliest, input int latest);
    if (passes) begin
      if (ctrl_all_seq.state != SEQ_FOE || clocks < earliest || clocks > latest)
        fail($sformatf("%s: CMA left for %s after %0d clocks", name, ctrl_all_seq.state.name(),
                       clocks));
    end else begin
      if (opened) fail($sformatf("%s: detection opened without a pass of the test", name));
      if (clocks != bound || !ctrl_all_seq.reacquire)
        fail($sformatf("%s: CMA left for %s after %0d clocks without a timeout", name,
                       ctrl_all_seq.state.name(), clocks));
    end
  endtask

  task automatic cma_case(input string name, input int shape, input bit passes,
                          input int latest = 2 * CONVERGE_WINDOW + 16);
    int clocks;
    bit opened;
    mimo_shape = shape;
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_TIMING, 4);
    wait_state(SEQ_CMA, SEQ_BOUND[SEQ_TIMING]);
    count_cma(SEQ_BOUND[SEQ_CMA], clocks, opened);
    $display("  %s: %0d clocks in CMA, left for %s", name, clocks, ctrl_all_seq.state.name());
    judge_cma(name, SEQ_BOUND[SEQ_CMA], clocks, opened, passes, 2 * CONVERGE_WINDOW, latest);
  endtask

  // The spread test must open the search after two windows on clean symbols of the mode and
  // within six on 16QAM at the accuracy Es/N0. Mixed symbols or symbols of the other mode never
  // open it, and CMA then times out.
  task automatic test_seq_converge();
    $display("test: CMA convergence test");
    set_reports(1'b1, 1'b1, 1'b0);
    commit_mode(MODE_SEQ | MODE_16QAM);
    cma_case("16QAM, clean 16QAM", 1, 1'b1);
    cma_case("16QAM, 16QAM at 14.4 dB", 4, 1'b1, 6 * CONVERGE_WINDOW + 16);
    cma_case("16QAM, 16QAM with a quarter from the other polarization", 5, 1'b0);
    cma_case("16QAM, mixed 16QAM", 2, 1'b0);
    random_data = 1'b0;
    cma_case("16QAM, zeros", 0, 1'b0);
    random_data = 1'b1;
    commit_mode(MODE_SEQ);
    cma_case("QPSK, clean QPSK", 3, 1'b1);
    cma_case("QPSK, QPSK at 7.33 dB", 7, 1'b1, 6 * CONVERGE_WINDOW + 16);
    cma_case("QPSK, mixed QPSK", 8, 1'b0);
    cma_case("QPSK, mixed 16QAM", 2, 1'b0);
    mimo_shape = 6;
    set_reports(1'b0, 1'b0, 1'b0);
    commit_mode(MODE_MANUAL);
  endtask

  task automatic pulse_reinit();
    @(posedge clk);
    #1;
    adapt_ctrl_reinit = 1'b1;
    @(posedge clk);
    #1;
    adapt_ctrl_reinit = 1'b0;
  endtask

  // The CMA visit that a reinit starts, up to the first clock of the next state
  task automatic reinit_cma_clocks(output int clocks, output bit opened);
    pulse_reinit();
    expect_state(SEQ_CMA);
    if (ctrl_all_seq.frame_search) fail("detection open in the first clock after a reinit");
    clocks = 0;
    opened = 1'b0;
    while (ctrl_all_seq.state == SEQ_CMA && clocks <= SEQ_REINIT_BOUND) begin
      if (ctrl_all_seq.start_pick || ctrl_all_seq.start_load || !ctrl_all_seq.adapt_run) begin
        fail("start spike chosen again or adaptation held after a reinit");
      end
      opened |= ctrl_all_seq.frame_search;
      @(negedge clk);
      clocks++;
    end
  endtask

  // A reinit from CMA to DD sends the sequencer back to CMA, which only a pass of the convergence
  // test leaves for detection. The first of an attempt restarts the CMA time, a later one restarts
  // the test in CMA and is a loss elsewhere.
  task automatic test_seq_reinit();
    int clocks;
    bit opened;
    logic [31:0] reacqs;
    logic [31:0] data;
    longint completions;
    $display("test: sequencer after a reinit");
    mimo_shape = 1;
    set_reports(1'b1, 1'b1, 1'b0);
    commit_mode(MODE_SEQ | MODE_16QAM);
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_CMA, SEQ_BOUND[SEQ_TIMING] + 4);
    wait_state(SEQ_FOE, SEQ_BOUND[SEQ_CMA]);
    read_reg(A_REACQS, reacqs);

    // Reinit in FOE, then the test passes on clean 16QAM
    idle(10);
    reinit_cma_clocks(clocks, opened);
    $display("  reinit in FOE, clean 16QAM: %0d clocks in CMA", clocks);
    judge_cma("clean 16QAM after a reinit", SEQ_REINIT_BOUND, clocks, opened, 1'b1,
              2 * CONVERGE_WINDOW, 2 * CONVERGE_WINDOW + 16);

    // A second reinit of the attempt in FOE is a loss
    idle(5);
    pulse_reinit();
    expect_state(SEQ_TIMING);
    read_reg(A_REACQS, data);
    if (data != reacqs + 1) fail("second reinit of an attempt not counted as a reacquisition");

    // Reinit in the first CMA restarts its time, and on mixed symbols CMA times out on the
    // shorter bound with detection closed
    mimo_shape = 2;
    wait_state(SEQ_CMA, SEQ_BOUND[SEQ_TIMING] + 4);
    idle(CMA_RUN_FROM + 20);
    reinit_cma_clocks(clocks, opened);
    $display("  reinit in CMA, mixed 16QAM: %0d clocks in CMA, left for %s", clocks,
             ctrl_all_seq.state.name());
    judge_cma("mixed 16QAM after a reinit", SEQ_REINIT_BOUND, clocks, opened, 1'b0, 0, 0);

    // A second reinit in CMA restarts the test but not the time
    mimo_shape = 1;
    set_reports(1'b1, 1'b0, 1'b0);
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_CMA, SEQ_BOUND[SEQ_TIMING] + 4);
    idle(CMA_RUN_FROM + 10);
    pulse_reinit();
    idle(3 * CONVERGE_WINDOW);
    if (!dut_converged()) fail("no convergence verdict on clean 16QAM after a reinit");
    pulse_reinit();
    @(negedge clk);
    if (dut_converged() || ctrl_all_seq.frame_search) fail("reinit kept the verdict");
    if (m_seq_time < 3 * CONVERGE_WINDOW) fail("second reinit in CMA restarted the time");
    idle(3 * CONVERGE_WINDOW);
    if (!dut_converged()) fail("the test did not pass again after the second reinit");
    expect_state(SEQ_CMA);

    // Reinit in FRAME, then the acquisition completes on the next pass
    write_reg(A_CMD, 32'h2);
    wait_state(SEQ_CMA, SEQ_BOUND[SEQ_TIMING] + 4);
    set_reports(1'b1, 1'b1, 1'b0);
    wait_state(SEQ_FOE, SEQ_BOUND[SEQ_CMA]);
    pulse_coarse();
    wait_state(SEQ_FRAME, 4);
    idle(5);
    read_reg(A_REACQS, reacqs);
    reinit_cma_clocks(clocks, opened);
    completions = m_completions;
    acquire_from_here(0);
    if (m_completions != completions + 1) fail("no completion after a reinit in FRAME");
    check_acq_sum(1'b1, 1'b0);

    // Reinit in DD after completion starts an acquisition with no reacquire pulse
    reinit_cma_clocks(clocks, opened);
    acquire_from_here(0);
    if (m_completions != completions + 2) fail("no completion after a reinit in DD");
    check_acq_sum(1'b1);
    read_reg(A_REACQS, data);
    if (data != reacqs) fail("a reinit that restarts CMA was counted as a reacquisition");
    mimo_shape = 6;
    set_reports(1'b0, 1'b0, 1'b0);
    commit_mode(MODE_MANUAL);
  endtask

  // Outside the convergence cases the MIMO stand-in carries clean symbols of the mode, so that
  // CMA can pass its test.
  task automatic test_sequencer();
    mimo_shape = 6;
    test_seq_converge();
    test_seq_reinit();
    test_seq_exits();
    test_seq_losses();
    test_seq_timeouts();
    test_seq_los();
    test_seq_forced_scan();
    test_seq_collisions();
    test_seq_manual_scan();
    test_seq_reset();
    mimo_shape = 0;
  endtask

  // SEQUENCE
  initial begin
    int seed;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "default";
    void'($urandom(seed));
    data_state = 32'(seed) * 32'h9E37_79B9 | 32'h1;
    $display("kd_ctrl unit test, P = %0d, seed %0d, test %s", P, seed, test_name);

    apply_reset();
    test_reset_values();
    test_access_types();
    test_errors();
    test_monitors();
    test_counters();
    test_commit_locked();
    test_commit_offsets();
    test_commit_unlocked();
    test_taps();
    test_capture();
    test_sequencer();
    test_reset_cases();
    test_reset_values();
    idle(10);

    $display("RESULT kd_ctrl checked_transfers=%0d markers=%0d aligned_markers=%0d captures=%0d",
             checks, marker_count, m_launch_checked, m_cap_finish_count);
    if (checks < 30000) fail("too few transfers were checked");
    if (m_launch_checked < 8) fail("too few markers were checked against the frame position");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
