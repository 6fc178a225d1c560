// Leading-one normalization to a mantissa in [1, 2) and an exponent, two stages.
module kd_frame_normalize
  import kd_frame_pkg::*;
#(
    parameter int IN_W = NOISE_W
) (
    input logic clk,

    input  logic [  IN_W-1:0] normalize_in,
    output logic [MANT_W-1:0] normalize_mantissa,  // 1.15, 0 for a zero input
    output logic [ EXP_W-1:0] normalize_exponent,  // index of the leading one
    output logic              normalize_zero
);

  // LEADING ONE
  logic [IN_W-1:0] value_n1;
  logic [EXP_W-1:0] lead_n1;
  logic zero_n1;

  always_ff @(posedge clk) begin
    logic [EXP_W-1:0] lead;
    lead = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (normalize_in[bit_index]) begin
        lead = EXP_W'(bit_index);
      end
    end
    value_n1 <= normalize_in;
    lead_n1  <= lead;
    zero_n1  <= normalize_in == '0;
  end

  // SHIFT
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IN_W-1:0] shifted;  // only the top MANT_W bits are kept
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = value_n1 << (EXP_W'(IN_W - 1) - lead_n1);

  always_ff @(posedge clk) begin
    normalize_mantissa <= shifted[IN_W-1-:MANT_W];
    normalize_exponent <= lead_n1;
    normalize_zero     <= zero_n1;
  end

endmodule
