// Bound assertions for kd_dgd.
module kd_dgd_checker
  import kd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    // The estimate itself is checked by the unit testbench.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_tap_t [    NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_dgd_taps,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       adapt_dgd_taps_load,
    input logic    [   DGD_W-1:0]                     dgd_ctrl_value
);

  // The schedule counter resets with the unit, and the same reset disables the assertions.
  /* verilator lint_off SYNCASYNCNET */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int RUN = 818;  // start to new value, from the kd_dgd note

  // RUN SCHEDULE
  // Rebuilt from the ports: a run starts when no run is in flight and a load arrives now or
  // arrived during the last run.
  int unsigned remaining;
  logic        pending;
  logic        run_start;
  logic        run_end;

  assign run_start = remaining == 0 && (adapt_dgd_taps_load || pending);
  assign run_end   = remaining == 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= 0;
      pending   <= 1'b0;
    end else begin
      pending <= !run_start && (pending || adapt_dgd_taps_load);
      if (run_start) begin
        remaining <= RUN - 1;
      end else if (remaining != 0) begin
        remaining <= remaining - 1;
      end
    end
  end

  a_value_known :
  assert property (!$isunknown(dgd_ctrl_value))
  else $error("kd_dgd: DGD value unknown");

  a_value_moves_at_run_end :
  assert property (dgd_ctrl_value != $past(dgd_ctrl_value) |-> $past(run_end))
  else $error("kd_dgd: DGD value changed outside the end of a run");

  a_load_served :
  assert property (adapt_dgd_taps_load |-> remaining != 0 || run_start)
  else $error("kd_dgd: a load in idle did not start a run");

  c_run_end :
  cover property (run_end && pending);
  c_value_moves :
  cover property (dgd_ctrl_value != $past(dgd_ctrl_value));

endmodule

bind kd_dgd kd_dgd_checker u_kd_dgd_checker (.*);
