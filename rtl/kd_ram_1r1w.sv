// Register-file wrapper with one read and one write port, behavioural model or ASAP7 macros.
module kd_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_write,
    input  logic [ADDR_W-1:0] ram_waddr,
    input  logic [ WIDTH-1:0] ram_wdata,
    input  logic              ram_read,
    input  logic [ADDR_W-1:0] ram_raddr,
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
    // fakeregfile_64x64, tiled in width and depth, with the write mask tied high. The macros
    // have no simulation model, so this body is built only by the layout flow.
    localparam int MACRO_DEPTH = 64;
    localparam int MACRO_ADDR_W = 6;
    localparam int MACRO_W = 64;
    localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

    logic [ROW_W+MACRO_ADDR_W-1:0]                           write_wide;
    logic [ROW_W+MACRO_ADDR_W-1:0]                           read_wide;
    logic [             ROW_W-1:0]                           read_row_q;  // row on rdata_out
    logic [           COLUMNS-1:0][MACRO_W-1:0]              wdata_tiles;
    logic [              ROWS-1:0][COLUMNS-1:0][MACRO_W-1:0] rdata_tiles;

    assign write_wide  = (ROW_W + MACRO_ADDR_W)'(ram_waddr);
    assign read_wide   = (ROW_W + MACRO_ADDR_W)'(ram_raddr);
    assign wdata_tiles = (COLUMNS * MACRO_W)'(ram_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (ram_write && write_wide[MACRO_ADDR_W+:ROW_W] == ROW_W'(row)),
            .waddr_in (write_wide[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_tiles[column]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (ram_read && read_wide[MACRO_ADDR_W+:ROW_W] == ROW_W'(row)),
            .raddr_in (read_wide[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata_tiles[row][column])
        );
      end
    end

    // READ DATA
    // The macros do not promise to hold rdata_out after an idle clock, or to return the old
    // word when one address is read and written together. Every user reads each clock at a
    // fixed distance behind the write.
    always_ff @(posedge clk) begin
      if (ram_read) begin
        read_row_q <= read_wide[MACRO_ADDR_W+:ROW_W];
      end
    end

    assign ram_rdata = WIDTH'(rdata_tiles[read_row_q]);
`endif
  end else begin : g_model
    // BEHAVIOURAL MODEL
    // One-clock read latency. A read of the address being written returns the old word.
    logic [WIDTH-1:0] mem[DEPTH];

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
  end

endmodule
