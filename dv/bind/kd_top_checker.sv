// Port-level rules of kd_top: reset behaviour, APB4, the output stream and the tag path.
module kd_top_checker
  import kd_pkg::*;
#(
    parameter int RESET_SYNC_CLOCKS = 2,
    parameter int APB_MAX_WAIT = 16
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       adc_valid,
    input logic                                       adc_tag,
    // The checker mirrors every port of kd_top, and the sample lanes carry no rule here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_adc_t     [                       S-1:0] adc_xi,
    input kd_adc_t     [                       S-1:0] adc_xq,
    input kd_adc_t     [                       S-1:0] adc_yi,
    input kd_adc_t     [                       S-1:0] adc_yq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [                CLKCTL_W-1:0] clkctl_word,
    input logic                                       m_axis_tvalid,
    input logic        [NPOL*P*LLR_PER_SYM*LLR_W-1:0] m_axis_tdata,
    input logic        [                     2*P+1:0] m_axis_tuser,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    input logic        [                        15:0] paddr,
    input logic        [                        31:0] pwdata,
    input logic        [                         3:0] pstrb,
    input logic        [                         2:0] pprot,
    input logic                                       pready,
    input logic        [                        31:0] prdata,
    input logic                                       pslverr,
    input logic                                       irq
);

  localparam int LOCK_BIT = 2 * P;
  localparam int TAG_BIT = 2 * P + 1;
  localparam int RUN_MAX = 1023;

  // RESET HISTORY
  // Nothing is checked before the first reset, so a power-up state stays out of the checks.
  logic seen_reset = 1'b0;
  int high_run = 0;  // clocks with rst_n high before the current one
  logic accepted;  // the ADC word of this clock is taken by the design
  logic settled;  // no reset within one latency

  logic [LATENCY-1:0] tag_history;  // bit i: accepted tag i + 1 clocks before
  logic [LATENCY-1:0] valid_history;

  assign accepted = rst_n && high_run >= RESET_SYNC_CLOCKS;
  assign settled  = seen_reset && rst_n && high_run > LATENCY + RESET_SYNC_CLOCKS;

  always @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
    if (!rst_n) high_run <= 0;
    else if (high_run < RUN_MAX) high_run <= high_run + 1;
    tag_history   <= {tag_history[LATENCY-2:0], adc_tag && accepted};
    valid_history <= {valid_history[LATENCY-2:0], adc_valid};
  end

  function automatic logic llr_minimum_present(input logic [NPOL*P*LLR_PER_SYM*LLR_W-1:0] data);
    for (int slot = 0; slot < NPOL * P * LLR_PER_SYM; slot++)
    if (data[slot*LLR_W+:LLR_W] == {1'b1, {(LLR_W - 1) {1'b0}}}) return 1'b1;
    return 1'b0;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !seen_reset);

  // IN RESET
  a_reset_outputs :
  assert property (disable iff (!seen_reset)
    !rst_n |-> !m_axis_tvalid && m_axis_tuser == '0 && clkctl_word == '0 && !pready && !irq)
  else $error("outputs not idle in reset");

  // NO UNKNOWNS
  a_outputs_known :
  assert property (!$isunknown({m_axis_tvalid, m_axis_tuser, clkctl_word, irq, pready, pslverr}))
  else $error("unknown output after reset");

  a_tdata_known :
  assert property (m_axis_tvalid |-> !$isunknown(m_axis_tdata))
  else $error("unknown TDATA on a valid beat");

  // APB REQUESTER
  a_apb_enable_needs_select :
  assert property (penable |-> psel)
  else $error("PENABLE without PSEL");

  a_apb_setup_first :
  assert property ($rose(psel) |-> !penable)
  else $error("transfer starts without a setup phase");

  a_apb_access_follows_setup :
  assert property (psel && !penable |=> psel && penable)
  else $error("setup phase not followed by access");

  a_apb_stable_in_wait :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else $error("APB request changed during wait states");

  // APB COMPLETER
  a_apb_completes :
  assert property (psel && penable |-> ##[0:APB_MAX_WAIT] pready)
  else $error("APB transfer not completed within %0d clocks", APB_MAX_WAIT);

  a_apb_response_known :
  assert property (psel && penable && pready |-> !$isunknown(pslverr))
  else $error("unknown PSLVERR at completion");

  a_apb_read_data_known :
  assert property (psel && penable && pready && !pwrite |-> !$isunknown(prdata))
  else $error("unknown PRDATA at read completion");

  // STREAM
  a_one_superframe_start :
  assert property (m_axis_tvalid |-> $onehot0(m_axis_tuser[P-1:0]))
  else $error("more than one superframe start in a beat");

  a_start_is_known :
  assert property (m_axis_tvalid && m_axis_tuser[LOCK_BIT] |->
                   (m_axis_tuser[P-1:0] & ~m_axis_tuser[2*P-1:P]) == '0)
  else $error("superframe start on a lane not flagged known");

  a_no_llr_minimum :
  assert property (m_axis_tvalid |-> !llr_minimum_present(m_axis_tdata))
  else $error("LLR -32 on the stream");

  // TAG AND VALID PATH
  a_tag_latency :
  assert property (adc_tag && accepted |-> ##LATENCY m_axis_tuser[TAG_BIT])
  else $error("tag did not come out after %0d clocks", LATENCY);

  a_tag_origin :
  assert property (m_axis_tuser[TAG_BIT] |-> tag_history[LATENCY-1])
  else $error("tag out without a tag in %0d clocks earlier", LATENCY);

  a_valid_follows_input :
  assert property (settled |-> m_axis_tvalid == valid_history[LATENCY-1])
  else $error("TVALID differs from adc_valid %0d clocks earlier", LATENCY);

  // COVER
  c_tag_out :
  cover property (m_axis_tuser[TAG_BIT]);
  c_locked :
  cover property (m_axis_tvalid && m_axis_tuser[LOCK_BIT]);
  c_superframe_start :
  cover property (m_axis_tvalid && m_axis_tuser[LOCK_BIT] && |m_axis_tuser[P-1:0]);
  c_invalid_beat_locked :
  cover property (!m_axis_tvalid && m_axis_tuser[LOCK_BIT]);
  c_apb_wait :
  cover property (psel && penable && !pready);
  c_apb_error :
  cover property (psel && penable && pready && pslverr);
  c_tag_on_invalid :
  cover property (adc_tag && !adc_valid && accepted);

endmodule

bind kd_top kd_top_checker u_kd_top_checker (.*);
