// Quarter turn of one pilot of a batch against its known symbol.
module kd_cpr_slip_pilot
  import kd_pkg::*;
  import kd_cpr_pkg::*;
  import kd_cpr_table_pkg::*;
#(
    parameter int POL = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  kd_cpr_entry_t                     pilot_entry_s15,
    input  kd_sym_t                           pilot_symbol_s15,
    input  kd_cpr_raw_t   [       NBLOCK-1:0] pilot_raw_s15,
    input  logic          [              1:0] pilot_ref_map,       // {swap, conj}
    output logic                              pilot_present_s18,
    output logic          [BLOCK_INDEX_W-1:0] pilot_position_s18,
    output logic          [   QUADRANT_W-1:0] pilot_offset_s18
);

  localparam int COEF_W = 12;
  localparam int TURN_W = SYM_W + COEF_W + 1;

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  // Quadrant of a sign pair, counted counter-clockwise from the first quadrant.
  function automatic quadrant_t sign_quadrant(input logic negative_re, input logic negative_im);
    logic [1:0] signs;
    signs = {negative_re, negative_im};
    case (signs)
      2'b00:   return 2'd0;
      2'b10:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // STAGE 16: COEFFICIENTS OF THE PILOT'S BLOCK
  // An entry that is not present may carry a position one past the last block.
  kd_cpr_entry_t entry_s16;
  kd_sym_t symbol_s16;
  logic signed [COEF_W-1:0] cosine_s16;
  logic signed [COEF_W-1:0] sine_s16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_s16 <= '0;
    end else begin
      entry_s16 <= pilot_entry_s15;
    end
  end

  always_ff @(posedge clk) begin
    automatic int block = int'(pilot_entry_s15.position) % NBLOCK;
    automatic logic [RAW_W-3:0] row = pilot_raw_s15[block][RAW_W-1:2];
    symbol_s16 <= pilot_symbol_s15;
    cosine_s16 <= OUT_COS[row];
    sine_s16   <= OUT_SIN[row];
  end

  // STAGE 17: PILOT TURNED BY THE RAW ESTIMATE
  kd_cpr_entry_t entry_s17;
  quadrant_t turned_s17;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_s17 <= '0;
    end else begin
      entry_s17 <= entry_s16;
    end
  end

  always_ff @(posedge clk) begin
    automatic logic signed [TURN_W-1:0] re;
    automatic logic signed [TURN_W-1:0] im;
    re = TURN_W'(symbol_s16.re) * TURN_W'(cosine_s16) + TURN_W'(symbol_s16.im) * TURN_W'(sine_s16);
    im = TURN_W'(symbol_s16.im) * TURN_W'(cosine_s16) - TURN_W'(symbol_s16.re) * TURN_W'(sine_s16);
    turned_s17 <= sign_quadrant(re[TURN_W-1], im[TURN_W-1]);
  end

  // STAGE 18: AGAINST THE REFERENCE
  // Output X carries the Y sequence when swapped, and conjugation flips the second bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_present_s18 <= 1'b0;
    end else begin
      pilot_present_s18 <= entry_s17.present;
    end
  end

  always_ff @(posedge clk) begin
    automatic logic swapped = pilot_ref_map[1] ^ (POL != 0);
    automatic logic [1:0] bits = swapped ? entry_s17.ref_y : entry_s17.ref_x;
    pilot_position_s18 <= entry_s17.position;
    pilot_offset_s18   <= turned_s17 - sign_quadrant(bits[0], bits[1] ^ pilot_ref_map[0]);
  end

endmodule
