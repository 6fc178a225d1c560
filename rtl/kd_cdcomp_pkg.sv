// Sizes, number formats and index maps of the CD compensator.
package kd_cdcomp_pkg;

  import kd_pkg::*;
  import kd_cdcomp_table_pkg::*;

  // FFT SHAPE
  localparam int LOG2N = $clog2(N);
  localparam int NSTAGE = (LOG2N + 1) / 2;  // the last stage is radix-2 when LOG2N is odd
  localparam int FFT_DEPTH = 3 * NSTAGE - 2;  // one butterfly register, two twiddle registers

  // NUMBER FORMATS
  localparam int FRAC_W = 2;  // fraction bits below the input LSB
  localparam int DATA_W = 11 + NSTAGE + FRAC_W;
  localparam int TWIDDLE_FRAC = 11;
  localparam int TWIDDLE_POINTS = 256;  // angle steps per turn
  localparam int TWIDDLE_QUARTER = TWIDDLE_POINTS / 4;
  localparam int TWIDDLE_OCTANT = TWIDDLE_POINTS / 8;
  localparam int TWIDDLE_PRODUCT_W = DATA_W + TWIDDLE_FRAC;  // data times a twiddle magnitude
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

  // Both parts of a sample times the cosine and sine magnitudes of a first-octant angle
  typedef struct packed {
    logic signed [TWIDDLE_PRODUCT_W-1:0] re_cosine;
    logic signed [TWIDDLE_PRODUCT_W-1:0] re_sine;
    logic signed [TWIDDLE_PRODUCT_W-1:0] im_cosine;
    logic signed [TWIDDLE_PRODUCT_W-1:0] im_sine;
  } kd_cdcomp_product_t;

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

  // TWIDDLE SHAPES
  // The table rounds half away from zero, so the cosine and sine of every angle are those of one
  // first-octant angle, possibly swapped, with signs. Forward W = cos - j sin, inverse cos + j sin.
  function automatic int twiddle_angle(input int index);
    int quarter_angle;
    quarter_angle = index % TWIDDLE_QUARTER;
    return (quarter_angle > TWIDDLE_OCTANT) ? TWIDDLE_QUARTER - quarter_angle : quarter_angle;
  endfunction

  function automatic int twiddle_cosine(input int index);
    return int'(twiddle_cos(8'(index % TWIDDLE_POINTS)));
  endfunction

  function automatic int twiddle_sine(input int index, input bit inverse);
    return (inverse ? 1 : -1) * int'(twiddle_sin(8'(index % TWIDDLE_POINTS)));
  endfunction

  // Quarter turns of -j of an exact twiddle
  function automatic int twiddle_turns(input int index, input bit inverse);
    return inverse ? (4 - index / TWIDDLE_QUARTER) % 4 : index / TWIDDLE_QUARTER;
  endfunction

  // The cosine magnitude is the smaller one of the first-octant angle
  function automatic bit twiddle_swap(input int index);
    int cosine;
    cosine = twiddle_cosine(index);
    return (cosine < 0 ? -cosine : cosine) != twiddle_cosine(twiddle_angle(index));
  endfunction

  // The twiddle is a signed copy of its first-octant products
  function automatic bit twiddle_matches(input int index, input bit inverse);
    int cosine;
    int sine;
    int octant_cosine;
    int octant_sine;
    int angle;
    angle = twiddle_angle(index);
    cosine = twiddle_cosine(index);
    sine = twiddle_sine(index, inverse);
    cosine = cosine < 0 ? -cosine : cosine;
    sine = sine < 0 ? -sine : sine;
    octant_cosine = twiddle_swap(index) ? sine : cosine;
    octant_sine = twiddle_swap(index) ? cosine : sine;
    return octant_cosine == twiddle_cosine(angle) && octant_sine == int'(twiddle_sin(8'(angle)));
  endfunction

endpackage
