// Cubic Lagrange weights of the fine-phase interpolator, evaluated once per clock.
module kd_timing_weights #(
    parameter int WEIGHT_W = 12,
    parameter int PHASE_W  = 12
) (
    input logic clk,
    input logic rst_n,
    input logic signed [PHASE_W-1:0] weights_phase,  // 2**-10 of a T/2 sample, -512..512
    output logic [3:0][WEIGHT_W-1:0] weights_out,
    output logic weights_out_back
);

  localparam int ONE = 1024;
  localparam int FRAC = 10;
  localparam int T_W = FRAC + 1;
  localparam int NUM_W = 16;
  localparam int SIXTH = 10923;  // 2**16 / 6
  localparam int PROD_W = NUM_W + 16;
  localparam int STAGES = 7;

  typedef struct packed {
    logic [T_W-1:0] t;
    logic [T_W-1:0] t2;
    logic [T_W-1:0] t3;
  } powers_t;

  // W1 POSITION IN THE STENCIL
  // A negative phase uses the stencil one sample earlier, so t always lies in 0..1.
  logic    [STAGES-1:0] weights_back;
  powers_t              weights_pow_w1;
  powers_t              weights_pow_w2;
  powers_t              weights_pow_w3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_back <= '0;
    end else begin
      weights_back <= {weights_back[STAGES-2:0], weights_phase[PHASE_W-1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_pow_w1 <= '0;
      weights_pow_w2 <= '0;
      weights_pow_w3 <= '0;
    end else begin
      weights_pow_w1 <= '0;
      weights_pow_w1.t  <= weights_phase[PHASE_W-1] ? T_W'(weights_phase + PHASE_W'(ONE))
                                                    : T_W'(weights_phase);

      // W2 SQUARE
      weights_pow_w2 <= weights_pow_w1;
      weights_pow_w2.t2 <= T_W'((2 * T_W)'(weights_pow_w1.t) * (2 * T_W)'(weights_pow_w1.t)
          + (2 * T_W)'(ONE / 2) >> FRAC);

      // W3 CUBE
      weights_pow_w3 <= weights_pow_w2;
      weights_pow_w3.t3 <= T_W'((2 * T_W)'(weights_pow_w2.t2) * (2 * T_W)'(weights_pow_w2.t)
          + (2 * T_W)'(ONE / 2) >> FRAC);
    end
  end

  // W4 NUMERATORS, SIX TIMES THE WEIGHTS OF TAPS -1, +1, +2
  logic        [      2:0][NUM_W-1:0] weights_num_w4;
  logic signed [NUM_W-1:0]            weights_t;
  logic signed [NUM_W-1:0]            weights_t2;
  logic signed [NUM_W-1:0]            weights_t3;

  assign weights_t  = NUM_W'(weights_pow_w3.t);
  assign weights_t2 = NUM_W'(weights_pow_w3.t2);
  assign weights_t3 = NUM_W'(weights_pow_w3.t3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_num_w4 <= '0;
    end else begin
      weights_num_w4[0] <= -weights_t3 + 3 * weights_t2 - 2 * weights_t;
      weights_num_w4[1] <= 3 * (-weights_t3 + weights_t2 + 2 * weights_t);
      weights_num_w4[2] <= weights_t3 - weights_t;
    end
  end

  // W5 DIVIDE BY SIX
  logic [2:0][PROD_W-1:0] weights_prod_w5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_prod_w5 <= '0;
    end else begin
      for (int tap = 0; tap < 3; tap++) begin
        weights_prod_w5[tap] <= PROD_W'($signed(weights_num_w4[tap])) * PROD_W'(SIXTH);
      end
    end
  end

  // W6 ROUND
  logic [2:0][WEIGHT_W-1:0] weights_side_w6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_side_w6 <= '0;
    end else begin
      for (int tap = 0; tap < 3; tap++) begin
        weights_side_w6[tap] <=
            WEIGHT_W'(($signed(weights_prod_w5[tap]) + PROD_W'(1 << 15)) >>> 16);
      end
    end
  end

  // W7 CENTRE TAP
  // The centre takes the rest, so the weights always sum to exactly one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_out <= {WEIGHT_W'(0), WEIGHT_W'(0), WEIGHT_W'(ONE), WEIGHT_W'(0)};
    end else begin
      weights_out[0] <= weights_side_w6[0];
      weights_out[1] <= WEIGHT_W'(ONE) - weights_side_w6[0] - weights_side_w6[1] - weights_side_w6[2];
      weights_out[2] <= weights_side_w6[1];
      weights_out[3] <= weights_side_w6[2];
    end
  end

  assign weights_out_back = weights_back[STAGES-1];

endmodule
