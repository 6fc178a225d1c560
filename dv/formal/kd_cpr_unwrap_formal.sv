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

  // REFERENCE
  logic [1:0] run_q;
  quadrant_t ref_state;
  kd_cpr_raw_t ref_last;
  kd_phase_t [BLOCKS-1:0] ref_phase;
  kd_phase_t [BLOCKS-1:0] ref_phase_s18;

  kd_cpr_unwrap_ref #(
      .BLOCKS(BLOCKS)
  ) u_ref (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unwrap_raw_s15       (unwrap_raw_s15),
      .unwrap_hold_s15      (unwrap_hold_s15),
      .unwrap_quadrant      (unwrap_quadrant),
      .unwrap_quadrant_valid(unwrap_quadrant_valid),
      .ref_hold_s17         (),
      .ref_run              (run_q),
      .ref_state            (ref_state),
      .ref_last             (ref_last),
      .ref_batch_quadrant   (),
      .ref_phase            (ref_phase)
  );

  kd_cpr_raw_t raw_last_s16;
  kd_cpr_raw_t raw_last_s17;

  always_ff @(posedge clk) begin
    raw_last_s16 <= raw_last;
    raw_last_s17 <= raw_last_s16;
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
