// Phase correction of one polarization's word by the unwrapped phase of each block.
module kd_cpr_rotate
  import kd_pkg::*;
  import kd_cpr_pkg::*;
  import kd_cpr_table_pkg::*;
(
    input  logic                   clk,
    input  kd_phase_t [NBLOCK-1:0] rotate_phase_s20,
    input  kd_sym_t   [     P-1:0] rotate_symbol_s23,
    input  logic                   rotate_enable_s23,
    output kd_sym_t   [     P-1:0] rotate_symbol_s26,
    output logic                   rotate_sat_s27
);

  localparam int COEF_W = 12;
  localparam int ONE = 1024;

  typedef struct packed {
    logic signed [COEF_W-1:0] cosine;  // c
    logic signed [COEF_W-1:0] difference;  // d - c
    logic signed [COEF_W-1:0] sum;  // c + d
  } coef_t;

  // BLOCKS OF THE WORD
  // The last block of a word comes from the next batch, one clock after the others.
  kd_phase_t [NBLOCK-1:0] phase_s21;
  kd_phase_t [NBLOCK-1:0] phase_s22;
  kd_phase_t [NBLOCK-1:0] phase_s23;

  always_ff @(posedge clk) begin
    phase_s21 <= rotate_phase_s20;
    for (int block = 0; block < NBLOCK - 1; block++) begin
      phase_s22[block] <= phase_s21[block+1];
    end
    phase_s22[NBLOCK-1] <= rotate_phase_s20[0];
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

  always_ff @(posedge clk) begin
    coef_s24 <= coef;
  end

  // LANES
  logic [P-1:0] lane_sat_s26;

  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    kd_cpr_rotate_lane u_lane (
        .clk                (clk),
        .lane_symbol_s23    (rotate_symbol_s23[lane]),
        .lane_cosine_s24    (coef_s24[lane/BLOCK].cosine),
        .lane_difference_s24(coef_s24[lane/BLOCK].difference),
        .lane_sum_s24       (coef_s24[lane/BLOCK].sum),
        .lane_symbol_s26    (rotate_symbol_s26[lane]),
        .lane_sat_s26       (lane_sat_s26[lane])
    );
  end

  // SATURATION
  // The OR over the lanes gets a register of its own, so no lane flag runs straight to a port.
  always_ff @(posedge clk) begin
    rotate_sat_s27 <= |lane_sat_s26;
  end

endmodule
