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

  typedef logic [NCO_W-1:0] angle_t;

  // ITERATIONS
  angle_t angle_last;

  kd_frame_cordic_pipe #(
      .IN_W   (CORDIC_IN_W),
      .COORD_W(CORDIC_W),
      .STEPS  (CORDIC_STEPS),
      .ATAN   (CORDIC_ATAN)
  ) u_pipe (
      .clk           (clk),
      .pipe_re_in    (frame_cordic_re),
      .pipe_im_in    (frame_cordic_im),
      .pipe_angle_out(angle_last)
  );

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
        cordic_frame_angle <= angle_last;
      end
    end
  end

endmodule
