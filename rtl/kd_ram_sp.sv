// Single-port RAM wrapper with a behavioural model.
module kd_ram_sp #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ram_en,
  input  logic              ram_write,
  input  logic [ADDR_W-1:0] ram_addr,
  input  logic [WIDTH-1:0]  ram_wdata,
  output logic [WIDTH-1:0]  ram_rdata
);

  // BEHAVIOURAL MODEL
  // One-clock read latency, read data held when not enabled, no write mask, like the macros.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (ram_en) begin
      if (ram_write) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem[ram_addr];
      end
    end
  end

endmodule
