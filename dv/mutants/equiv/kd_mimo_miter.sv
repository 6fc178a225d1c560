// The unit beside its mutant copy, with the sideband compared after a first-clock reset.
module kd_mimo_miter
  import kd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input kd_smp_t [    NPOL-1:0][  T2-1:0]           timing_mimo_data,
    input kd_sb_t                                     timing_mimo_sb,
    input kd_cfg_t                                    ctrl_all_cfg,
    input kd_tap_t [    NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    input logic                                       adapt_mimo_taps_load,
    input logic    [SF_POS_W-1:0]                     frame_mimo_pos,
    input logic                                       frame_mimo_pos_valid,
    input logic    [    NPOL-1:0][     2:0]           frame_mimo_align
);

  kd_sym_t [NPOL-1:0][P-1:0] gold_data;
  kd_sym_t [NPOL-1:0][P-1:0] mutant_data;
  kd_sb_t                    gold_sb;
  kd_sb_t                    mutant_sb;
  logic                      gold_sat;
  logic                      mutant_sat;
  logic                      started_q = 1'b0;

  kd_mimo u_gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timing_mimo_data    (timing_mimo_data),
      .timing_mimo_sb      (timing_mimo_sb),
      .ctrl_all_cfg        (ctrl_all_cfg),
      .adapt_mimo_taps     (adapt_mimo_taps),
      .adapt_mimo_taps_load(adapt_mimo_taps_load),
      .frame_mimo_pos      (frame_mimo_pos),
      .frame_mimo_pos_valid(frame_mimo_pos_valid),
      .frame_mimo_align    (frame_mimo_align),
      .mimo_foe_data       (gold_data),
      .mimo_foe_sb         (gold_sb),
      .mimo_ctrl_sat       (gold_sat)
  );

  kd_mimo_mutant u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timing_mimo_data    (timing_mimo_data),
      .timing_mimo_sb      (timing_mimo_sb),
      .ctrl_all_cfg        (ctrl_all_cfg),
      .adapt_mimo_taps     (adapt_mimo_taps),
      .adapt_mimo_taps_load(adapt_mimo_taps_load),
      .frame_mimo_pos      (frame_mimo_pos),
      .frame_mimo_pos_valid(frame_mimo_pos_valid),
      .frame_mimo_align    (frame_mimo_align),
      .mimo_foe_data       (mutant_data),
      .mimo_foe_sb         (mutant_sb),
      .mimo_ctrl_sat       (mutant_sat)
  );

  // FIRST-CLOCK RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // SIDEBAND
  // The sample, symbol and aligner slices are cut to free values in each copy, so only the
  // sideband is compared.
  always_comb begin
    if (started_q) assert (gold_sb == mutant_sb);
  end

endmodule
