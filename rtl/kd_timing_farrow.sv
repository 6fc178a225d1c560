// Four-tap cubic fractional delay of one polarization at T/2.
module kd_timing_farrow
  import kd_pkg::*;
#(
    parameter int WEIGHT_W = 12
) (
    input  logic                           clk,
    input  kd_smp_t [T2-1:0]               farrow_in_data,
    input  logic    [   3:0][WEIGHT_W-1:0] farrow_weight,       // taps -1, 0, +1, +2 of the stencil
    input  logic                           farrow_back,         // stencil one sample earlier
    output kd_smp_t [T2-1:0]               farrow_out_data_s2,
    output logic                           farrow_out_sat_s2
);

  localparam int HIST = 4;
  localparam int PROD_W = SMP_W + WEIGHT_W;
  localparam int SUM_W = PROD_W + 3;
  localparam int FRAC = 10;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } prod_t;

  function automatic logic signed [SMP_W-1:0] round_sat(input logic signed [SUM_W-1:0] value,
                                                        output logic sat);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(1 << (FRAC - 1))) >>> FRAC;
    sat = 1'b0;
    if (rounded > SUM_W'((1 << (SMP_W - 1)) - 1)) begin
      sat = 1'b1;
      return SMP_W'((1 << (SMP_W - 1)) - 1);
    end
    if (rounded < -SUM_W'((1 << (SMP_W - 1)) - 1)) begin
      sat = 1'b1;
      return -SMP_W'((1 << (SMP_W - 1)) - 1);
    end
    return rounded[SMP_W-1:0];
  endfunction

  // HISTORY
  kd_smp_t [HIST-1:0]    farrow_hist_data;
  kd_smp_t [HIST+T2-1:0] farrow_window_data;

  always_ff @(posedge clk) begin
    farrow_hist_data <= farrow_in_data[T2-1:T2-HIST];
  end

  assign farrow_window_data = {farrow_in_data, farrow_hist_data};

  // PRODUCTS
  // Output i interpolates at i - 2 + t, from samples i-3..i, or at i - 3 + t from i-4..i-1.
  prod_t [T2-1:0][3:0] farrow_prod_s1;

  always_ff @(posedge clk) begin
    for (int out = 0; out < T2; out++) begin
      for (int tap = 0; tap < 4; tap++) begin
        farrow_prod_s1[out][tap].re <=
            PROD_W'(farrow_window_data[out+HIST-3+tap-int'(farrow_back)].re)
            * PROD_W'($signed(
            farrow_weight[tap]
        ));
        farrow_prod_s1[out][tap].im <=
            PROD_W'(farrow_window_data[out+HIST-3+tap-int'(farrow_back)].im)
            * PROD_W'($signed(
            farrow_weight[tap]
        ));
      end
    end
  end

  // SUM, ROUND AND SATURATE
  logic [T2-1:0][1:0] farrow_sat;
  kd_smp_t [T2-1:0] farrow_round;

  always_comb begin
    for (int out = 0; out < T2; out++) begin
      farrow_round[out].re = round_sat(
        SUM_W'(farrow_prod_s1[out][0].re)
          + SUM_W'(farrow_prod_s1[out][1].re) + SUM_W'(farrow_prod_s1[out][2].re)
          + SUM_W'(farrow_prod_s1[out][3].re),
        farrow_sat[out][0]
      );
      farrow_round[out].im = round_sat(
        SUM_W'(farrow_prod_s1[out][0].im)
          + SUM_W'(farrow_prod_s1[out][1].im) + SUM_W'(farrow_prod_s1[out][2].im)
          + SUM_W'(farrow_prod_s1[out][3].im),
        farrow_sat[out][1]
      );
    end
  end

  always_ff @(posedge clk) begin
    farrow_out_data_s2 <= farrow_round;
    farrow_out_sat_s2  <= |farrow_sat;
  end

endmodule
