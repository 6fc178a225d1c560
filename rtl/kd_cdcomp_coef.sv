// Quadratic-phase coefficient generator and the two coefficient banks.
module kd_cdcomp_coef
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
  import kd_cdcomp_table_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic signed     [CD_W-1:0] coef_cd,          // CD in use, stable from coef_start on
    input  logic                       coef_start,
    input  logic                       coef_read_bank,   // bank at the bin multiply
    output kd_cdcomp_coef_t [   N-1:0] coef_bank0_data,
    output kd_cdcomp_coef_t [   N-1:0] coef_bank1_data,
    output logic                       coef_write,
    output logic                       coef_write_bank
);

  // Lane l of fill c makes signed bin k = l - N/2 + 32c, whose phase is
  // cd * PHASE_PER_CD_BIN2 * k^2 mod 2**TURN_W.
  localparam longint HALF_N = longint'(N) / 2;

  function automatic longint lane_bin(input int lane);
    return longint'(lane) - HALF_N;
  endfunction

  localparam logic signed [TURN_W-1:0] BIAS_FIRST = TURN_W'(PHASE_PER_CD_BIN2 * 1024);
  localparam logic signed [TURN_W-1:0] BIAS_STEP = TURN_W'(PHASE_PER_CD_BIN2 * 2048);

  // CONTROL
  // The CD is registered before the phase multiplies, which then start from a local flop. The
  // lookup has a register of its own, so the writes trail the fill count by one clock.
  logic                     load_q;
  logic signed [  CD_W-1:0] cd_q;
  logic                     fill_active_q;
  logic        [FILL_W-1:0] fill_count_q;
  logic                     lane_valid_q;
  logic        [FILL_W-1:0] lane_fill_q;
  logic                     read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else begin
      load_q <= coef_start;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_start) begin
      cd_q <= coef_cd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_count_q  <= '0;
    end else if (load_q) begin
      fill_active_q <= 1'b1;
      fill_count_q  <= '0;
    end else if (fill_active_q) begin
      fill_active_q <= (32'(fill_count_q) != COEF_FILLS - 1);
      fill_count_q  <= fill_count_q + FILL_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      lane_fill_q  <= '0;
    end else begin
      lane_valid_q <= fill_active_q;
      lane_fill_q  <= fill_count_q;
    end
  end

  // PHASE ACCUMULATORS
  logic signed [TURN_W-1:0] bias_q;
  logic signed [TURN_W-1:0] bias_step_q;

  always_ff @(posedge clk) begin
    if (load_q) begin
      bias_q      <= TURN_W'(cd_q) * BIAS_FIRST;
      bias_step_q <= TURN_W'(cd_q) * BIAS_STEP;
    end else if (fill_active_q) begin
      bias_q <= bias_q + bias_step_q;
    end
  end

  kd_cdcomp_coef_t [COEF_LANES-1:0] lane_coef;

  for (genvar lane = 0; lane < COEF_LANES; lane++) begin : g_lane
    localparam longint BIN = lane_bin(lane);  // signed bin of the first fill
    localparam logic signed [TURN_W-1:0] PHASE_FIRST = TURN_W'(PHASE_PER_CD_BIN2 * BIN * BIN);
    localparam logic signed [TURN_W-1:0] PHASE_STEP = TURN_W'(PHASE_PER_CD_BIN2 * 64 * BIN);

    logic signed [TURN_W-1:0] phase_q;
    logic signed [TURN_W-1:0] step_q;

    // phase(c+1) = phase(c) + cd*C*64*k0 + cd*C*1024*(2c+1), all modulo one turn
    always_ff @(posedge clk) begin
      if (load_q) begin
        phase_q <= TURN_W'(cd_q) * PHASE_FIRST;
        step_q  <= TURN_W'(cd_q) * PHASE_STEP;
      end else if (fill_active_q) begin
        phase_q <= phase_q + step_q + bias_q;
      end
    end

    kd_cdcomp_coef_lookup u_lookup (
        .clk              (clk),
        .coef_lookup_phase(phase_q[TURN_W-1-:SINE_INDEX_W+1]),
        .lookup_coef_value(lane_coef[lane])
    );
  end

  // BANKS
  // Every entry is read in every clock, so the banks are registers and not a RAM. The write bank
  // follows the read bank of the clock before, which differs from it only in a flip clock, when
  // no fill writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else begin
      read_bank_q <= coef_read_bank;
    end
  end

  assign coef_write = lane_valid_q;
  assign coef_write_bank = ~read_bank_q;

  for (genvar bin = 0; bin < N; bin++) begin : g_bin
    localparam int FILL_POSITION = (bin + N / 2) % N;
    localparam int LANE = FILL_POSITION % COEF_LANES;
    localparam int FILL = FILL_POSITION / COEF_LANES;

    kd_cdcomp_bank u_bank (
        .clk                 (clk),
        .rst_n               (rst_n),
        .coef_bank_write     (lane_valid_q && (32'(lane_fill_q) == FILL)),
        .coef_bank_write_bank(coef_write_bank),
        .coef_bank_value     (lane_coef[LANE]),
        .bank_mult_coef0     (coef_bank0_data[bin]),
        .bank_mult_coef1     (coef_bank1_data[bin])
    );
  end

endmodule
