// Sizes, widths and stage numbers shared by the kd_adapt modules.
/* verilator lint_off UNUSEDPARAM */
package kd_adapt_pkg;

  import kd_pkg::*;

  // BLOCK AND WINDOW
  localparam int BLOCK_W = (NBLOCK > 1) ? $clog2(NBLOCK) : 1;
  localparam int HISTORY = 21;  // T/2 samples kept from the previous word
  localparam int WINDOW = 53;  // T/2 samples per input polarization and block
  localparam int SUB_WINDOW = 45;  // samples one output row reads after the aligner offset
  localparam int ALIGN_W = 3;
  localparam int ALIGN_MAX = 2;
  localparam int TAP_COUNT = NPOL * NPOL * NTAP;
  localparam int CENTRE = NTAP / 2;

  // WIDTHS
  localparam int ERR_W = 12;  // error components, clamped to +/-2047
  localparam int ERR_MAX = 2047;
  localparam int GRAD_W = 27;
  localparam int ACC_FRAC = 14;  // accumulator bits below the tap LSB
  localparam int ACC_W = TAP_W + ACC_FRAC;
  localparam int RATE_FRAC = 8;  // rate bits below the accumulator LSB
  localparam int RATE_W = ACC_FRAC + RATE_FRAC + 3;  // +/-4 tap LSB per update
  localparam int SHIFT_W = 4;
  localparam int CMA_GEAR = 4096;  // CMA words before MU_CMA_TRACK replaces MU_CMA
  localparam int CMA_GEAR_W = $clog2(CMA_GEAR + 1);
  localparam int CMA_RATE_OFFSET = 7;  // CMA rate shift above MU_CMA
  localparam int CMA_RATE_LEAK = 8;
  localparam int INDEX_W = 10;  // carrier phase, 2*pi = 1024
  localparam int LEVEL_W = 3;  // decision level in units of 256
  localparam int ENERGY_W = 26;  // energy of one tap over a row
  localparam int MOMENT_W = 33;
  localparam int COG_ACC_W = 25;
  localparam int COG_DROP = 9;  // COG output is the accumulator without its low bits
  localparam int OFFSET_W = 4;  // mirror centre offset, -6 .. 6
  localparam int START_PAIRS = 16;  // T/2 sample pairs per word in the start measure
  localparam int START_DROP = 2;  // sample LSBs dropped before the start measure squares
  localparam int START_SUM_W = 32;
  localparam int STOKES_DROP = 4;  // Stokes component LSBs dropped before the start measure squares
  localparam int STOKES_W = 14;
  localparam int START_SCALE = 11585;  // 2^14 / sqrt(2), the start rotation's weight of each row
  localparam int PILOT_TERM_W = SYM_W + 1;  // known-symbol term of one lane

  // STAGES
  // Cycles after the word was on timing_adapt_data.
  localparam int STAGE_ALIGN = 5;
  localparam int STAGE_MIMO = 9;
  localparam int STAGE_FOE = 15;
  localparam int STAGE_CPR = 31;
  localparam int STAGE_ERROR = 37;  // error registered, gradient starts
  localparam int STAGE_GRADIENT = 42;  // gradient registered, step shift
  localparam int STAGE_UPDATE = 43;  // accumulators written at the end of this cycle
  localparam int UPDATE_DELAY = 44;  // set on the port, load pulse high

  // RESET SET
  localparam int TAP_ONE = 1 << (TAP_W - 2);  // 1.0 in Q1.10

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } kd_err_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } kd_grad_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } kd_acc_t;

  typedef struct packed {
    logic signed [RATE_W-1:0] re;
    logic signed [RATE_W-1:0] im;
  } kd_rate_t;

  // Per-word control that travels from the MIMO output to the update.
  typedef struct packed {
    logic run;
    kd_adapt_mode_e mode;
    logic qam16;
    logic [SHIFT_W-1:0] mu;
    logic [SHIFT_W-1:0] leak;
    logic [SHIFT_W-1:0] rate;  // tap rate shift, 0 for none
    logic [SHIFT_W-1:0] rate_leak;
    logic [BLOCK_W-1:0] block;
  } kd_adapt_ctl_t;

  // Known symbol of one lane: flag and signs of its QPSK point.
  typedef struct packed {
    logic known;
    logic neg_re;
    logic neg_im;
  } kd_known_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
