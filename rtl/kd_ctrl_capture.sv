// Symbol capture buffer at the MIMO or CPR output.
module kd_ctrl_capture
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Triggers
    input logic regs_capture_start,
    input logic regs_capture_rearm,
    input logic frame_ctrl_lock_lost,

    // Tap points
    input logic                      pending_capture_at_cpr,
    input kd_sym_t [NPOL-1:0][P-1:0] mimo_ctrl_data,
    input logic                      mimo_ctrl_commit,
    input kd_sym_t [NPOL-1:0][P-1:0] cpr_ctrl_data,

    // APB read port
    input  logic                                 apb_capture_read,
    input  logic [$clog2(2*CAPTURE_SYMBOLS)-1:0] apb_capture_index,
    output logic [                         31:0] capture_apb_rdata,
    output logic                                 capture_apb_rdata_valid,

    // Status
    output logic capture_busy,
    output logic capture_done,
    output logic capture_armed,
    output logic capture_finished  // one-clock pulse in the clock after completion
);

  localparam int WORD_W = NPOL * P * $bits(kd_sym_t);
  localparam int ADDR_W = $clog2(CAPTURE_WORDS);
  localparam int LANE_W = $clog2(P);

  logic                        at_cpr_q;  // active CAPTURE_AT_CPR
  logic                        source_cpr_q;  // tap point of the running capture
  logic                        busy_q;
  logic                        busy_next;
  logic                        done_q;
  logic                        done_next;
  logic                        armed_q;
  logic                        armed_next;
  logic    [ADDR_W-1:0]        write_addr_q;
  logic                        read_valid_q;
  logic                        auto_start;
  logic                        start;
  logic                        last_write;
  logic                        finished_q;

  logic                        ram_en;
  logic    [ADDR_W-1:0]        ram_addr;
  logic    [WORD_W-1:0]        ram_wdata;
  logic    [WORD_W-1:0]        ram_rdata;
  kd_sym_t [  NPOL-1:0][P-1:0] ram_symbols;
  kd_sym_t                     read_symbol;
  logic    [LANE_W-1:0]        read_lane_q;  // symbol of the word being read out
  logic                        read_pol_q;

  // ACTIVE TAP POINT
  // The capture point switches with the marker at the MIMO output, like a unit active copy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_cpr_q <= CFG_RESET.capture_at_cpr;
    end else if (mimo_ctrl_commit) begin
      at_cpr_q <= pending_capture_at_cpr;
    end
  end

  // CONTROL
  // The loss-of-lock trigger is one-shot. It is spent when it fires, and every completed
  // capture disarms it until software rearms.
  assign auto_start = frame_ctrl_lock_lost && armed_q && !busy_q;
  assign start      = regs_capture_start || auto_start;
  assign last_write = busy_q && write_addr_q == ADDR_W'(CAPTURE_WORDS - 1);

  always_comb begin
    busy_next = busy_q;
    done_next = done_q;
    if (start) begin
      busy_next = 1'b1;
      done_next = 1'b0;
    end else if (last_write) begin
      busy_next = 1'b0;
      done_next = 1'b1;
    end

    if (regs_capture_rearm) begin
      armed_next = 1'b1;
    end else if (auto_start || (last_write && !start)) begin
      armed_next = 1'b0;
    end else begin
      armed_next = armed_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      armed_q      <= 1'b1;
      write_addr_q <= '0;
      source_cpr_q <= 1'b0;
      finished_q   <= 1'b0;
    end else begin
      busy_q     <= busy_next;
      done_q     <= done_next;
      armed_q    <= armed_next;
      finished_q <= last_write && !start;
      if (start) begin
        write_addr_q <= '0;
        source_cpr_q <= at_cpr_q;
      end else if (busy_q && !last_write) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
    end
  end

  assign capture_busy     = busy_q;
  assign capture_done     = done_q;
  assign capture_armed    = armed_q;
  assign capture_finished = finished_q;  // registered, so the start command does not pass through

  // BUFFER
  // The single port belongs to the capture while it runs, and to APB reads otherwise.
  assign ram_en           = busy_q || apb_capture_read;
  assign ram_addr         = busy_q ? write_addr_q : apb_capture_index[1+LANE_W+:ADDR_W];
  assign ram_wdata        = source_cpr_q ? cpr_ctrl_data : mimo_ctrl_data;

  kd_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(CAPTURE_WORDS)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_write(busy_q),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // APB READ
  // The symbol select is registered with the RAM address, so the wide read mux starts from flops
  // and not from PADDR through the decoder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_pol_q   <= 1'b0;
      read_lane_q  <= '0;
    end else begin
      read_valid_q <= apb_capture_read && !busy_q;
      if (apb_capture_read) begin
        read_pol_q  <= apb_capture_index[0];
        read_lane_q <= apb_capture_index[1+:LANE_W];
      end
    end
  end

  assign ram_symbols = ram_rdata;
  assign read_symbol = ram_symbols[read_pol_q][read_lane_q];

  always_comb begin
    capture_apb_rdata        = '0;
    capture_apb_rdata[SYM_W-1:0]  = read_symbol.re;
    capture_apb_rdata[16+:SYM_W]  = read_symbol.im;
  end

  assign capture_apb_rdata_valid = read_valid_q;

endmodule
