// Cover points of the adaptation modes, reinit requests and COG steer.
module kd_adapt_mode_checker
  import kd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          update_run,
    input kd_adapt_mode_e                update_mode,
    input logic                          frame_request,
    input logic                          singular_request,
    input logic                          reinit_take,
    input logic                          ctrl_all_seq_reacquire,
    input logic signed     [COG_W-1:0] adapt_timing_cog
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // UPDATES BY MODE
  c_adapt_update_cma :
  cover property (update_run && update_mode == ADAPT_CMA);
  c_adapt_update_rde :
  cover property (update_run && update_mode == ADAPT_RDE);
  c_adapt_update_pilot :
  cover property (update_run && update_mode == ADAPT_PILOT);
  c_adapt_update_dd :
  cover property (update_run && update_mode == ADAPT_DD);

  // REINIT SOURCES
  c_adapt_reinit_singular :
  cover property (reinit_take && singular_request && !frame_request);
  c_adapt_reinit_frame :
  cover property (reinit_take && frame_request && !singular_request);

  // COG STEER
  c_adapt_cog_step :
  cover property (!ctrl_all_seq_reacquire && adapt_timing_cog != $past(adapt_timing_cog));

endmodule

bind kd_adapt kd_adapt_mode_checker u_kd_adapt_mode_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .update_run            (ctl_q[STAGE_UPDATE].run),
    .update_mode           (ctl_q[STAGE_UPDATE].mode),
    .frame_request         (frame_request),
    .singular_request      (singular_request),
    .reinit_take           (reinit_take),
    .ctrl_all_seq_reacquire(ctrl_all_seq.reacquire),
    .adapt_timing_cog      (adapt_timing_cog)
);
