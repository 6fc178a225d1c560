// Phase correction of one polarization's word by the unwrapped phase of each block.
module kd_cpr_rotate
  import kd_pkg::*;
  import kd_cpr_pkg::*;
  import kd_cpr_table_pkg::*;
(
    input  logic                   clk,
    input  kd_phase_t [NBLOCK-1:0] rotate_phase_s18,
    input  kd_sym_t   [     P-1:0] rotate_symbol_s23,
    input  logic                   rotate_enable_s23,
    output kd_sym_t   [     P-1:0] rotate_symbol_s26,
    output logic                   rotate_sat_s26
);

  localparam int COEF_W = 12;
  localparam int SUM_W = SYM_W + 1;
  localparam int MULT_W = COEF_W + SUM_W;
  localparam int ONE = 1024;
  localparam logic signed [MULT_W:0] SYM_MAX = (MULT_W + 1)'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [MULT_W:0] SYM_MIN = (MULT_W + 1)'(-(1 << (SYM_W - 1)));

  typedef struct packed {
    logic signed [COEF_W-1:0] cosine;  // c
    logic signed [COEF_W-1:0] difference;  // d - c
    logic signed [COEF_W-1:0] sum;  // c + d
  } coef_t;

  // BLOCKS OF THE WORD
  // The last block of a word comes from the next batch, one clock after the others.
  kd_phase_t [NBLOCK-1:0] phase_s19;
  kd_phase_t [NBLOCK-1:0] phase_s20;
  kd_phase_t [NBLOCK-1:0] phase_s21;
  kd_phase_t [NBLOCK-1:0] phase_s22;
  kd_phase_t [NBLOCK-1:0] phase_s23;

  always_ff @(posedge clk) begin
    phase_s19 <= rotate_phase_s18;
    for (int block = 0; block < NBLOCK - 1; block++) begin
      phase_s20[block] <= phase_s19[block+1];
    end
    phase_s20[NBLOCK-1] <= rotate_phase_s18[0];
    phase_s21 <= phase_s20;
    phase_s22 <= phase_s21;
    phase_s23 <= phase_s22;
  end

  // COEFFICIENTS
  coef_t [NBLOCK-1:0] coef;
  coef_t [NBLOCK-1:0] coef_s24;

  always_comb begin
    for (int block = 0; block < NBLOCK; block++) begin
      logic signed [COEF_W-1:0] table_cos;
      logic signed [COEF_W-1:0] table_sin;
      logic signed [COEF_W-1:0] cosine;
      logic signed [COEF_W-1:0] sine;
      table_cos = OUT_COS[phase_s23[block][7:2]];
      table_sin = OUT_SIN[phase_s23[block][7:2]];
      case (phase_s23[block][9:8])
        2'd0: begin
          cosine = table_cos;
          sine   = table_sin;
        end
        2'd1: begin
          cosine = -table_sin;
          sine   = table_cos;
        end
        2'd2: begin
          cosine = -table_cos;
          sine   = -table_sin;
        end
        default: begin
          cosine = table_sin;
          sine   = -table_cos;
        end
      endcase
      if (!rotate_enable_s23) begin
        cosine = COEF_W'(ONE);
        sine   = '0;
      end
      coef[block].cosine = cosine;
      coef[block].difference = -sine - cosine;
      coef[block].sum = cosine - sine;
    end
  end

  // PRE-ADD
  kd_sym_t [P-1:0] symbol_s24;
  logic [P-1:0][SUM_W-1:0] pre_sum_s24;

  always_ff @(posedge clk) begin
    coef_s24   <= coef;
    symbol_s24 <= rotate_symbol_s23;
    for (int lane = 0; lane < P; lane++) begin
      pre_sum_s24[lane] <= SUM_W'(rotate_symbol_s23[lane].re) + SUM_W'(rotate_symbol_s23[lane].im);
    end
  end

  // PRODUCTS
  // Rotation by minus the phase, (a + jb)(c + jd) with d = -sin, in three multiplies.
  logic [P-1:0][MULT_W-1:0] k1_s25;
  logic [P-1:0][MULT_W-1:0] k2_s25;
  logic [P-1:0][MULT_W-1:0] k3_s25;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < P; lane++) begin
      k1_s25[lane] <= $signed(
          MULT_W'(coef_s24[lane/BLOCK].cosine)
      ) * $signed(
          MULT_W'($signed(pre_sum_s24[lane]))
      );
      k2_s25[lane] <= $signed(
          MULT_W'(coef_s24[lane/BLOCK].difference)
      ) * $signed(
          MULT_W'(symbol_s24[lane].re)
      );
      k3_s25[lane] <= $signed(
          MULT_W'(coef_s24[lane/BLOCK].sum)
      ) * $signed(
          MULT_W'(symbol_s24[lane].im)
      );
    end
  end

  // ROUND AND SATURATE
  function automatic logic [SYM_W:0] round_saturate(input logic signed [MULT_W:0] value);
    logic signed [MULT_W:0] shifted;
    logic over;
    shifted = (value + (MULT_W + 1)'(ONE / 2)) >>> 10;
    over = (shifted > SYM_MAX) || (shifted < SYM_MIN);
    if (shifted > SYM_MAX) begin
      shifted = SYM_MAX;
    end else if (shifted < SYM_MIN) begin
      shifted = SYM_MIN;
    end
    return {over, shifted[SYM_W-1:0]};
  endfunction

  logic [P-1:0][SYM_W:0] out_re;
  logic [P-1:0][SYM_W:0] out_im;
  logic [P-1:0] lane_sat;

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      out_re[lane] = round_saturate((MULT_W + 1)'($signed(k1_s25[lane])) -
                                    (MULT_W + 1)'($signed(k3_s25[lane])));
      out_im[lane] = round_saturate((MULT_W + 1)'($signed(k1_s25[lane])) +
                                    (MULT_W + 1)'($signed(k2_s25[lane])));
      lane_sat[lane] = out_re[lane][SYM_W] | out_im[lane][SYM_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < P; lane++) begin
      rotate_symbol_s26[lane].re <= out_re[lane][SYM_W-1:0];
      rotate_symbol_s26[lane].im <= out_im[lane][SYM_W-1:0];
    end
    rotate_sat_s26 <= |lane_sat;
  end

endmodule
