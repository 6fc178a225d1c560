// Quadratic-phase coefficient generator and the two coefficient banks.
module kd_cdcomp_coef
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
  import kd_cdcomp_table_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic signed     [CD_W-1:0] coef_cd,         // CD in use, stable from coef_start on
    input  logic                       coef_start,
    input  logic                       coef_flip,       // marker block at the bin multiply
    output kd_cdcomp_coef_t [   N-1:0] coef_data,
    output logic                       coef_read_bank,
    output logic                       coef_write,
    output logic                       coef_write_bank
);

  localparam kd_cdcomp_coef_t COEF_ONE = '{re: COEF_W'(1 << COEF_FRAC), im: '0};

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
  // lookup writes the banks without a register of its own, so a set still takes the same clocks.
  logic                     load_q;
  logic signed [  CD_W-1:0] cd_q;
  logic                     fill_active_q;
  logic        [FILL_W-1:0] fill_count_q;
  logic                     read_bank_q;
  logic                     read_bank;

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

    logic signed     [      TURN_W-1:0] phase_q;
    logic signed     [      TURN_W-1:0] step_q;
    logic            [  SINE_INDEX_W:0] phase_top;
    logic            [SINE_INDEX_W-1:0] sine_index;
    logic            [             8:0] sine_cell;
    logic            [      COEF_W-1:0] sine_near;
    logic            [      COEF_W-1:0] sine_far;
    kd_cdcomp_coef_t                    coef;

    // phase(c+1) = phase(c) + cd*C*64*k0 + cd*C*1024*(2c+1), all modulo one turn
    always_ff @(posedge clk) begin
      if (load_q) begin
        phase_q <= TURN_W'(cd_q) * PHASE_FIRST;
        step_q  <= TURN_W'(cd_q) * PHASE_STEP;
      end else if (fill_active_q) begin
        phase_q <= phase_q + step_q + bias_q;
      end
    end

    // Quarter-wave lookup of the phase rounded to 1/1024 turn, H = cos - j sin
    assign phase_top  = phase_q[TURN_W-1-:SINE_INDEX_W+1];
    assign sine_index = SINE_INDEX_W'((phase_top + 1'b1) >> 1);
    assign sine_cell  = {1'b0, sine_index[7:0]};
    assign sine_near  = COEF_W'(sine_quarter(sine_cell));
    assign sine_far   = COEF_W'(sine_quarter(9'd256 - sine_cell));

    always_comb begin
      case (sine_index[9:8])
        2'd0: begin
          coef.re = sine_far;
          coef.im = -sine_near;
        end
        2'd1: begin
          coef.re = -sine_near;
          coef.im = -sine_far;
        end
        2'd2: begin
          coef.re = -sine_far;
          coef.im = sine_near;
        end
        default: begin
          coef.re = sine_near;
          coef.im = sine_far;
        end
      endcase
    end

    assign lane_coef[lane] = coef;
  end

  // BANKS
  // Every entry is read in every clock, so the banks are registers and not a RAM. Bank 0 resets to
  // the CD = 0 set, which matches the reset value of the CD register, and bank 1 is always
  // written before its first use.
  assign coef_write = fill_active_q;
  assign coef_write_bank = ~read_bank_q;

  for (genvar bin = 0; bin < N; bin++) begin : g_bin
    localparam int FILL_POSITION = (bin + N / 2) % N;
    localparam int LANE = FILL_POSITION % COEF_LANES;
    localparam int FILL = FILL_POSITION / COEF_LANES;

    logic            write_here;
    kd_cdcomp_coef_t bank0_q;
    kd_cdcomp_coef_t bank1_q;

    assign write_here = fill_active_q && (32'(fill_count_q) == FILL);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank0_q <= COEF_ONE;
      end else if (write_here && !coef_write_bank) begin
        bank0_q <= lane_coef[LANE];
      end
    end

    always_ff @(posedge clk) begin
      if (write_here && coef_write_bank) begin
        bank1_q <= lane_coef[LANE];
      end
    end

    assign coef_data[bin] = read_bank ? bank1_q : bank0_q;
  end

  // BANK SELECT
  assign read_bank = read_bank_q ^ coef_flip;
  assign coef_read_bank = read_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else begin
      read_bank_q <= read_bank;
    end
  end

endmodule
