module kd_cpr_unwrap_props_checker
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
    input logic        [QUADRANT_W-1:0] quadrant_state
);

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  default clocking @(posedge clk);
  endclocking

  // Nothing is checked before the first reset, because the state is not known until then.
  logic seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  default disable iff (!rst_n || !seen_reset);

  // BATCH DELAY
  // A batch in flight during reset counts as held.
  kd_cpr_raw_t [BLOCKS-1:0] raw_s16;
  kd_cpr_raw_t [BLOCKS-1:0] raw_s17;
  logic hold_s16;
  logic hold_s17;
  logic [1:0] run;  // clocks out of reset, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_s16 <= 1'b1;
      hold_s17 <= 1'b1;
      run      <= '0;
    end else begin
      hold_s16 <= unwrap_hold_s15;
      hold_s17 <= hold_s16;
      run      <= (run == 2'd3) ? run : run + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    raw_s16 <= unwrap_raw_s15;
    raw_s17 <= raw_s16;
  end

  // REFERENCE UNWRAP
  quadrant_t ref_state;
  kd_cpr_raw_t ref_last;
  quadrant_t ref_batch_quadrant;
  kd_phase_t [BLOCKS-1:0] ref_phase;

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

  // UNWRAP
  a_state_matches :
  assert property (quadrant_state == ref_state)
  else $error("quadrant state %0d, rule gives %0d", quadrant_state, ref_state);

  a_phase_matches :
  assert property (run >= 2'd2 |=> unwrap_phase_s18 == $past(ref_phase))
  else $error("unwrapped phases differ from the prefix-sum rule");

  c_jump_up :
  cover property (run == 2'd3 && !hold_s17 && ref_batch_quadrant != ref_state);
  c_quadrant_pulse :
  cover property (unwrap_quadrant_valid && unwrap_quadrant != '0);

endmodule

bind kd_cpr_unwrap kd_cpr_unwrap_props_checker #(
    .BLOCKS(BLOCKS)
) u_kd_cpr_unwrap_props_checker (.*);
