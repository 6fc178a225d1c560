// Iterative vectoring CORDIC giving the scaled magnitude and the angle of a vector.
module kd_dgd_cordic
  import kd_pkg::*;
  import kd_foe_table_pkg::*;
#(
    parameter  int IN_W    = 24,
    localparam int COORD_W = IN_W + 2  // the CORDIC gain of 1.647 and the fold need two bits
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     dgd_cordic_start,
    input  logic signed [  IN_W-1:0] dgd_cordic_x,
    input  logic signed [  IN_W-1:0] dgd_cordic_y,
    output logic                     cordic_dgd_done,
    output logic        [COORD_W-1:0] cordic_dgd_magnitude,  // 1.647 |v|
    output logic        [  NCO_W-1:0] cordic_dgd_angle       // 2*pi = 2^24
);

  localparam int STEPS = FOE_CORDIC_STEPS;
  localparam int STEP_W = $clog2(STEPS);

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [NCO_W-1:0] angle_t;

  // CONTROL
  logic              busy_q;
  logic [STEP_W-1:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      step_q          <= '0;
      cordic_dgd_done <= 1'b0;
    end else begin
      cordic_dgd_done <= busy_q && step_q == STEP_W'(STEPS - 1);
      if (dgd_cordic_start) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        busy_q <= step_q != STEP_W'(STEPS - 1);
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ITERATIONS
  // The left half plane is turned by pi first, so the steps only need to cover +/-pi/2.
  coord_t x_q;
  coord_t y_q;
  angle_t angle_q;

  always_ff @(posedge clk) begin
    if (dgd_cordic_start) begin
      if (dgd_cordic_x < 0) begin
        x_q     <= -coord_t'(dgd_cordic_x);
        y_q     <= -coord_t'(dgd_cordic_y);
        angle_q <= angle_t'(1) << (NCO_W - 1);
      end else begin
        x_q     <= coord_t'(dgd_cordic_x);
        y_q     <= coord_t'(dgd_cordic_y);
        angle_q <= '0;
      end
    end else if (busy_q) begin
      if (y_q >= 0) begin
        x_q     <= x_q + (y_q >>> step_q);
        y_q     <= y_q - (x_q >>> step_q);
        angle_q <= angle_q + FOE_ATAN[step_q];
      end else begin
        x_q     <= x_q - (y_q >>> step_q);
        y_q     <= y_q + (x_q >>> step_q);
        angle_q <= angle_q - FOE_ATAN[step_q];
      end
    end
  end

  assign cordic_dgd_magnitude = x_q;
  assign cordic_dgd_angle     = angle_q;

endmodule
