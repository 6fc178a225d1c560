module kd_cpr_unwrap_formal
  import kd_pkg::*;
  import kd_cpr_pkg::*;
#(
    parameter int BLOCKS = NBLOCK
) (
    input logic                         clk,
    input logic                         rst_n,
    input kd_cpr_raw_t [    BLOCKS-1:0] unwrap_raw_s15,
    input logic                         unwrap_hold_s15,
    input logic        [QUADRANT_W-1:0] unwrap_quadrant,
    input logic                         unwrap_quadrant_valid,
    input kd_phase_t   [    BLOCKS-1:0] unwrap_phase_s18,
    input logic        [QUADRANT_W-1:0] quadrant_state,
    input kd_cpr_raw_t                  raw_last
);

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  // BATCH DELAY
  // The reference takes each batch in the clock the unit adds its jumps to the quadrant state,
  // and a batch that was in flight during reset counts as held.
  kd_cpr_raw_t [BLOCKS-1:0] raw_s16;
  kd_cpr_raw_t [BLOCKS-1:0] raw_s17;
  logic hold_s16;
  logic hold_s17;
  kd_cpr_raw_t raw_last_s16;
  kd_cpr_raw_t raw_last_s17;
  logic [1:0] run_q;  // clocks out of reset, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_s16 <= 1'b1;
      hold_s17 <= 1'b1;
      run_q    <= '0;
    end else begin
      hold_s16 <= unwrap_hold_s15;
      hold_s17 <= hold_s16;
      run_q    <= (run_q == 2'd3) ? run_q : run_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    raw_s16      <= unwrap_raw_s15;
    raw_s17      <= raw_s16;
    raw_last_s16 <= raw_last;
    raw_last_s17 <= raw_last_s16;
  end

  // REFERENCE UNWRAP
  // Jumps summed one block after the other, the plain form of the rule.
  quadrant_t ref_state;
  kd_cpr_raw_t ref_last;
  quadrant_t ref_batch_quadrant;
  kd_phase_t [BLOCKS-1:0] ref_phase;
  kd_phase_t [BLOCKS-1:0] ref_phase_s18;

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
      ref_state <= (hold_s17 ? ref_state : ref_batch_quadrant) +
          (unwrap_quadrant_valid ? unwrap_quadrant : '0);
      if (!hold_s17) begin
        ref_last <= raw_s17[BLOCKS-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    ref_phase_s18 <= ref_phase;
  end

  // ENVIRONMENT
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // UNWRAP
  always_comb begin
    if (!first_q) begin
      state_matches : assert (quadrant_state == ref_state);
      if (run_q == 2'd3) begin
        phase_matches : assert (unwrap_phase_s18 == ref_phase_s18);
      end
      if (run_q >= 2'd2) begin
        last_matches : assert (raw_last_s17 == ref_last);
      end
    end
  end

endmodule

bind kd_cpr_unwrap kd_cpr_unwrap_formal #(.BLOCKS(BLOCKS)) u_formal (.*);
