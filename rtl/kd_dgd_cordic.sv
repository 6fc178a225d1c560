// Iterative vectoring CORDIC giving the scaled magnitude and the angle of a vector.
module kd_dgd_cordic
  import kd_pkg::*;
  import kd_foe_table_pkg::*;
#(
    parameter  int IN_W    = 24,
    localparam int COORD_W = IN_W + 2  // the CORDIC gain of 1.647 and the fold need two bits
) (
    input  logic                     clk,
    input  logic                     dgd_cordic_load,
    input  logic                     dgd_cordic_iterate,
    input  logic [$clog2(FOE_CORDIC_STEPS)-1:0] dgd_cordic_step,
    input  logic signed [  IN_W-1:0] dgd_cordic_x,
    input  logic signed [  IN_W-1:0] dgd_cordic_y,
    output logic        [COORD_W-1:0] cordic_dgd_magnitude,  // 1.647 |v|
    output logic        [  NCO_W-1:0] cordic_dgd_angle       // 2*pi = 2^24
);

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [NCO_W-1:0] angle_t;

  // ITERATIONS
  // The left half plane is turned by pi first, so the steps only need to cover +/-pi/2.
  coord_t x_q;
  coord_t y_q;
  angle_t angle_q;

  always_ff @(posedge clk) begin
    if (dgd_cordic_load) begin
      if (dgd_cordic_x < 0) begin
        x_q     <= -coord_t'(dgd_cordic_x);
        y_q     <= -coord_t'(dgd_cordic_y);
        angle_q <= angle_t'(1) << (NCO_W - 1);
      end else begin
        x_q     <= coord_t'(dgd_cordic_x);
        y_q     <= coord_t'(dgd_cordic_y);
        angle_q <= '0;
      end
    end else if (dgd_cordic_iterate) begin
      if (y_q >= 0) begin
        x_q     <= x_q + (y_q >>> dgd_cordic_step);
        y_q     <= y_q - (x_q >>> dgd_cordic_step);
        angle_q <= angle_q + FOE_ATAN[dgd_cordic_step];
      end else begin
        x_q     <= x_q - (y_q >>> dgd_cordic_step);
        y_q     <= y_q + (x_q >>> dgd_cordic_step);
        angle_q <= angle_q - FOE_ATAN[dgd_cordic_step];
      end
    end
  end

  assign cordic_dgd_magnitude = x_q;
  assign cordic_dgd_angle     = angle_q;

endmodule
