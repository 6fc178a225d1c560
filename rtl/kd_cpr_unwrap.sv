// Quadrant unwrap of one polarization's block phases, carried from batch to batch.
module kd_cpr_unwrap
  import kd_pkg::*;
  import kd_cpr_pkg::*;
#(
    parameter int BLOCKS = NBLOCK
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  kd_cpr_raw_t [    BLOCKS-1:0] unwrap_raw_s15,
    input  logic                         unwrap_hold_s15,
    input  logic        [QUADRANT_W-1:0] unwrap_quadrant,
    input  logic                         unwrap_quadrant_valid,
    output kd_phase_t   [    BLOCKS-1:0] unwrap_phase_s18
);

  localparam logic signed [RAW_W:0] HALF_TURN = (RAW_W + 1)'(1 << (RAW_W - 1));  // pi/4

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  // JUMPS
  // A step of more than pi/4 between neighbouring blocks is taken as a wrap of the pi/2 range.
  kd_cpr_raw_t raw_last;
  kd_cpr_raw_t [BLOCKS-1:0] previous;
  quadrant_t [BLOCKS-1:0] jump;
  quadrant_t [BLOCKS-1:0] jump_s16;
  kd_cpr_raw_t [BLOCKS-1:0] raw_s16;
  logic hold_s16;

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      logic signed [RAW_W:0] step;
      previous[block] = (block == 0) ? raw_last : unwrap_raw_s15[block-1];
      step = $signed({1'b0, unwrap_raw_s15[block]}) - $signed({1'b0, previous[block]});
      if (step > HALF_TURN) begin
        jump[block] = quadrant_t'(-1);
      end else if (step < -HALF_TURN) begin
        jump[block] = quadrant_t'(1);
      end else begin
        jump[block] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_last <= '0;
      hold_s16 <= 1'b1;
    end else begin
      hold_s16 <= unwrap_hold_s15;
      if (!unwrap_hold_s15) begin
        raw_last <= unwrap_raw_s15[BLOCKS-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    jump_s16 <= jump;
    raw_s16  <= unwrap_raw_s15;
  end

  // PREFIX LEVELS ONE AND TWO
  quadrant_t [BLOCKS-1:0] level1;
  quadrant_t [BLOCKS-1:0] level2;
  quadrant_t [BLOCKS-1:0] prefix_s17;
  kd_cpr_raw_t [BLOCKS-1:0] raw_s17;
  logic hold_s17;

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      level1[block] = (block >= 1) ? jump_s16[block] + jump_s16[block-1] : jump_s16[block];
    end
    for (int block = 0; block < BLOCKS; block++) begin
      level2[block] = (block >= 2) ? level1[block] + level1[block-2] : level1[block];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_s17 <= 1'b1;
    end else begin
      hold_s17 <= hold_s16;
    end
  end

  always_ff @(posedge clk) begin
    prefix_s17 <= level2;
    raw_s17    <= raw_s16;
  end

  // PREFIX LEVEL THREE AND CARRY
  quadrant_t [BLOCKS-1:0] level3;
  quadrant_t quadrant_state;
  quadrant_t quadrant_step;

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      level3[block] = (block >= 4) ? prefix_s17[block] + prefix_s17[block-4] : prefix_s17[block];
    end
    quadrant_step = hold_s17 ? '0 : level3[BLOCKS-1];
    if (unwrap_quadrant_valid) begin
      quadrant_step = quadrant_step + unwrap_quadrant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrant_state <= '0;
    end else begin
      quadrant_state <= quadrant_state + quadrant_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < BLOCKS; block++) begin
      unwrap_phase_s18[block] <= {quadrant_state + level3[block], raw_s17[block]};
    end
  end

endmodule
