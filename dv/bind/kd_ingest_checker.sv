// Bound assertions for the ADC ingest.
module kd_ingest_checker
  import kd_pkg::*;
(
    // The checker takes every port of the unit and uses a few of them.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk,
    input logic                      rst_n,
    input kd_adc_t [   S-1:0]        adc_ingest_xi,
    input kd_adc_t [   S-1:0]        adc_ingest_xq,
    input kd_adc_t [   S-1:0]        adc_ingest_yi,
    input kd_adc_t [   S-1:0]        adc_ingest_yq,
    input kd_sb_t                    adc_ingest_sb,
    input kd_cfg_t                   ctrl_all_cfg,
    input kd_seq_t                   ctrl_all_seq,
    input kd_smp_t [NPOL-1:0][S-1:0] ingest_cdcomp_data,
    input kd_sb_t                    ingest_cdcomp_sb,
    input logic                      ingest_ctrl_los,
    input logic                      ingest_ctrl_low_power,
    input logic    [    15:0]        ingest_ctrl_clips,
    input logic                      ingest_ctrl_sat
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The settle counter resets with the unit, and the reset also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int HISTORY = INGEST_DEPTH + 1;  // the output depends on the word before it

  logic [4:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 5'(HISTORY)) begin
      settled <= settled + 5'd1;
    end
  end

  kd_sb_t sb_in_clean_masked;
  kd_sb_t sb_out_clean_masked;

  always_comb begin
    sb_in_clean_masked        = adc_ingest_sb;
    sb_in_clean_masked.clean  = 1'b0;
    sb_out_clean_masked       = ingest_cdcomp_sb;
    sb_out_clean_masked.clean = 1'b0;
  end

  // SIDEBAND DEPTH AND CLEAN RULE
  // verilator lint_off TICKCOUNT
  // The depth itself is the property, so the long $past is intended.
  a_sb_depth :
  assert property (settled >= 5'(INGEST_DEPTH) |-> sb_out_clean_masked == $past(
      sb_in_clean_masked, INGEST_DEPTH
  ));
  a_clean_rule :
  assert property (settled == 5'(HISTORY) |-> ingest_cdcomp_sb.clean == ($past(
      adc_ingest_sb.clean, INGEST_DEPTH
  ) && $past(
      adc_ingest_sb.clean, HISTORY
  )));
  // verilator lint_on TICKCOUNT
  a_clean_valid :
  assert property (ingest_cdcomp_sb.clean |-> ingest_cdcomp_sb.valid);

  // CONTROL OUTPUTS OF INVALID WORDS
  a_invalid_quiet :
  assert property (!ingest_cdcomp_sb.valid
                                     |-> ingest_ctrl_clips == '0 && !ingest_ctrl_sat && !ingest_ctrl_low_power);
  a_clips_bound :
  assert property (ingest_ctrl_clips <= 16'(NLANE * S));

  // LOSS OF SIGNAL
  a_los_rise :
  assert property ($rose(ingest_ctrl_los) |-> ingest_ctrl_low_power);
  a_los_fall :
  assert property ($fell(ingest_ctrl_los) |-> ingest_cdcomp_sb.valid && !ingest_ctrl_low_power);

  // NO UNKNOWNS
  a_known :
  assert property (!$isunknown(
      {ingest_cdcomp_sb, ingest_ctrl_los, ingest_ctrl_low_power, ingest_ctrl_clips, ingest_ctrl_sat}
  ));


  // COVER POINTS
  logic deskew_at_end;
  logic skew_clamped;

  always_comb begin
    deskew_at_end = 1'b0;
    skew_clamped  = 1'b0;
    for (int lane = 0; lane < NLANE; lane++) begin
      deskew_at_end |= ($signed(ctrl_all_cfg.deskew[lane]) == 5'sd8)
          || ($signed(ctrl_all_cfg.deskew[lane]) == -5'sd8);
      skew_clamped |= ($signed(ctrl_all_cfg.iq_skew[lane]) > 7'sd32)
          || ($signed(ctrl_all_cfg.iq_skew[lane]) < -7'sd32);
    end
  end

  c_los_entered :
  cover property ($rose(ingest_ctrl_los));
  c_los_left :
  cover property ($fell(ingest_ctrl_los));
  c_low_power_before_los :
  cover property (ingest_ctrl_low_power && !ingest_ctrl_los);
  c_clip_counted :
  cover property (ingest_ctrl_clips != '0);
  c_deskew_at_end :
  cover property (adc_ingest_sb.valid && deskew_at_end);
  c_skew_clamped :
  cover property (adc_ingest_sb.valid && skew_clamped);

endmodule

bind kd_ingest kd_ingest_checker u_kd_ingest_checker (.*);
