// Rounded square root of a pilot energy, two root bits per stage.
module kd_frame_magnitude #(
    parameter int ROOT_W = 12  // even
) (
    input logic clk,

    input logic [2*ROOT_W-1:0] magnitude_energy,
    output logic [ROOT_W:0] magnitude_root  // round(sqrt(energy)), ROOT_W / 2 + 1 clocks later
);

  localparam int STAGES = ROOT_W / 2;
  localparam int REMAINDER_W = ROOT_W + 3;

  typedef struct packed {
    logic [2*ROOT_W-1:0]    rest;       // input bits not yet brought down, next pair on top
    logic [REMAINDER_W-1:0] remainder;  // energy so far minus root squared
    logic [ROOT_W-1:0]      root;
  } partial_t;

  function automatic partial_t root_step(input partial_t value);
    partial_t                   next;
    logic     [REMAINDER_W-1:0] trial;
    next           = value;
    next.remainder = {value.remainder[REMAINDER_W-3:0], value.rest[2*ROOT_W-1-:2]};
    next.rest      = value.rest << 2;
    trial          = REMAINDER_W'({value.root, 2'b01});
    if (next.remainder >= trial) begin
      next.remainder = next.remainder - trial;
      next.root      = {value.root[ROOT_W-2:0], 1'b1};
    end else begin
      next.root = {value.root[ROOT_W-2:0], 1'b0};
    end
    return next;
  endfunction

  // ROOT BITS
  partial_t partial[STAGES];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    partial_t stage_in;

    if (stage == 0) begin : g_first
      assign stage_in = '{rest: magnitude_energy, remainder: '0, root: '0};
    end else begin : g_next
      assign stage_in = partial[stage-1];
    end

    always_ff @(posedge clk) begin
      partial[stage] <= root_step(root_step(stage_in));
    end
  end

  // ROUNDING
  // The root rounds up when the energy is at least (root + 1/2)^2, that is when the remainder
  // exceeds the root.
  always_ff @(posedge clk) begin
    magnitude_root <= (ROOT_W + 1)'(partial[STAGES-1].root)
        + (ROOT_W + 1)'(partial[STAGES-1].remainder > REMAINDER_W'(partial[STAGES-1].root));
  end

endmodule
