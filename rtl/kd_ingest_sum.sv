// Signed adder tree with a register every second level and a fixed latency.
module kd_ingest_sum #(
    parameter int COUNT  = 16,
    parameter int IN_W   = 8,
    parameter int OUT_W  = 12,
    parameter int STAGES = 5
) (
    input  logic                              clk,
    input  logic        [COUNT-1:0][IN_W-1:0] terms,
    output logic signed [OUT_W-1:0]           total
);

  localparam int LEVELS = $clog2(COUNT);
  localparam int TREE_REGS = (LEVELS + 1) / 2;
  localparam int PAD = STAGES - TREE_REGS;

  typedef logic signed [OUT_W-1:0] value_t;

  if (COUNT < 2 || PAD < 0) begin : g_bad_size
    $error("kd_ingest_sum needs at least two terms and STAGES >= %0d", TREE_REGS);
  end

  value_t [COUNT-1:0] leaf;

  always_comb begin
    for (int index = 0; index < COUNT; index++) begin
      leaf[index] = OUT_W'(signed'(terms[index]));
    end
  end

  // TREE
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int IN_COUNT = (COUNT + (1 << (level - 1)) - 1) >> (level - 1);
    localparam int OUT_COUNT = (COUNT + (1 << level) - 1) >> level;

    value_t [ IN_COUNT-1:0] below;
    value_t [OUT_COUNT-1:0] pair;
    value_t [OUT_COUNT-1:0] node;

    if (level == 1) begin : g_first
      assign below = leaf;
    end else begin : g_next
      assign below = g_level[level-1].node;
    end

    always_comb begin
      for (int index = 0; index < OUT_COUNT; index++) begin
        pair[index] = below[2*index];
        if (2 * index + 1 < IN_COUNT) pair[index] = pair[index] + below[2*index+1];
      end
    end

    if (level % 2 == 0 || level == LEVELS) begin : g_register
      always_ff @(posedge clk) begin
        node <= pair;
      end
    end else begin : g_wire
      assign node = pair;
    end
  end

  // LATENCY PAD
  if (PAD == 0) begin : g_no_pad
    assign total = g_level[LEVELS].node[0];
  end else begin : g_pad
    value_t [PAD-1:0] delay;

    always_ff @(posedge clk) begin
      delay[0] <= g_level[LEVELS].node[0];
      for (int stage = 1; stage < PAD; stage++) begin
        delay[stage] <= delay[stage-1];
      end
    end

    assign total = delay[PAD-1];
  end

endmodule
