// Pairing, widths and types of the timing detector correlation, shared by its slices.
package kd_timing_ted_pkg;

  import kd_pkg::*;
  import kd_timing_pkg::*;

  // PAIRING
  localparam int TED_P_INDEX = $clog2(P / 16);
  localparam int TED_WINDOW = 256 / P;  // blocks summed by the detector
  localparam int TED_PAIR_LAG = TED_LAG[TED_P_INDEX];
  localparam int TED_PAIR_FIRST = TED_FIRST[TED_P_INDEX];
  localparam int TED_NPAIR = TED_LAST[TED_P_INDEX] - TED_PAIR_FIRST + 1;
  localparam int TED_NPROD = 4;  // XX*, XY*, YX*, YY*
  localparam int TED_PAIR_TAPER = TED_TAPER[TED_P_INDEX];  // partner less bin k - LAG + 1

  // WIDTHS
  localparam int TED_PRE_W = BIN_W + 2;
  localparam int TED_PARTNER_W = BIN_W + TED_PAIR_TAPER;
  localparam int TED_PARTNER_PRE_W = TED_PARTNER_W + 2;
  localparam int TED_MUL_W = BIN_W + TED_PARTNER_PRE_W;
  localparam int TED_PROD_W = TED_MUL_W + 1;
  localparam int TED_CORR_W = TED_PROD_W + 6;

  // TYPES
  // Bin k of one polarization, ready for the three-multiply product
  typedef struct packed {
    logic signed [BIN_W-1:0]     a;
    logic signed [BIN_W-1:0]     b;
    logic signed [TED_PRE_W-1:0] a_plus_b;
  } kd_ted_first_t;

  // Partner of bin k, one polarization
  typedef struct packed {
    logic signed [TED_PARTNER_W-1:0] re;
    logic signed [TED_PARTNER_W-1:0] im;
  } kd_ted_partner_t;

  // Partner of one polarization, conjugated
  typedef struct packed {
    logic signed [TED_PARTNER_W-1:0]     c;
    logic signed [TED_PARTNER_PRE_W-1:0] minus_d_minus_c;
    logic signed [TED_PARTNER_PRE_W-1:0] c_minus_d;
  } kd_ted_second_t;

  typedef struct packed {
    logic signed [TED_MUL_W-1:0] k1;
    logic signed [TED_MUL_W-1:0] k2;
    logic signed [TED_MUL_W-1:0] k3;
  } kd_ted_mul_t;

  typedef struct packed {
    logic signed [TED_CORR_W-1:0] re;
    logic signed [TED_CORR_W-1:0] im;
  } kd_ted_corr_t;

endpackage
