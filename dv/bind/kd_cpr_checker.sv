module kd_cpr_checker
  import kd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input kd_sb_t                             foe_cpr_sb,
    input logic                               frame_cpr_quadrant_valid,
    input kd_sym_t   [  NPOL-1:0][     P-1:0] cpr_demap_data,
    input kd_sb_t                             cpr_demap_sb,
    input kd_phase_t [  NPOL-1:0][NBLOCK-1:0] cpr_adapt_phase,
    input logic      [NBLOCK-1:0]             cpr_adapt_phase_valid,
    input logic      [       7:0]             cpr_ctrl_slips,
    input logic                               cpr_ctrl_sat
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  // The input history before reset is not part of any word, so depth checks wait for it to drain.
  localparam int SETTLE = CPR_DEPTH + 1;

  logic [5:0] cycles;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (cycles != 6'(SETTLE)) begin
      cycles <= cycles + 1'b1;
    end
  end

  assign settled = (cycles == 6'(SETTLE));

  // SIDEBAND DEPTH
  assert property (settled |-> cpr_demap_sb.valid == $past(foe_cpr_sb.valid, CPR_DEPTH))
  else $error("cpr: valid not delayed by %0d", CPR_DEPTH);

  assert property (settled |-> cpr_demap_sb.tag == $past(foe_cpr_sb.tag, CPR_DEPTH))
  else $error("cpr: tag not delayed by %0d", CPR_DEPTH);

  assert property (settled |-> cpr_demap_sb.commit == $past(foe_cpr_sb.commit, CPR_DEPTH))
  else $error("cpr: commit not delayed by %0d", CPR_DEPTH);

  assert property (settled |-> cpr_demap_sb.pos_valid == $past(
      foe_cpr_sb.pos_valid, CPR_DEPTH
  ) && cpr_demap_sb.pos == $past(
      foe_cpr_sb.pos, CPR_DEPTH
  ))
  else $error("cpr: position not delayed by %0d", CPR_DEPTH);

  // CLEAN RULE
  // Previous, own and next word, because the first and last windows reach into both.
  assert property (settled |-> cpr_demap_sb.clean == ($past(
      foe_cpr_sb.clean, CPR_DEPTH + 1
  ) && $past(
      foe_cpr_sb.clean, CPR_DEPTH
  ) && $past(
      foe_cpr_sb.clean, CPR_DEPTH - 1
  )))
  else $error("cpr: clean is not the AND of the three words");

  assert property (cpr_demap_sb.clean |-> cpr_demap_sb.valid)
  else $error("cpr: clean without valid");

  // EARLY ESTIMATES
  // Block b of the word that entered 16 clocks ago needs that word, the one before it for the
  // first block and the one after it for the last block.
  for (genvar block = 0; block < NBLOCK; block++) begin : g_early_valid
    assert property (settled |-> cpr_adapt_phase_valid[block] == ($past(
        foe_cpr_sb.clean, 16
    ) && (block != 0 || $past(
        foe_cpr_sb.clean, 17
    )) && (block != NBLOCK - 1 || $past(
        foe_cpr_sb.clean, 15
    ))))
    else $error("cpr: early valid of block %0d does not follow the clean rule", block);
  end

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar block = 0; block < NBLOCK; block++) begin : g_block
      assert property (cpr_adapt_phase_valid[block] |-> cpr_adapt_phase[pol][block][9:8] == 2'b00)
      else $error("cpr: early estimate outside the first quadrant");
    end
  end

  // KNOWN VALUES
  assert property (!$isunknown(cpr_demap_sb))
  else $error("cpr: unknown sideband");

  assert property (!$isunknown({cpr_adapt_phase_valid, cpr_ctrl_slips, cpr_ctrl_sat}))
  else $error("cpr: unknown control output");

  assert property (cpr_demap_sb.clean |-> !$isunknown(cpr_demap_data))
  else $error("cpr: unknown data in a clean word");

  assert property (cpr_adapt_phase_valid != '0 |-> !$isunknown(cpr_adapt_phase))
  else $error("cpr: unknown early estimate");

  // SLIPS
  // At most one correction per polarization, and none before the initial quadrant arrived.
  logic quadrant_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrant_seen <= 1'b0;
    end else if (frame_cpr_quadrant_valid) begin
      quadrant_seen <= 1'b1;
    end
  end

  assert property (cpr_ctrl_slips <= 8'(NPOL))
  else $error("cpr: more than one slip per polarization in a clock");

  assert property (cpr_ctrl_slips != '0 |-> quadrant_seen)
  else $error("cpr: slip corrected before the initial quadrant");

endmodule

bind kd_cpr kd_cpr_checker u_kd_cpr_checker (.*);
