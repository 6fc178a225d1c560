// Bound assertions for kd_adapt.
module kd_adapt_checker
  import kd_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    // The gradient path is not built, so only the tap store and the outputs are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_smp_t     [  NPOL-1:0][    T2-1:0]           timing_adapt_data,
    input kd_sb_t                                         timing_adapt_sb,
    input kd_sym_t     [  NPOL-1:0][     P-1:0]           mimo_adapt_data,
    input kd_sb_t                                         mimo_adapt_sb,
    input logic        [ NCO_W-1:0]                       foe_adapt_phase,
    input logic signed [ NCO_W-1:0]                       foe_adapt_inc,
    input kd_phase_t   [  NPOL-1:0][NBLOCK-1:0]           cpr_adapt_phase,
    input logic        [NBLOCK-1:0]                       cpr_adapt_phase_valid,
    input logic                                           frame_adapt_same_pol,
    input kd_cfg_t                                        ctrl_all_cfg,
    input kd_seq_t                                        ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           ctrl_adapt_tap_write,
    input logic        [       5:0]                       ctrl_adapt_tap_addr,
    input kd_tap_t                                        ctrl_adapt_tap_wdata,
    input logic                                           ctrl_adapt_tap_load,
    input kd_tap_t                                        adapt_ctrl_tap_rdata,
    input kd_tap_t     [  NPOL-1:0][  NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    input logic                                           adapt_mimo_taps_load,
    input logic signed [ COG_W-1:0]                       adapt_timing_cog,
    input logic                                           adapt_ctrl_reinit,
    input logic                                           adapt_ctrl_sat
);

  // The checker's own models reset with the unit and the reset also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int TAP_COUNT = NPOL * NPOL * NTAP;
  localparam int CENTRE = NTAP / 2;

  logic run_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_started <= 1'b0;
    end else begin
      run_started <= 1'b1;
    end
  end

  // EXPECTED SETS
  // Built from the register-port traffic alone: writes fill the shadow, a load copies it.
  kd_tap_t [TAP_COUNT-1:0] shadow_model;
  kd_tap_t [TAP_COUNT-1:0] active_model;
  kd_tap_t [TAP_COUNT-1:0] taps_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_model <= '0;
      active_model <= '0;
      shadow_model[CENTRE].re <= TAP_W'(1024);
      shadow_model[3*NTAP+CENTRE].re <= TAP_W'(1024);
      active_model[CENTRE].re <= TAP_W'(1024);
      active_model[3*NTAP+CENTRE].re <= TAP_W'(1024);
    end else begin
      if (ctrl_adapt_tap_write && ctrl_adapt_tap_addr < 6'(TAP_COUNT)) begin
        shadow_model[ctrl_adapt_tap_addr] <= ctrl_adapt_tap_wdata;
      end
      if (ctrl_adapt_tap_load) begin
        active_model <= shadow_model;
      end
    end
  end

  assign taps_seen = adapt_mimo_taps;

  // WHOLE-SET LOAD
  a_taps_match_model :
  assert property (taps_seen == active_model)
  else $error("kd_adapt: taps offered to the MIMO are not the last loaded shadow set");

  a_taps_change_only_with_load :
  assert property (run_started && (taps_seen != $past(taps_seen)) |-> adapt_mimo_taps_load)
  else $error("kd_adapt: taps changed without a load pulse");

  a_load_follows_command :
  assert property (run_started |-> adapt_mimo_taps_load == $past(ctrl_adapt_tap_load))
  else $error("kd_adapt: load pulse is not one clock after the command");

  // READ BACK
  kd_tap_t rdata_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_model <= '0;
    end else begin
      rdata_model <= (ctrl_adapt_tap_addr < 6'(TAP_COUNT)) ? active_model[ctrl_adapt_tap_addr] : '0;
    end
  end

  a_read_one_clock :
  assert property (adapt_ctrl_tap_rdata == rdata_model)
  else $error("kd_adapt: read data is not the set in use at the address of the last cycle");

  // NO UNKNOWNS
  a_outputs_known :
  assert property (!$isunknown(
      adapt_ctrl_tap_rdata
  ) && !$isunknown(
      adapt_mimo_taps
  ) && !$isunknown(
      adapt_mimo_taps_load
  ) && !$isunknown(
      adapt_timing_cog
  ) && !$isunknown(
      adapt_ctrl_reinit
  ) && !$isunknown(
      adapt_ctrl_sat
  ))
  else $error("kd_adapt: unknown output");

endmodule

bind kd_adapt kd_adapt_checker u_kd_adapt_checker (.*);
