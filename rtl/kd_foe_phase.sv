// Phase, table index and table lookup of one lane of the NCO.
module kd_foe_phase
  import kd_pkg::*;
  import kd_foe_table_pkg::*;
#(
    localparam int TABLE_W    = 12,
    localparam int QUADRANT_W = 2
) (
    input logic clk,

    input  logic        [     NCO_W-1:0] phase_base_s2,          // phi0 plus half a table step
    input  logic        [     NCO_W-1:0] phase_offset_s2,        // lane times increment
    output logic        [   TABLE_W-1:0] phase_cos_s4,
    output logic        [   TABLE_W-1:0] phase_cos_sin_s4,
    output logic signed [     TABLE_W:0] phase_cos_less_sin_s4,
    output logic        [QUADRANT_W-1:0] phase_quadrant_s4
);

  localparam int INDEX_W = 10;  // table phase, 2*pi = 1024
  localparam int OFFSET_W = INDEX_W - QUADRANT_W;

  // STAGE 3: TABLE INDEX
  logic [INDEX_W-1:0] phase_index_s3;

  always_ff @(posedge clk) begin
    phase_index_s3 <= INDEX_W'((phase_base_s2 + phase_offset_s2) >> (NCO_W - INDEX_W));
  end

  // STAGE 4: TABLE LOOKUP
  logic [OFFSET_W-1:0] entry;

  assign entry = phase_index_s3[OFFSET_W-1:0];

  always_ff @(posedge clk) begin
    phase_cos_s4          <= FOE_COS[entry];
    phase_cos_sin_s4      <= FOE_SUM[entry];
    phase_cos_less_sin_s4 <= FOE_DIFF[entry];
    phase_quadrant_s4     <= phase_index_s3[INDEX_W-1-:QUADRANT_W];
  end

endmodule
