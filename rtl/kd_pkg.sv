// Shared sizes, types and register layout of the receive block.
`ifndef KD_P
`define KD_P 128
`endif

// Shared constants, so a build need not use every one.
/* verilator lint_off UNUSEDPARAM */
package kd_pkg;

  // SIZES
  localparam int P = `KD_P;  // symbols per polarization per clock
  localparam int S = 5 * P / 4;  // samples per lane per clock
  localparam int N = 2 * P;  // overlap-save block
  localparam int OVERLAP = N - S;
  localparam int T2 = 2 * P;  // T/2 samples per polarization per clock
  localparam int NPOL = 2;
  localparam int NLANE = 4;
  localparam int NTAP = 15;
  localparam int BLOCK = 16;  // symbols per phase-search and gradient block
  localparam int NBLOCK = P / BLOCK;
  localparam int CPR_WINDOW = 33;

  // WIDTHS
  localparam int ADC_W = 8;
  localparam int SMP_W = 10;  // ingest, cdcomp and timing samples
  localparam int BIN_W = 12;  // compensated bins handed to the TED
  localparam int TAP_W = 12;
  localparam int SYM_W = 13;  // symbols from the MIMO output on
  // The MIMO passes a symbol inside the square of SYM_CLAMP or inside the octagon of
  // SYM_AXIS_LIMIT and SYM_DIAGONAL_LIMIT, and clamps each component of any other to SYM_CLAMP.
  // The octagon lies inside the circle of SYM_CLAMP * sqrt(2) = 4073, so no symbol's magnitude
  // passes 4073 and the rotations after the MIMO cannot reach the rail of the word. The octagon
  // gives the uncompensated signal of the CD scan 7.3 standard deviations of headroom.
  localparam int SYM_CLAMP = 2 ** (SYM_W - 1) * 45 / 64;
  localparam int SYM_AXIS_LIMIT = SYM_CLAMP * 1306 / 1000;  // 4073 cos(22.5 deg)
  localparam int SYM_DIAGONAL_LIMIT = SYM_CLAMP * 1847 / 1000;  // |re| + |im|
  localparam int MIMO_GAIN_SHIFT = 7;  // MIMO sum to symbol
  localparam int LLR_W = 6;
  localparam int LLR_PER_SYM = 4;
  localparam int CLKCTL_W = 16;
  localparam int NCO_W = 24;
  localparam int PHASE_W = 10;  // block phase, 2*pi = 2**PHASE_W
  localparam int CD_W = 16;  // ps/nm, two's complement
  localparam int METRIC_W = 32;
  localparam int COG_W = 16;
  localparam int SNR_W = 16;
  localparam int SCALE_W = 16;
  localparam int CNT_W = 32;
  localparam int DGD_W = 16;  // DGD monitor, 0.1 ps

  // FRAMING
  localparam int SF_SYMBOLS = 16384;
  localparam int SF_WORDS = SF_SYMBOLS / P;
  localparam int SF_POS_W = 14;
  localparam int TRAIN_LEN = 256;
  localparam int TRAIN_HALF = 128;
  localparam int PILOT_SPACING = 64;
  localparam int NPILOT = (SF_SYMBOLS - TRAIN_LEN) / PILOT_SPACING;

  // CMA START
  // CMA state times of the spike measure, the start load and the first word that adapts. The
  // measure in kd_adapt needs five clocks after its last word, and a word that adapts must have
  // been filtered by the loaded set.
  localparam int START_CLOCKS = 64;
  localparam int START_LOAD = START_CLOCKS + 5;
  localparam int START_RUN = START_LOAD + 12;

  // PIPELINE DEPTHS
  // Each unit pads to its own figure, so the path depth is one constant at every P.
  localparam int INGEST_DEPTH = 12;
  localparam int CDCOMP_DEPTH = 30;
  localparam int TIMING_DEPTH = 16;
  localparam int MIMO_DEPTH = 9;
  localparam int FOE_DEPTH = 6;
  localparam int CPR_DEPTH = 26;
  localparam int DEMAP_DEPTH = 5;
  localparam int OUTPUT_DEPTH = 1;
  localparam int INPUT_TO_MIMO_OUT = INGEST_DEPTH + CDCOMP_DEPTH + TIMING_DEPTH + MIMO_DEPTH;
  localparam int LATENCY = INPUT_TO_MIMO_OUT + FOE_DEPTH + CPR_DEPTH + DEMAP_DEPTH + OUTPUT_DEPTH;

  // COMPLEX TYPES
  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } kd_smp_t;

  typedef struct packed {
    logic signed [BIN_W-1:0] re;
    logic signed [BIN_W-1:0] im;
  } kd_bin_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } kd_tap_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } kd_sym_t;

  typedef logic signed [ADC_W-1:0] kd_adc_t;
  typedef logic signed [LLR_W-1:0] kd_llr_t;
  typedef logic [PHASE_W-1:0] kd_phase_t;

  // SIDEBAND
  // One copy per data register, reset, so nothing unknown reaches a loop or the output.
  typedef struct packed {
    logic valid;  // input word valid
    logic clean;  // every input word this one depends on was valid
    logic tag;  // latency tag
    logic commit;  // configuration marker
    logic pos_valid;  // pos is meaningful (MIMO output on)
    logic [SF_POS_W-1:0] pos;  // superframe position of lane 0
  } kd_sb_t;

  localparam kd_sb_t SB_IDLE = '0;

  // MODES
  typedef enum logic [1:0] {
    ADAPT_CMA = 2'd0,
    ADAPT_RDE = 2'd1,
    ADAPT_PILOT = 2'd2,
    ADAPT_DD = 2'd3
  } kd_adapt_mode_e;

  typedef enum logic [2:0] {
    SEQ_IDLE = 3'd0,
    SEQ_CD_SCAN = 3'd1,
    SEQ_TIMING = 3'd2,
    SEQ_CMA = 3'd3,
    SEQ_FOE = 3'd4,
    SEQ_FRAME = 3'd5,
    SEQ_DD = 3'd6,
    SEQ_LOS_WAIT = 3'd7
  } kd_seq_state_e;

  // COMMITTED CONFIGURATION
  // Software writes staging, COMMIT copies it to the pending set, and every unit loads its
  // active copy from the pending set when the marker reaches it.
  typedef struct packed {
    // MODE register
    logic mode_16qam;
    logic seq_enable;
    logic cd_scan_enable;
    logic timing_enable;
    logic adapt_enable;
    logic foe_track_enable;
    logic cpr_enable;
    logic llr_scale_auto;
    logic capture_at_cpr;
    logic dc_enable;
    logic agc_enable;
    logic iq_enable;
    // CD register
    logic signed [CD_W-1:0] cd_value;
    // DESKEW register, per lane XI, XQ, YI, YQ
    logic [NLANE-1:0][4:0] deskew;
    // IQSKEW register, signed fraction of a sample in 1/64 units
    logic [NLANE-1:0][6:0] iq_skew;
    // AGC register
    logic [15:0] agc_target;
    logic [3:0] agc_shift;
    // LOS register
    logic [15:0] los_threshold;
    logic [15:0] los_count;
    // TIMING register
    logic [3:0] timing_kp_shift;
    logic [3:0] timing_ki_shift;
    // ADAPT register, step sizes and rates as right shifts
    logic [3:0] adapt_mu_cma;
    logic [3:0] adapt_mu_cma_track;  // CMA step after the gear shift
    logic [3:0] adapt_mu_rde;
    logic [3:0] adapt_mu_pilot;
    logic [3:0] adapt_mu_dd;
    logic [3:0] adapt_leak_shift;
    logic [3:0] adapt_cog_shift;
    kd_adapt_mode_e adapt_force_mode;
    logic adapt_force;  // adapt_force_mode overrides the sequencer's mode
    // ADAPT_RATE register
    logic [3:0] adapt_rate_shift;  // tap rate gain of the pilot and DD updates, 0 for none
    logic [3:0] adapt_rate_leak;
    // FOE register
    logic signed [NCO_W-1:0] foe_inc;
    logic [3:0] foe_kp_shift;
    logic [3:0] foe_ki_shift;
    // LLR register
    logic [SCALE_W-1:0] llr_scale;
  } kd_cfg_t;

  // SEQUENCER OUTPUTS
  // Control that acts at once, not through the commit marker.
  typedef struct packed {
    kd_seq_state_e state;
    logic freeze;  // loss of signal, every loop holds
    logic reacquire;  // one-clock pulse at the start of a reacquisition
    logic scan_start;  // one-clock pulse, start the blind CD scan
    logic scan_forced;  // scan result in use although CD_SCAN_ENABLE is 0 (timeout retry)
    logic timing_track;
    logic adapt_run;
    logic start_pick;  // measure the T/2 parity of the CMA start spike
    logic start_load;  // one-clock pulse, move the spike if the measure asks for it
    kd_adapt_mode_e adapt_mode;
    logic foe_track;
    logic frame_search;
    logic counter_clear;  // one-clock pulse
  } kd_seq_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
