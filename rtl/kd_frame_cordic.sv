// Vectoring CORDIC that turns the winning differential correlation into an NCO increment.
module kd_frame_cordic
  import kd_pkg::*;
  import kd_frame_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          frame_cordic_start,
    input  logic signed [CORDIC_IN_W-1:0] frame_cordic_re,
    input  logic signed [CORDIC_IN_W-1:0] frame_cordic_im,
    output logic                          cordic_frame_done,
    output logic signed [      NCO_W-1:0] cordic_frame_angle   // 2*pi = 2^24
);

  typedef logic signed [CORDIC_W-1:0] coord_t;
  typedef logic [NCO_W-1:0] angle_t;

  // PRE-ROTATION
  // The left half plane is turned by pi, so the iterations only cover +/-pi/2.
  coord_t x_c0;
  coord_t y_c0;
  angle_t angle_c0;

  always_ff @(posedge clk) begin
    if (frame_cordic_re < 0) begin
      x_c0     <= -coord_t'(frame_cordic_re);
      y_c0     <= -coord_t'(frame_cordic_im);
      angle_c0 <= angle_t'(1) << (NCO_W - 1);
    end else begin
      x_c0     <= coord_t'(frame_cordic_re);
      y_c0     <= coord_t'(frame_cordic_im);
      angle_c0 <= '0;
    end
  end

  // ITERATIONS
  // Two steps per stage. Step i turns by atan(2^-i) towards the positive real axis.
  // The final coordinates are left over, only the angle is used.
  /* verilator lint_off UNUSEDSIGNAL */
  coord_t [CORDIC_STAGES:0] x_stage;
  coord_t [CORDIC_STAGES:0] y_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  angle_t [CORDIC_STAGES:0] angle_stage;

  assign x_stage[0]     = x_c0;
  assign y_stage[0]     = y_c0;
  assign angle_stage[0] = angle_c0;

  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_stage
    kd_frame_cordic_stage #(
        .COORD_W   (CORDIC_W),
        .FIRST_STEP(2 * stage),
        .ATAN      ({CORDIC_ATAN[2*stage+1], CORDIC_ATAN[2*stage]})
    ) u_stage (
        .clk            (clk),
        .stage_x_in     (x_stage[stage]),
        .stage_y_in     (y_stage[stage]),
        .stage_angle_in (angle_stage[stage]),
        .stage_x_out    (x_stage[stage+1]),
        .stage_y_out    (y_stage[stage+1]),
        .stage_angle_out(angle_stage[stage+1])
    );
  end

  // DONE
  logic [CORDIC_STAGES:0] start_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pipe         <= '0;
      cordic_frame_done  <= 1'b0;
      cordic_frame_angle <= '0;
    end else begin
      start_pipe        <= {start_pipe[CORDIC_STAGES-1:0], frame_cordic_start};
      cordic_frame_done <= start_pipe[CORDIC_STAGES];
      if (start_pipe[CORDIC_STAGES]) begin
        cordic_frame_angle <= angle_stage[CORDIC_STAGES];
      end
    end
  end

endmodule
