// Bound assertions for the soft demapper.
module kd_demap_checker
  import kd_pkg::*;
(
    // The checker takes every port of the unit and uses a few of them.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                clk,
    input logic                                                rst_n,
    input kd_sym_t [                    NPOL-1:0][      P-1:0] cpr_demap_data,
    input kd_sb_t                                              cpr_demap_sb,
    input kd_cfg_t                                             ctrl_all_cfg,
    input logic                                                frame_demap_swap,
    input logic                                                frame_demap_conj,
    input logic    [                    NPOL-1:0][SCALE_W-1:0] frame_demap_scale,
    input logic                                                frame_demap_locked,
    input logic                                                demap_out_tvalid,
    input logic    [NPOL*P*LLR_PER_SYM*LLR_W-1:0]              demap_out_tdata,
    input logic    [                     2*P+1:0]              demap_out_tuser,
    input logic                                                demap_ctrl_commit_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The settle counter resets with the unit, and the reset also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Cycles since reset, so that $past never reaches into the reset.
  logic [3:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 4'(DEMAP_DEPTH)) begin
      settled <= settled + 4'd1;
    end
  end

  logic full;
  assign full = settled == 4'(DEMAP_DEPTH);

  function automatic logic has_minus_32(input logic [NPOL*P*LLR_PER_SYM*LLR_W-1:0] data);
    for (int slot = 0; slot < NPOL * P * LLR_PER_SYM; slot++) begin
      if (data[slot*LLR_W+:LLR_W] == {1'b1, {(LLR_W - 1) {1'b0}}}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // SIDEBAND DEPTH
  a_valid_depth :
  assert property (full |-> demap_out_tvalid == $past(cpr_demap_sb.valid, DEMAP_DEPTH));
  a_tag_depth :
  assert property (full |-> demap_out_tuser[2*P+1] == $past(cpr_demap_sb.tag, DEMAP_DEPTH));
  a_commit_depth :
  assert property (full |-> demap_ctrl_commit_done == $past(cpr_demap_sb.commit, DEMAP_DEPTH));
  a_locked_depth :
  assert property (full |-> demap_out_tuser[2*P] == $past(frame_demap_locked, DEMAP_DEPTH));
  a_no_position :
  assert property (full && !$past(
      cpr_demap_sb.pos_valid, DEMAP_DEPTH
  ) |-> demap_out_tuser[2*P-1:0] == '0);

  // ERASURES
  a_erased :
  assert property (full && !$past(cpr_demap_sb.clean, DEMAP_DEPTH) |-> demap_out_tdata == '0);
  a_symmetric :
  assert property (!has_minus_32(demap_out_tdata));
  a_one_start :
  assert property ($countones(demap_out_tuser[P-1:0]) <= 1);

  // CONTROL OUTPUTS
  a_known :
  assert property (!$isunknown({demap_out_tvalid, demap_out_tuser, demap_ctrl_commit_done}));

endmodule

bind kd_demap kd_demap_checker u_kd_demap_checker (.*);
