// APB REQUESTER

localparam int APB_TIMEOUT = 64;

int apb_transfers;
int apb_last_wait_states;

// Called right after a clock edge. Drives with nonblocking assignments and samples PREADY,
// PRDATA and PSLVERR at the edges, so it never races the design's own registers.
task automatic apb_transfer(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input logic [2:0] prot,
                            output logic [31:0] rdata, output logic error);
  int waits;

  // setup
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= write;
  paddr   <= addr;
  pwdata  <= write ? wdata : 32'h0;
  pstrb   <= write ? strb : 4'h0;
  pprot   <= prot;
  @(posedge clk);

  // access
  penable <= 1'b1;
  waits = 0;
  @(posedge clk);
  while (!pready) begin
    waits++;
    if (waits > APB_TIMEOUT) begin
      tb_error($sformatf(
               "APB %s at 0x%04h: no PREADY after %0d clocks",
               write ? "write" : "read",
               addr,
               APB_TIMEOUT
               ));
      break;
    end
    @(posedge clk);
  end
  rdata = prdata;
  error = pslverr;
  apb_last_wait_states = waits;
  apb_transfers++;

  psel    <= 1'b0;
  penable <= 1'b0;
  pwrite  <= 1'b0;
endtask

// Starts in the clock after the call. Returns PSLVERR.
task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, output logic error,
                         input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b000);
  logic [31:0] unused;
  @(posedge clk);
  apb_transfer(1'b1, addr, data, strb, prot, unused, error);
endtask

task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic error);
  @(posedge clk);
  apb_transfer(1'b0, addr, 32'h0, 4'h0, 3'b000, data, error);
endtask

// Variants that expect a clean completion
task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
  logic error;
  apb_write(addr, data, error);
  if (error) tb_error($sformatf("unexpected PSLVERR on write of 0x%08h to 0x%04h", data, addr));
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  logic error;
  apb_read(addr, data, error);
  if (error) tb_error($sformatf("unexpected PSLVERR on read of 0x%04h", addr));
endtask

task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = 32'hFFFF_FFFF, input string name = "");
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_error($sformatf(
             "%s (0x%04h) read 0x%08h, expected 0x%08h under mask 0x%08h",
             name,
             addr,
             data,
             expected,
             mask
             ));
endtask

task automatic reg_expect_error(input logic write, input logic [15:0] addr,
                                input logic [31:0] data = 32'h0, input logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  logic error;
  if (write) apb_write(addr, data, error, strb);
  else apb_read(addr, rdata, error);
  if (!error)
    tb_error(
        $sformatf(
        "%s of 0x%04h (strobe %h) completed without PSLVERR", write ? "write" : "read", addr, strb
        ));
  if (!write && rdata !== '0)
    tb_error($sformatf("read of 0x%04h returned 0x%08h with PSLVERR", addr, rdata));
endtask
