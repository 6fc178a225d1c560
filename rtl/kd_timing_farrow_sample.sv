// One interpolator output, four stencil samples against the shared cubic weights.
module kd_timing_farrow_sample
  import kd_pkg::*;
#(
    parameter int WEIGHT_W = 12
) (
    input  logic                        clk,
    input  kd_smp_t [4:0]               sample_in_data,      // samples i-4 to i
    input  logic    [3:0][WEIGHT_W-1:0] sample_weight,       // taps -1, 0, +1, +2 of the stencil
    input  logic                        sample_back,         // stencil one sample earlier
    output kd_smp_t                     sample_out_data_s2,
    output logic                        sample_out_sat_s2
);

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

  // PRODUCTS
  // The stencil is samples i-3 to i, or i-4 to i-1 when it steps back.
  prod_t [3:0] sample_prod_s1;

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < 4; tap++) begin
      sample_prod_s1[tap].re <= PROD_W'(sample_in_data[tap+1-int'(sample_back)].re)
          * PROD_W'($signed(
          sample_weight[tap]
      ));
      sample_prod_s1[tap].im <= PROD_W'(sample_in_data[tap+1-int'(sample_back)].im)
          * PROD_W'($signed(
          sample_weight[tap]
      ));
    end
  end

  // SUM, ROUND AND SATURATE
  logic    [1:0] sample_sat;
  kd_smp_t       sample_round;

  always_comb begin
    sample_round.re = round_sat(
      (SUM_W'(sample_prod_s1[0].re) + SUM_W'(sample_prod_s1[1].re))
          + (SUM_W'(sample_prod_s1[2].re) + SUM_W'(sample_prod_s1[3].re)),
      sample_sat[0]
    );
    sample_round.im = round_sat(
      (SUM_W'(sample_prod_s1[0].im) + SUM_W'(sample_prod_s1[1].im))
          + (SUM_W'(sample_prod_s1[2].im) + SUM_W'(sample_prod_s1[3].im)),
      sample_sat[1]
    );
  end

  always_ff @(posedge clk) begin
    sample_out_data_s2 <= sample_round;
    sample_out_sat_s2  <= |sample_sat;
  end

endmodule
