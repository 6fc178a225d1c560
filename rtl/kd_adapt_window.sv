// Input window of the gradient block, held until the errors of its symbols arrive.
module kd_adapt_window
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  kd_smp_t [   NPOL-1:0][    T2-1:0]       timing_adapt_data,
    input  logic    [BLOCK_W-1:0]                   block_s0,
    output kd_smp_t [   NPOL-1:0][WINDOW-1:0]       window_s37
);

  localparam int DEPTH = 64;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int DISTANCE = STAGE_ERROR - 1;  // written in s0, read in s36
  localparam int EXTENDED = HISTORY + T2;
  localparam int RAM_W = NPOL * WINDOW * $bits(kd_smp_t);

  // PREVIOUS WORD TAIL
  kd_smp_t [NPOL-1:0][HISTORY-1:0] history_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      history_q[pol] <= timing_adapt_data[pol][T2-1-:HISTORY];
    end
  end

  // BLOCK WINDOW
  // Position e of the extended word is sample e - 21, so block b starts at 32b.
  kd_smp_t [NPOL-1:0][EXTENDED-1:0] extended;
  kd_smp_t [NPOL-1:0][  WINDOW-1:0] window_s0;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    assign extended[pol] = {timing_adapt_data[pol], history_q[pol]};

    for (genvar index = 0; index < WINDOW; index++) begin : g_sample
      kd_adapt_block_pick #(
          .WIDTH  ($bits(kd_smp_t)),
          .LENGTH (EXTENDED),
          .SPACING(2 * BLOCK),
          .FIRST  (index)
      ) u_pick (
          .source(extended[pol]),
          .block (block_s0),
          .picked(window_s0[pol][index])
      );
    end
  end

  // DELAY LINE
  logic [ADDR_W-1:0] write_addr_q;
  logic [ RAM_W-1:0] ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  kd_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(DEPTH)
  ) u_delay (
      .clk      (clk),
      .ram_write(1'b1),
      .ram_waddr(write_addr_q),
      .ram_wdata(window_s0),
      .ram_read (1'b1),
      .ram_raddr(write_addr_q - ADDR_W'(DISTANCE)),
      .ram_rdata(ram_rdata)
  );

  assign window_s37 = ram_rdata;

endmodule
