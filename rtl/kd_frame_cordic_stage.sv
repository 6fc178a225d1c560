// Two registered steps of a vectoring CORDIC that turns a vector towards the positive real axis.
module kd_frame_cordic_stage
  import kd_pkg::*;
#(
    parameter int                            COORD_W    = 24,
    parameter int                            FIRST_STEP = 0,
    parameter logic [1:0][NCO_W-1:0] ATAN       = '0     // atan(2^-i) of both steps, first low
) (
    input  logic                      clk,
    input  logic signed [COORD_W-1:0] stage_x_in,
    input  logic signed [COORD_W-1:0] stage_y_in,
    input  logic        [  NCO_W-1:0] stage_angle_in,
    output logic signed [COORD_W-1:0] stage_x_out,
    output logic signed [COORD_W-1:0] stage_y_out,
    output logic        [  NCO_W-1:0] stage_angle_out
);

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [NCO_W-1:0] angle_t;

  always_ff @(posedge clk) begin
    coord_t x;
    coord_t y;
    coord_t x_next;
    angle_t angle;
    x     = stage_x_in;
    y     = stage_y_in;
    angle = stage_angle_in;
    for (int step = 0; step < 2; step++) begin
      if (y >= 0) begin
        x_next = x + (y >>> (FIRST_STEP + step));
        y      = y - (x >>> (FIRST_STEP + step));
        angle  = angle + ATAN[step];
      end else begin
        x_next = x - (y >>> (FIRST_STEP + step));
        y      = y + (x >>> (FIRST_STEP + step));
        angle  = angle - ATAN[step];
      end
      x = x_next;
    end
    stage_x_out     <= x;
    stage_y_out     <= y;
    stage_angle_out <= angle;
  end

endmodule
