// Bound assertions for the frequency offset NCO.
module kd_foe_checker
  import kd_pkg::*;
(
    // The checker takes every port of the unit and uses a few of them.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk,
    input logic                           rst_n,
    input kd_sym_t     [ NPOL-1:0][P-1:0] mimo_foe_data,
    input kd_sb_t                         mimo_foe_sb,
    input kd_cfg_t                        ctrl_all_cfg,
    input kd_seq_t                        ctrl_all_seq,
    input logic signed [NCO_W-1:0]        frame_foe_coarse_inc,
    input logic                           frame_foe_coarse_valid,
    input kd_sym_t     [ NPOL-1:0][P-1:0] foe_cpr_data,
    input kd_sb_t                         foe_cpr_sb,
    input logic        [NCO_W-1:0]        foe_adapt_phase,
    input logic signed [NCO_W-1:0]        foe_adapt_inc,
    input logic signed [NCO_W-1:0]        foe_ctrl_inc,
    input logic                           foe_ctrl_sat,

    // Loop internals
    input logic        [ NCO_W-1:0] nco_inc,
    input logic signed [NCO_W+15:0] loop_freq,
    input logic        [       4:0] loop_blank,
    input logic                     loop_load,
    input logic                     loop_update,
    input logic                     track_active
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BLANK = 24;

  // The settle counter resets with the unit, and the reset also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [3:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 4'(FOE_DEPTH + 1)) begin
      settled <= settled + 4'd1;
    end
  end

  logic full;
  assign full = settled >= 4'(FOE_DEPTH);

  // SIDEBAND DEPTH
  a_sb_depth :
  assert property (full |-> foe_cpr_sb == $past(mimo_foe_sb, FOE_DEPTH));

  // NCO
  // Every word advances the phase by P increments of the word before it, valid or not.
  a_phase_step :
  assert property (settled == 4'(FOE_DEPTH + 1) |-> foe_adapt_phase == $past(
      foe_adapt_phase
  ) + ($past(
      foe_adapt_inc
  ) << $clog2(
      P
  )));
  // With tracking off the increment is the register value and changes only with a commit.
  a_inc_on_commit :
  assert property (full && !track_active && nco_inc != $past(
      nco_inc
  ) |-> $past(
      mimo_foe_sb.commit
  ));

  // FREQUENCY LOOP
  a_loop_blank_load :
  assert property (loop_load |=> loop_blank == 5'(BLANK));
  a_loop_blank_range :
  assert property (loop_blank <= 5'(BLANK));
  a_loop_update_blank :
  assert property (loop_update && !loop_load |-> loop_blank == '0);
  a_loop_hold :
  assert property (!loop_load && !loop_update |=> loop_freq == $past(loop_freq));
  a_loop_freeze :
  assert property (ctrl_all_seq.freeze || !ctrl_all_seq.foe_track |-> !loop_update);
  a_inc_monitor :
  assert property (foe_ctrl_inc == foe_adapt_inc);

  // SATURATION
  a_sat_valid :
  assert property (foe_ctrl_sat |-> foe_cpr_sb.valid);

  // CONTROL OUTPUTS
  a_known :
  assert property (!$isunknown(
      {foe_cpr_sb, foe_adapt_phase, foe_adapt_inc, foe_ctrl_inc, foe_ctrl_sat}
  ));

  // RANGE ENDS
  // 800,000 NCO steps is 0.30 rad per symbol, which is 2.34 GHz at the full rate.
  localparam int RANGE_END = 800_000;

  c_loop_at_positive_end :
  cover property (loop_update && int'($signed(nco_inc)) >= RANGE_END);
  c_loop_at_negative_end :
  cover property (loop_update && int'($signed(nco_inc)) <= -RANGE_END);

  // LOOP LOADS
  c_coarse_load :
  cover property (loop_load && frame_foe_coarse_valid && track_active && !ctrl_all_seq.reacquire);
  c_reacquire_load :
  cover property (loop_load && ctrl_all_seq.reacquire);

endmodule

bind kd_foe kd_foe_checker u_kd_foe_checker (
    .*,
    .track_active(cfg_active.track)
);
