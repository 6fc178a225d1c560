// Window sums and normalized correlation test of one detector position.
module kd_frame_detect_test
  import kd_frame_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic signed [   WINDOW_W-1:0] detect_test_carry_re,       // windows at lane P-1 before
    input  logic signed [   WINDOW_W-1:0] detect_test_carry_im,
    input  logic signed [   WINDOW_W-1:0] detect_test_carry_energy,
    input  logic signed [   WINDOW_W-1:0] detect_test_prefix_re,
    input  logic signed [   WINDOW_W-1:0] detect_test_prefix_im,
    input  logic signed [   WINDOW_W-1:0] detect_test_prefix_energy,
    input  logic                          detect_test_clean_w1,
    input  logic                          detect_test_pick_w0,        // window kept for the offset
    output logic                          test_detect_over_w2,
    output logic        [MAGNITUDE_W-1:0] test_detect_magnitude_w2,
    output logic signed [SQUARE_IN_W-1:0] test_detect_pick_re_w1,     // zero unless picked
    output logic signed [SQUARE_IN_W-1:0] test_detect_pick_im_w1
);

  typedef logic signed [WINDOW_W-1:0] window_t;
  typedef logic signed [SQUARE_IN_W-1:0] square_in_t;
  typedef logic [SQUARE_IN_W-1:0] energy_in_t;
  typedef logic [2*SQUARE_IN_W-1:0] square_t;

  // RUNNING SUMS
  window_t window_re_w0;
  window_t window_im_w0;
  // The square reads the energy bits between the shift and the top, which the window never
  // reaches.
  /* verilator lint_off UNUSEDSIGNAL */
  window_t window_energy_w0;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    window_re_w0     <= detect_test_carry_re + detect_test_prefix_re;
    window_im_w0     <= detect_test_carry_im + detect_test_prefix_im;
    window_energy_w0 <= detect_test_carry_energy + detect_test_prefix_energy;
  end

  // SQUARES
  square_in_t re_w0;
  square_in_t im_w0;
  energy_in_t energy_w0;
  square_t    square_re_w1;
  square_t    square_im_w1;
  square_t    square_energy_w1;

  assign re_w0     = square_in_t'(window_re_w0 >>> SQUARE_SHIFT);
  assign im_w0     = square_in_t'(window_im_w0 >>> SQUARE_SHIFT);
  assign energy_w0 = window_energy_w0[SQUARE_SHIFT+:SQUARE_IN_W];

  always_ff @(posedge clk) begin
    square_re_w1     <= square_t'(re_w0 * re_w0);
    square_im_w1     <= square_t'(im_w0 * im_w0);
    square_energy_w1 <= square_t'(energy_w0 * energy_w0);
  end

  // PICKED WINDOW
  always_ff @(posedge clk) begin
    test_detect_pick_re_w1 <= detect_test_pick_w0 ? re_w0 : '0;
    test_detect_pick_im_w1 <= detect_test_pick_w0 ? im_w0 : '0;
  end

  // ENERGY FLOOR
  // A window under the floor never counts. Without it a window of zeros passes with 0 >= 0,
  // and near zero the truncation of the shifted sums alone can reach the threshold.
  logic energy_floor_w1;

  always_ff @(posedge clk) begin
    energy_floor_w1 <= energy_w0 >= energy_in_t'(DETECT_ENERGY_FLOOR);
  end

  // THRESHOLD
  // A position counts when 16 |C|^2 >= E^2, where E sums |z|^2 over both halves.
  logic [MAGNITUDE_W-1:0] magnitude_w1;

  assign magnitude_w1 = MAGNITUDE_W'(square_re_w1) + MAGNITUDE_W'(square_im_w1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_detect_over_w2 <= 1'b0;
    end else begin
      test_detect_over_w2 <= detect_test_clean_w1 && energy_floor_w1
          && ((MAGNITUDE_W + DETECT_SHIFT)'(magnitude_w1)
          << DETECT_SHIFT) >= (MAGNITUDE_W + DETECT_SHIFT)'(square_energy_w1);
    end
  end

  always_ff @(posedge clk) begin
    test_detect_magnitude_w2 <= magnitude_w1;
  end

endmodule
