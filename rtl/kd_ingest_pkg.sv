// Widths, loop constants and reset values of the ingest unit.
package kd_ingest_pkg;

  import kd_pkg::*;

  // DESKEW AND SKEW INTERPOLATOR
  localparam int DESKEW_MAX = 8;
  localparam int BULK_DELAY = 10;  // samples, keeps the widest window inside two words at P = 16
  localparam int SKEW_SIDE = 2;  // taps either side of the centre
  localparam int WINDOW = S + 2 * SKEW_SIDE;
  localparam int HISTORY = BULK_DELAY + SKEW_SIDE + DESKEW_MAX;  // samples kept of the last word

  // DATA WIDTHS
  localparam int FIR_W = 11;  // 1/4 ADC LSB
  localparam int LEVEL_W = 12;  // after DC removal
  localparam int AGC_W = 11;  // output LSB
  localparam int GAIN_W = 12;  // AGC gain
  localparam int GAIN_POINT = 10;  // gain 1.0 = 1024
  localparam int RHO_W = 12;  // I/Q correlation, 1.0 = 2048
  localparam int QGAIN_W = 12;  // Q gain, 1.0 = 2048

  // LOOPS
  localparam int SUM_STAGES = 5;  // adder tree latency for up to 640 terms
  localparam int DC_SHIFT = 10 + $clog2(P);
  localparam int DC_LIMIT = 256;  // 64 ADC LSB
  localparam int GAIN_FRAC = 14;  // accumulator bits below the gain LSB
  localparam int AGC_PRESHIFT = 12;  // so that AGC.SHIFT = 10 is the nominal loop
  localparam int GAIN_MIN = 16;
  localparam int RHO_FRAC = 8;
  localparam int RHO_SHIFT = 3 + $clog2(P);
  localparam int RHO_LIMIT = 1024;  // 0.5
  localparam int QGAIN_FRAC = 8;
  localparam int QGAIN_SHIFT = 4 + $clog2(P);
  localparam int QGAIN_MIN = 1024;

  // RESET VALUES
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1024);
  // The gain starts where an input RMS of 45 LSB, the top of the specified range, meets the
  // reset target. The loop then settles from below, so no later unit sees an overload before
  // the gain has settled.
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(364);
  localparam logic [QGAIN_W-1:0] QGAIN_ONE = QGAIN_W'(2048);

  typedef logic signed [FIR_W-1:0] fir_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [AGC_W-1:0] agc_t;
  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [9:0] coef_t;
  typedef logic signed [RHO_W-1:0] rho_t;

  // Configuration fields held by the unit, one active copy loaded with the marker. Each lane
  // keeps its own DESKEW.
  typedef struct packed {
    logic [NLANE-1:0][6:0] iq_skew;
    logic                  dc_enable;
    logic                  agc_enable;
    logic                  iq_enable;
    logic [15:0]           agc_target;
    logic [3:0]            agc_shift;
    logic [15:0]           los_threshold;
    logic [15:0]           los_count;
  } ingest_cfg_t;

  localparam ingest_cfg_t INGEST_CFG_RESET = '{
      iq_skew: '0,
      dc_enable: 1'b1,
      agc_enable: 1'b1,
      iq_enable: 1'b1,
      agc_target: kd_regs_pkg::AGC_TARGET_RESET,
      agc_shift: kd_regs_pkg::AGC_SHIFT_RESET,
      los_threshold: kd_regs_pkg::LOS_THRESHOLD_RESET,
      los_count: kd_regs_pkg::LOS_COUNT_RESET
  };

endpackage
