// Symbol errors of the gradient block for the CMA, RDE, pilot and decision-directed modes.
module kd_adapt_error
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  kd_sym_t        [   NPOL-1:0][BLOCK-1:0]   symbol_s10,
    input  kd_adapt_mode_e                            mode_s10,
    input  logic                                      qam16_s10,
    input  kd_known_t      [   NPOL-1:0][BLOCK-1:0]   known_s11,
    input  logic           [  NCO_W-1:0]              foe_adapt_phase,
    input  logic signed    [  NCO_W-1:0]              foe_adapt_inc,
    input  logic           [BLOCK_W-1:0]              block_s15,
    input  kd_phase_t      [   NPOL-1:0]              block_phase_s31,
    output kd_err_t        [   NPOL-1:0][BLOCK-1:0]   error_s37
);

  localparam int SYMBOL_DEPTH = 32;
  localparam int SYMBOL_ADDR_W = $clog2(SYMBOL_DEPTH);
  localparam int SYMBOL_DISTANCE = STAGE_CPR - 11;  // written in s10, read in s30
  localparam int SYMBOL_RAM_W = NPOL * BLOCK * $bits(kd_sym_t);

  typedef struct packed {
    kd_adapt_mode_e mode;
    logic qam16;
  } word_mode_t;

  // WORD MODE
  word_mode_t [STAGE_ERROR-1:11] word_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_mode_q <= '0;  // CMA, QPSK
    end else begin
      word_mode_q[11] <= '{mode: mode_s10, qam16: qam16_s10};
      for (int stage = 12; stage < STAGE_ERROR; stage++) begin
        word_mode_q[stage] <= word_mode_q[stage-1];
      end
    end
  end

  // The symbol slices take the known symbols on from stage 34.
  kd_known_t [33:12][NPOL-1:0][BLOCK-1:0] known_q;

  always_ff @(posedge clk) begin
    known_q[12] <= known_s11;
    for (int stage = 13; stage <= 33; stage++) begin
      known_q[stage] <= known_q[stage-1];
    end
  end

  // SYMBOL DELAY LINE
  logic [SYMBOL_ADDR_W-1:0] symbol_addr_q;
  kd_sym_t [NPOL-1:0][BLOCK-1:0] symbol_s31;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_addr_q <= '0;
    end else begin
      symbol_addr_q <= symbol_addr_q + 1'b1;
    end
  end

  kd_ram_1r1w #(
      .WIDTH(SYMBOL_RAM_W),
      .DEPTH(SYMBOL_DEPTH)
  ) u_symbol_delay (
      .clk      (clk),
      .ram_write(1'b1),
      .ram_waddr(symbol_addr_q),
      .ram_wdata(symbol_s10),
      .ram_read (1'b1),
      .ram_raddr(symbol_addr_q - SYMBOL_ADDR_W'(SYMBOL_DISTANCE)),
      .ram_rdata(symbol_s31)
  );

  // LANE PHASE INDEX
  // Lane j of the word is turned by phi0 + j * inc in kd_foe; j = 16b + l here.
  logic [NCO_W-1:0] base_phase_s16;
  logic [BLOCK-1:0][INDEX_W-1:0] lane_index_s31;

  always_ff @(posedge clk) begin
    base_phase_s16 <= foe_adapt_phase + NCO_W'(BLOCK * int'(block_s15)) * foe_adapt_inc
        + NCO_W'(8192);
  end

  for (genvar lane = 0; lane < BLOCK; lane++) begin : g_phase
    kd_adapt_error_phase #(
        .LANE(lane)
    ) u_phase (
        .clk           (clk),
        .foe_adapt_inc (foe_adapt_inc),
        .base_phase_s16(base_phase_s16),
        .lane_index_s31(lane_index_s31[lane])
    );
  end

  // SYMBOL SLICES
  // The known-symbol terms leave every slice in stage 34, and the quarter turn from their
  // sums comes back in stage 36.
  logic signed [PILOT_TERM_W-1:0] term_u_s34[NPOL][BLOCK];
  logic signed [PILOT_TERM_W-1:0] term_v_s34[NPOL][BLOCK];
  logic [NPOL-1:0][1:0] pilot_turn_s36;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar lane = 0; lane < BLOCK; lane++) begin : g_lane
      kd_adapt_error_symbol u_symbol (
          .clk            (clk),
          .lane_index_s31 (lane_index_s31[lane]),
          .block_phase_s31(block_phase_s31[pol]),
          .symbol_s31     (symbol_s31[pol][lane]),
          .mode_s33       (word_mode_q[33].mode),
          .qam16_s33      (word_mode_q[33].qam16),
          .mode_s34       (word_mode_q[34].mode),
          .qam16_s34      (word_mode_q[34].qam16),
          .mode_s36       (word_mode_q[36].mode),
          .known_s33      (known_q[33][pol][lane]),
          .pilot_turn_s36 (pilot_turn_s36[pol]),
          .term_u_s34     (term_u_s34[pol][lane]),
          .term_v_s34     (term_v_s34[pol][lane]),
          .error_s37      (error_s37[pol][lane])
      );
    end

    kd_adapt_error_pilot u_pilot (
        .clk           (clk),
        .term_u_s34    (term_u_s34[pol]),
        .term_v_s34    (term_v_s34[pol]),
        .pilot_s35     (word_mode_q[35].mode == ADAPT_PILOT),
        .pilot_turn_s36(pilot_turn_s36[pol])
    );
  end

endmodule
