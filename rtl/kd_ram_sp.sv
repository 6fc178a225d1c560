// Single-port RAM wrapper, behavioural model or ASAP7 RAM macros.
module kd_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_en,
    input  logic              ram_write,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

`ifdef KD_RAM_MACROS
  // Arrays up to the layout flow's 4,096-bit limit stay in flops, where no macro is wasted.
  localparam bit MACRO_BODY = WIDTH * DEPTH > 4096;
`else
  localparam bit MACRO_BODY = 1'b0;
`endif

  if (MACRO_BODY) begin : g_macro
`ifdef KD_RAM_MACROS
    // MACRO TILES
    // fakeram7_256x256, tiled in width and depth. The macros have no simulation model, so this
    // body is built only by the layout flow.
    localparam int MACRO_DEPTH = 256;
    localparam int MACRO_ADDR_W = 8;
    localparam int MACRO_W = 256;
    localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

    logic [ROW_W+MACRO_ADDR_W-1:0]                           addr_wide;
    logic [             ROW_W-1:0]                           read_row_q;  // row on rd_out
    logic [           COLUMNS-1:0][MACRO_W-1:0]              wdata_tiles;
    logic [              ROWS-1:0][COLUMNS-1:0][MACRO_W-1:0] rdata_tiles;

    assign addr_wide   = (ROW_W + MACRO_ADDR_W)'(ram_addr);
    assign wdata_tiles = (COLUMNS * MACRO_W)'(ram_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ram_en && addr_wide[MACRO_ADDR_W+:ROW_W] == ROW_W'(row)),
            .we_in  (ram_write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (wdata_tiles[column]),
            .rd_out (rdata_tiles[row][column])
        );
      end
    end

    // READ DATA
    // The macros do not promise to hold rd_out after a write or an idle clock, so read data
    // is valid only in the clock after a read, which is how every user takes it.
    always_ff @(posedge clk) begin
      if (ram_en && !ram_write) begin
        read_row_q <= addr_wide[MACRO_ADDR_W+:ROW_W];
      end
    end

    assign ram_rdata = WIDTH'(rdata_tiles[read_row_q]);
`endif
  end else begin : g_model
    // BEHAVIOURAL MODEL
    // One-clock read latency and no write mask, like the macros. Read data is held when not
    // enabled, which the macro body does not do.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en) begin
        if (ram_write) begin
          mem[ram_addr] <= ram_wdata;
        end else begin
          ram_rdata <= mem[ram_addr];
        end
      end
    end
  end

endmodule
