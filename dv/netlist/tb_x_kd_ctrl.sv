`timescale 1ps / 1ps
// Netlist of kd_ctrl started from X, taken through reset with idle inputs and then read over APB.
module tb_x_kd_ctrl;
  import kd_pkg::*;

  `include "kd_netlist_x.svh"

  // IDLE INPUTS
  logic                           psel = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic    [15:0]                 paddr = '0;
  logic    [31:0]                 pwdata = '0;
  logic    [ 3:0]                 pstrb = '0;
  logic    [ 2:0]                 pprot = '0;
  logic                           ingest_ctrl_los = 1'b0;
  logic                           ingest_ctrl_low_power = 1'b0;
  logic    [15:0]                 ingest_ctrl_clips = '0;
  logic                           ingest_ctrl_sat = 1'b0;
  logic    [CD_W-1:0]             cdcomp_ctrl_cd_in_use = '0;
  logic    [CD_W-1:0]             cdcomp_ctrl_scan_result = '0;
  logic                           cdcomp_ctrl_scan_busy = 1'b0;
  logic                           cdcomp_ctrl_scan_done = 1'b0;
  logic                           cdcomp_ctrl_sat = 1'b0;
  logic    [CLKCTL_W-1:0]         timing_ctrl_clkctl = '0;
  logic                           timing_ctrl_locked = 1'b0;
  logic                           timing_ctrl_sat = 1'b0;
  kd_sym_t [NPOL-1:0][P-1:0]      mimo_ctrl_data = '0;
  kd_sb_t                         mimo_ctrl_sb = '0;
  logic                           mimo_ctrl_sat = 1'b0;
  logic    [NCO_W-1:0]            foe_ctrl_inc = '0;
  logic                           foe_ctrl_sat = 1'b0;
  kd_sym_t [NPOL-1:0][P-1:0]      cpr_ctrl_data = '0;
  kd_sb_t                         cpr_ctrl_sb = '0;
  logic    [ 7:0]                 cpr_ctrl_slips = '0;
  logic                           cpr_ctrl_sat = 1'b0;
  logic                           frame_ctrl_locked = 1'b0;
  logic                           frame_ctrl_detected = 1'b0;
  logic                           frame_foe_coarse_valid = 1'b0;
  logic                           frame_ctrl_lock_lost = 1'b0;
  logic                           lock_ctrl_locked = 1'b0;
  logic                           lock_ctrl_gained = 1'b0;
  logic    [NPOL-1:0][SNR_W-1:0]  frame_ctrl_snr = '0;
  logic                           demap_ctrl_commit_done = 1'b0;
  kd_tap_t                        adapt_ctrl_tap_rdata = '0;
  logic                           adapt_ctrl_reinit = 1'b0;
  logic                           adapt_ctrl_sat = 1'b0;
  logic    [DGD_W-1:0]            dgd_ctrl_value = '0;

  // OUTPUTS
  wire                            pready;
  wire     [31:0]                 prdata;
  wire                            pslverr;
  wire                            irq;
  wire     [$bits(kd_cfg_t)-1:0]  ctrl_all_cfg;
  wire     [$bits(kd_seq_t)-1:0]  ctrl_all_seq;
  wire                            ctrl_ingest_commit;
  wire                            ctrl_lock_acquired;
  wire                            ctrl_adapt_tap_write;
  wire                            ctrl_adapt_tap_load;
  // verilator lint_off UNUSEDSIGNAL
  wire     [ 5:0]                 ctrl_adapt_tap_addr;  // follow PADDR and PWDATA, not checked
  wire     [$bits(kd_tap_t)-1:0]  ctrl_adapt_tap_wdata;
  // verilator lint_on UNUSEDSIGNAL

  // READS
  // Every register address of the map and the first tap. The capture window is left out,
  // because its RAM has no reset and may return X.
  localparam int READS = 47;
  localparam logic [16*READS-1:0] READ_ADDR = {
      16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0010, 16'h0014,
      16'h0100, 16'h0104, 16'h0108, 16'h010C, 16'h0110, 16'h0114, 16'h0118, 16'h011C, 16'h0120,
      16'h0124, 16'h0128, 16'h012C,
      16'h0200, 16'h0204, 16'h0208, 16'h020C, 16'h0210, 16'h0214, 16'h0218, 16'h021C,
      16'h0240, 16'h0244, 16'h0248, 16'h024C, 16'h0250, 16'h0254, 16'h0258,
      16'h0300, 16'h0304, 16'h0308, 16'h030C, 16'h0310,
      16'h0320, 16'h0324, 16'h0328, 16'h032C, 16'h0330, 16'h0334, 16'h0338, 16'h033C, 16'h1000
  };

  // A read that did not complete would leave PRDATA gated to zero and hide an unknown register,
  // so PREADY must be high in the access phase.
  task automatic exercise();
    for (int index = 0; index < READS; index++) begin
      @(negedge clk);
      psel  = 1'b1;
      paddr = READ_ADDR[16*index+:16];
      @(negedge clk);
      penable = 1'b1;
      #1;
      check_outputs($sformatf("read of 0x%h", paddr));
      if (pready !== 1'b1) begin
        errors++;
        $display("ERROR read of 0x%h: PREADY %b in the access phase", paddr, pready);
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  // CONTROL OUTPUTS
  // PRDATA is zero outside the access phase of a read, so it counts as control here. The tap
  // address and write data follow PADDR and PWDATA and mean nothing without the write strobe.
  task automatic check_outputs(input string phase);
    checks++;
    check_one(phase, "pready", 256'(pready));
    check_one(phase, "pslverr", 256'(pslverr));
    check_one(phase, "prdata", 256'(prdata));
    check_one(phase, "irq", 256'(irq));
    check_one(phase, "ctrl_all_cfg", 256'(ctrl_all_cfg));
    check_one(phase, "ctrl_all_seq", 256'(ctrl_all_seq));
    check_one(phase, "ctrl_ingest_commit", 256'(ctrl_ingest_commit));
    check_one(phase, "ctrl_lock_acquired", 256'(ctrl_lock_acquired));
    check_one(phase, "ctrl_adapt_tap_write", 256'(ctrl_adapt_tap_write));
    check_one(phase, "ctrl_adapt_tap_load", 256'(ctrl_adapt_tap_load));
  endtask

  kd_ctrl dut (.*);

endmodule
