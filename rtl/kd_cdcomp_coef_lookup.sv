// Quarter-wave sine lookup of one coefficient lane.
module kd_cdcomp_coef_lookup
  import kd_cdcomp_pkg::*;
  import kd_cdcomp_table_pkg::*;
(
    input  logic                             clk,
    input  logic            [SINE_INDEX_W:0] coef_lookup_phase,  // top bits of the phase word
    output kd_cdcomp_coef_t                  lookup_coef_value   // H = cos - j sin
);

  // INDEX AND TABLE
  // The phase is rounded to 1/1024 turn before the split into quadrant and cell.
  logic [SINE_INDEX_W-1:0] sine_index;
  logic [             8:0] sine_cell;
  logic [             1:0] quadrant_q;
  logic [      COEF_W-1:0] sine_near_q;
  logic [      COEF_W-1:0] sine_far_q;

  assign sine_index = SINE_INDEX_W'((coef_lookup_phase + 1'b1) >> 1);
  assign sine_cell  = {1'b0, sine_index[7:0]};

  // The lookup register sits between the table and the quadrant signs, which splits the lookup
  // evenly around it.
  always_ff @(posedge clk) begin
    quadrant_q  <= sine_index[9:8];
    sine_near_q <= COEF_W'(sine_quarter(sine_cell));
    sine_far_q  <= COEF_W'(sine_quarter(9'd256 - sine_cell));
  end

  // QUADRANT
  always_comb begin
    case (quadrant_q)
      2'd0: begin
        lookup_coef_value.re = sine_far_q;
        lookup_coef_value.im = -sine_near_q;
      end
      2'd1: begin
        lookup_coef_value.re = -sine_near_q;
        lookup_coef_value.im = -sine_far_q;
      end
      2'd2: begin
        lookup_coef_value.re = -sine_far_q;
        lookup_coef_value.im = sine_near_q;
      end
      default: begin
        lookup_coef_value.re = sine_near_q;
        lookup_coef_value.im = sine_far_q;
      end
    endcase
  end

endmodule
