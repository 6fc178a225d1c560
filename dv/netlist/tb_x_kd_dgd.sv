`timescale 1ps / 1ps
// Netlist of kd_dgd started from X, taken through reset with idle inputs and then one estimate.
module tb_x_kd_dgd;
  import kd_pkg::*;

  localparam int RUN_CLOCKS = 830;  // one estimate takes 818

  `include "kd_netlist_x.svh"

  kd_tap_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_dgd_taps = '0;
  logic                                   adapt_dgd_taps_load = 1'b0;
  logic    [NPOL-1:0][2:0]                frame_dgd_align = '0;
  wire     [   DGD_W-1:0]                 dgd_ctrl_value;

  // One run on the idle taps, which must end with a known value although the snapshot and the
  // arithmetic registers have no reset.
  task automatic exercise();
    @(negedge clk);
    adapt_dgd_taps_load = 1'b1;
    @(negedge clk);
    adapt_dgd_taps_load = 1'b0;
    repeat (RUN_CLOCKS) @(posedge clk);
  endtask

  // CONTROL OUTPUTS
  // The register value is reset and reads 0 until the first run ends.
  task automatic check_outputs(input string phase);
    checks++;
    if ($isunknown(dgd_ctrl_value)) begin
      errors++;
      $display("ERROR %s: dgd_ctrl_value %b", phase, dgd_ctrl_value);
    end
  endtask

  kd_dgd dut (.*);

endmodule
