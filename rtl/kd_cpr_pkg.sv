// Widths, types and arithmetic shared by the carrier phase search stages.
package kd_cpr_pkg;

  import kd_pkg::*;
  import kd_cpr_table_pkg::*;

  // SIZES
  localparam int NANGLE = 8;  // test angles per search stage
  localparam int ANGLE_W = 3;
  localparam int HISTORY = 24;  // symbols before the word that the first window reaches
  localparam int RAW_W = 8;  // block phase modulo pi/2, 1024 steps per turn
  localparam int QUADRANT_W = 2;
  localparam int NSLOT = (P > PILOT_SPACING) ? P / PILOT_SPACING : 1;  // pilots per word at most
  localparam int NENTRY = NSLOT + 1;  // pilot candidates of one batch
  localparam int BLOCK_INDEX_W = (NBLOCK > 1) ? $clog2(NBLOCK) : 1;

  // Clocks from a frame_cpr_quadrant_valid pulse to the pilot flags of the first batch that
  // carries the initial quadrant. Earlier batches are either not measured or measured without it.
  localparam int QUADRANT_PILOT_DEPTH = 4;

  // Output lock waits for a run of this many pilots per polarization without a correction and
  // with at most LOCK_WRONG_MAX of them off their reference. The run spans at most 256 clocks.
  localparam int LOCK_PILOTS = (4 * P < 256) ? 4 * P : 256;
  localparam int LOCK_WRONG_MAX = LOCK_PILOTS / 16;

  // WIDTHS
  localparam int ROT_W = SYM_W;  // rotated symbol component, inside the word by the MIMO clamp
  localparam int PRODUCT_W = 26;
  localparam int ERROR_W = 7;  // clamped distance per component
  localparam int ERROR_MAX = (1 << ERROR_W) - 1;
  localparam int DIST_W = 15;  // squared distance of one symbol
  localparam int QUAD_W = DIST_W + 2;
  localparam int OCTET_W = DIST_W + 3;
  localparam int PAIR_W = DIST_W + 4;
  localparam int SEARCH_W = 21;  // 33 symbols, at most 1064514

  // TYPES
  typedef struct packed {
    logic signed [ROT_W-1:0] re;
    logic signed [ROT_W-1:0] im;
  } kd_cpr_rot_t;

  typedef logic [DIST_W-1:0] kd_cpr_dist_t;
  typedef logic [SEARCH_W-1:0] kd_cpr_metric_t;
  typedef logic [RAW_W-1:0] kd_cpr_raw_t;

  // A pilot of a batch, with the bits of both known sequences at its index
  typedef struct packed {
    logic present;
    logic [BLOCK_INDEX_W-1:0] position;
    logic [1:0] ref_x;  // c1, c0
    logic [1:0] ref_y;
  } kd_cpr_entry_t;

  // CONSTANT MULTIPLY
  // Plus and minus carry the canonical signed digits of the constant, so this folds into a few
  // adders. The twelve digits are written out because synthesis front ends count every loop
  // iteration of the callers' loops against an unroll limit.
  function automatic logic signed [PRODUCT_W-1:0] digit(input logic signed [PRODUCT_W-1:0] x,
                                                        input logic plus, input logic minus,
                                                        input int position);
    if (plus) begin
      return x <<< position;
    end else if (minus) begin
      return -(x <<< position);
    end
    return '0;
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] shift_add(input logic signed [ROT_W-1:0] x,
                                                            input logic [CSD_W-1:0] plus,
                                                            input logic [CSD_W-1:0] minus);
    logic signed [PRODUCT_W-1:0] wide;
    logic signed [PRODUCT_W-1:0] sum;
    wide = PRODUCT_W'(x);
    sum  = '0;
    sum  = sum + digit(wide, plus[0], minus[0], 0);
    sum  = sum + digit(wide, plus[1], minus[1], 1);
    sum  = sum + digit(wide, plus[2], minus[2], 2);
    sum  = sum + digit(wide, plus[3], minus[3], 3);
    sum  = sum + digit(wide, plus[4], minus[4], 4);
    sum  = sum + digit(wide, plus[5], minus[5], 5);
    sum  = sum + digit(wide, plus[6], minus[6], 6);
    sum  = sum + digit(wide, plus[7], minus[7], 7);
    sum  = sum + digit(wide, plus[8], minus[8], 8);
    sum  = sum + digit(wide, plus[9], minus[9], 9);
    sum  = sum + digit(wide, plus[10], minus[10], 10);
    sum  = sum + digit(wide, plus[11], minus[11], 11);
    return sum;
  endfunction

  // ROTATION BY MINUS A CONSTANT ANGLE
  function automatic kd_cpr_rot_t rotate(
      input kd_cpr_rot_t x, input logic [CSD_W-1:0] cos_plus, input logic [CSD_W-1:0] cos_minus,
      input logic [CSD_W-1:0] sin_plus, input logic [CSD_W-1:0] sin_minus);
    logic signed [PRODUCT_W-1:0] re_sum;
    logic signed [PRODUCT_W-1:0] im_sum;
    kd_cpr_rot_t result;
    re_sum = shift_add(x.re, cos_plus, cos_minus) + shift_add(x.im, sin_plus, sin_minus) +
        PRODUCT_W'(512);
    im_sum = shift_add(x.im, cos_plus, cos_minus) - shift_add(x.re, sin_plus, sin_minus) +
        PRODUCT_W'(512);
    result.re = ROT_W'(re_sum >>> 10);
    result.im = ROT_W'(im_sum >>> 10);
    return result;
  endfunction

  function automatic kd_cpr_rot_t rotate_coarse(input kd_cpr_rot_t x, input int angle);
    return rotate(
        x,
        COARSE_COS_PLUS[angle],
        COARSE_COS_MINUS[angle],
        COARSE_SIN_PLUS[angle],
        COARSE_SIN_MINUS[angle]
    );
  endfunction

  function automatic kd_cpr_rot_t rotate_fine(input kd_cpr_rot_t x, input int angle);
    return rotate(x, FINE_COS_PLUS[angle], FINE_COS_MINUS[angle], FINE_SIN_PLUS[angle],
                  FINE_SIN_MINUS[angle]);
  endfunction

  function automatic kd_cpr_rot_t widen(input kd_sym_t x);
    kd_cpr_rot_t result;
    result.re = ROT_W'(x.re);
    result.im = ROT_W'(x.im);
    return result;
  endfunction

  // DISTANCE TO THE NEAREST LEVEL
  // Ties go to the level above. The error is clamped to 7 bits after a shift of 2 (16QAM) or
  // 3 (QPSK), which keeps both grids on the same scale. The clamp must stay well above 80, the
  // error of a 16QAM corner turned by pi/4, or the metric flattens near pi/4 and has false minima.
  function automatic logic [ERROR_W-1:0] level_error(input logic signed [ROT_W-1:0] x,
                                                     input logic mode_16qam);
    logic signed [ROT_W:0] wide;
    logic signed [ROT_W:0] error;
    logic [ROT_W:0] magnitude;
    wide = (ROT_W + 1)'(x);
    if (mode_16qam) begin
      if (wide >= 512) begin
        error = wide - 768;
      end else if (wide >= 0) begin
        error = wide - 256;
      end else if (wide >= -512) begin
        error = wide + 256;
      end else begin
        error = wide + 768;
      end
    end else begin
      if (wide >= 0) begin
        error = wide - 512;
      end else begin
        error = wide + 512;
      end
    end
    magnitude = error[ROT_W] ? (ROT_W + 1)'(-error) : (ROT_W + 1)'(error);
    magnitude = mode_16qam ? (magnitude >> 2) : (magnitude >> 3);
    return (magnitude > (ROT_W + 1)'(ERROR_MAX)) ? ERROR_W'(ERROR_MAX) : magnitude[ERROR_W-1:0];
  endfunction

  function automatic kd_cpr_dist_t distance(input kd_cpr_rot_t x, input logic mode_16qam);
    logic [ERROR_W-1:0] error_re;
    logic [ERROR_W-1:0] error_im;
    error_re = level_error(x.re, mode_16qam);
    error_im = level_error(x.im, mode_16qam);
    return DIST_W'(error_re) * DIST_W'(error_re) + DIST_W'(error_im) * DIST_W'(error_im);
  endfunction

endpackage
