// Reference of the quadrant unwrap rule, shared by the formal wrapper and the bound checker.
module kd_cpr_unwrap_ref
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
    output logic                         ref_hold_s17,
    output logic        [           1:0] ref_run,           // clocks out of reset, saturating
    output logic        [QUADRANT_W-1:0] ref_state,
    output kd_cpr_raw_t                  ref_last,
    output logic        [QUADRANT_W-1:0] ref_batch_quadrant,
    output kd_phase_t   [    BLOCKS-1:0] ref_phase
);

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  // BATCH DELAY
  // The reference takes each batch in the clock the unit adds its jumps to the quadrant state,
  // and a batch that was in flight during reset counts as held.
  kd_cpr_raw_t [BLOCKS-1:0] raw_s16;
  kd_cpr_raw_t [BLOCKS-1:0] raw_s17;
  logic hold_s16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_s16     <= 1'b1;
      ref_hold_s17 <= 1'b1;
      ref_run      <= '0;
    end else begin
      hold_s16     <= unwrap_hold_s15;
      ref_hold_s17 <= hold_s16;
      ref_run      <= (ref_run == 2'd3) ? ref_run : ref_run + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    raw_s16 <= unwrap_raw_s15;
    raw_s17 <= raw_s16;
  end

  // REFERENCE UNWRAP
  // Jumps summed one block after the other, the plain form of the rule.
  always_comb begin
    kd_cpr_raw_t previous;
    logic signed [RAW_W:0] step;
    quadrant_t quadrant;
    previous = ref_last;
    quadrant = ref_state;
    for (int block = 0; block < BLOCKS; block++) begin
      step = $signed({1'b0, raw_s17[block]}) - $signed({1'b0, previous});
      if (step > 128) begin
        quadrant = quadrant - 1'b1;
      end else if (step < -128) begin
        quadrant = quadrant + 1'b1;
      end
      ref_phase[block] = {quadrant, raw_s17[block]};
      previous = raw_s17[block];
    end
    ref_batch_quadrant = quadrant;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_state <= '0;
      ref_last  <= '0;
    end else begin
      ref_state <= (ref_hold_s17 ? ref_state : ref_batch_quadrant) +
          (unwrap_quadrant_valid ? unwrap_quadrant : '0);
      if (!ref_hold_s17) begin
        ref_last <= raw_s17[BLOCKS-1];
      end
    end
  end

endmodule
