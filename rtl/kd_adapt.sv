// Equalizer tap store, with static taps because the adaptive update is not built.
module kd_adapt
  import kd_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // The gradient path is not built, so its inputs are accepted and left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kd_smp_t     [  NPOL-1:0][    T2-1:0]           timing_adapt_data,
    input  kd_sb_t                                         timing_adapt_sb,
    input  kd_sym_t     [  NPOL-1:0][     P-1:0]           mimo_adapt_data,
    input  kd_sb_t                                         mimo_adapt_sb,
    input  logic        [ NCO_W-1:0]                       foe_adapt_phase,
    input  logic signed [ NCO_W-1:0]                       foe_adapt_inc,
    input  kd_phase_t   [  NPOL-1:0][NBLOCK-1:0]           cpr_adapt_phase,
    input  logic        [NBLOCK-1:0]                       cpr_adapt_phase_valid,
    input  logic                                           frame_adapt_same_pol,
    input  logic        [  NPOL-1:0][       2:0]           frame_adapt_align,
    input  logic        [       1:0]                       frame_adapt_ref_map,
    input  kd_cfg_t                                        ctrl_all_cfg,
    input  kd_seq_t                                        ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           ctrl_adapt_tap_write,
    input  logic        [       5:0]                       ctrl_adapt_tap_addr,
    input  kd_tap_t                                        ctrl_adapt_tap_wdata,
    input  logic                                           ctrl_adapt_tap_load,
    output kd_tap_t                                        adapt_ctrl_tap_rdata,
    output kd_tap_t     [  NPOL-1:0][  NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    output logic                                           adapt_mimo_taps_load,
    output logic signed [ COG_W-1:0]                       adapt_timing_cog,
    output logic                                           adapt_ctrl_reinit,
    output logic                                           adapt_ctrl_sat
);

  // TAP STORE
  kd_adapt_tap_store u_tap_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_adapt_tap_write(ctrl_adapt_tap_write),
      .ctrl_adapt_tap_addr (ctrl_adapt_tap_addr),
      .ctrl_adapt_tap_wdata(ctrl_adapt_tap_wdata),
      .ctrl_adapt_tap_load (ctrl_adapt_tap_load),
      .adapt_ctrl_tap_rdata(adapt_ctrl_tap_rdata),
      .adapt_mimo_taps     (adapt_mimo_taps),
      .adapt_mimo_taps_load(adapt_mimo_taps_load)
  );

  // ADAPTATION OUTPUTS
  // Held at rest while the taps are static: no centre-of-gravity steer, no reinit, no
  // arithmetic that could saturate.
  assign adapt_timing_cog  = '0;
  assign adapt_ctrl_reinit = 1'b0;
  assign adapt_ctrl_sat    = 1'b0;

endmodule
