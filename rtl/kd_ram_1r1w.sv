// Register-file wrapper with one read and one write port, behavioural model.
module kd_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ram_write,
  input  logic [ADDR_W-1:0] ram_waddr,
  input  logic [WIDTH-1:0]  ram_wdata,
  input  logic              ram_read,
  input  logic [ADDR_W-1:0] ram_raddr,
  output logic [WIDTH-1:0]  ram_rdata
);

  // BEHAVIOURAL MODEL
  // One-clock read latency. A read of the address being written returns the old word.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (ram_write) begin
      mem[ram_waddr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      ram_rdata <= mem[ram_raddr];
    end
  end

endmodule
