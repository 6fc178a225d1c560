// Sizes, number formats and index maps of the CD compensator.
package kd_cdcomp_pkg;

  import kd_pkg::*;

  // FFT SHAPE
  localparam int LOG2N = $clog2(N);
  localparam int NSTAGE = (LOG2N + 1) / 2;  // the last stage is radix-2 when LOG2N is odd
  localparam int FFT_DEPTH = 3 * NSTAGE - 2;  // one butterfly register, two twiddle registers

  // NUMBER FORMATS
  localparam int FRAC_W = 2;  // fraction bits below the input LSB
  localparam int DATA_W = 11 + NSTAGE + FRAC_W;
  localparam int TWIDDLE_W = 12;
  localparam int TWIDDLE_FRAC = 11;
  localparam int COEF_W = 12;
  localparam int COEF_FRAC = 10;
  localparam int TURN_W = 40;  // phase word, one turn = 2**TURN_W
  localparam int SINE_INDEX_W = 10;

  // COEFFICIENT GENERATOR
  localparam int COEF_LANES = 32;
  localparam int COEF_FILLS = N / COEF_LANES;
  localparam int FILL_W = (COEF_FILLS > 1) ? $clog2(COEF_FILLS) : 1;

  // PIPELINE
  // The generator needs COEF_FILLS + 4 clocks after the marker, so the bin multiply reads the
  // bank at a fixed stage that covers P = 128 with no clock to spare.
  localparam int COEF_READ_STAGE = 12;
  localparam int WORD_PAD = COEF_READ_STAGE - FFT_DEPTH;
  localparam int BINS_DEPTH = COEF_READ_STAGE + 3;
  localparam int OUT_STAGES = CDCOMP_DEPTH - BINS_DEPTH - FFT_DEPTH;
  localparam int KEEP_FIRST = OVERLAP / 2;

  // BLIND SCAN
  localparam int SCAN_DWELL = 16;  // blocks per hypothesis
  localparam int SCAN_COARSE_COUNT = 33;
  localparam int SCAN_COARSE_STEP = 128;  // ps/nm
  localparam int SCAN_FINE_COUNT = 7;
  localparam int SCAN_MID_STEP = 32;
  localparam int SCAN_FINE_STEP = 8;
  localparam int SCAN_METRIC_LATENCY = 22;  // kd_timing, bins to timing_cdcomp_metric

  typedef struct packed {
    logic signed [DATA_W-1:0] re;
    logic signed [DATA_W-1:0] im;
  } kd_cdcomp_data_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } kd_cdcomp_coef_t;

  // INDEX MAPS
  function automatic int stage_radix(input int stage);
    return (stage == NSTAGE - 1 && LOG2N % 2 == 1) ? 2 : 4;
  endfunction

  // Points of each sub-transform entering a stage
  function automatic int stage_size(input int stage);
    return N >> (2 * stage);
  endfunction

  // Register that holds bin k after the last decimation-in-frequency stage
  function automatic int bin_position(input int bin);
    int rest;
    int position;
    rest = bin;
    position = 0;
    for (int stage = 0; stage < NSTAGE; stage++) begin
      position = position * stage_radix(stage) + rest % stage_radix(stage);
      rest = rest / stage_radix(stage);
    end
    return position;
  endfunction

endpackage
