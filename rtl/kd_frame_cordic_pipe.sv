// Pipelined vectoring CORDIC that returns the angle of a vector, two steps per stage.
module kd_frame_cordic_pipe
  import kd_pkg::*;
#(
    parameter int                          IN_W    = 21,
    parameter int                          COORD_W = 24,
    parameter int                          STEPS   = 18,
    parameter logic [STEPS-1:0][NCO_W-1:0] ATAN    = '0   // atan(2^-i), 2*pi = 2^24
) (
    input  logic                    clk,
    input  logic signed [ IN_W-1:0] pipe_re_in,
    input  logic signed [ IN_W-1:0] pipe_im_in,
    output logic        [NCO_W-1:0] pipe_angle_out  // STEPS / 2 + 1 clocks after the input
);

  localparam int STAGES = STEPS / 2;

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [NCO_W-1:0] angle_t;

  typedef struct packed {
    coord_t x;
    coord_t y;
    angle_t angle;
  } vector_t;

  // Step i turns by atan(2^-i) towards the positive real axis.
  function automatic vector_t turn(input vector_t value, input int first);
    vector_t result;
    coord_t  x_next;
    result = value;
    for (int step = first; step < first + 2; step++) begin
      if (result.y >= 0) begin
        x_next       = result.x + (result.y >>> step);
        result.y     = result.y - (result.x >>> step);
        result.angle = result.angle + ATAN[step];
      end else begin
        x_next       = result.x - (result.y >>> step);
        result.y     = result.y + (result.x >>> step);
        result.angle = result.angle - ATAN[step];
      end
      result.x = x_next;
    end
    return result;
  endfunction

  // HALF-PLANE TURN AND STAGES
  // The left half plane is turned by pi, so the steps only cover +/-pi/2. Every stage register
  // is in this module, because the two dependent adds of a stage need the whole clock.
  // The final coordinates are left over, only the angle is used.
  /* verilator lint_off UNUSEDSIGNAL */
  vector_t [STAGES:0] pipe_vector;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (pipe_re_in < 0) begin
      pipe_vector[0].x     <= -coord_t'(pipe_re_in);
      pipe_vector[0].y     <= -coord_t'(pipe_im_in);
      pipe_vector[0].angle <= angle_t'(1) << (NCO_W - 1);
    end else begin
      pipe_vector[0].x     <= coord_t'(pipe_re_in);
      pipe_vector[0].y     <= coord_t'(pipe_im_in);
      pipe_vector[0].angle <= '0;
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      pipe_vector[stage+1] <= turn(pipe_vector[stage], 2 * stage);
    end
  end

  assign pipe_angle_out = pipe_vector[STAGES].angle;

endmodule
