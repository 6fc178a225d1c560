// One resampler output, sixteen input samples against one phase of the polyphase filter.
module kd_timing_resamp_sample
  import kd_pkg::*;
  import kd_timing_pkg::*;
#(
    parameter int PHASE = 0
) (
    input  logic                      clk,
    input  kd_smp_t [RESAMP_TAPS-1:0] sample_in_data,      // tap j meets RESAMP_COEF[PHASE][j]
    output kd_smp_t                   sample_out_data_s4,
    output logic                      sample_out_sat_s4
);

  localparam int PROD_W = SMP_W + RESAMP_COEF_W;
  localparam int SUM4_W = PROD_W + 2;
  localparam int SUM16_W = PROD_W + 4;
  localparam int FRAC = 10;  // coefficient 1.0 = 1024

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } prod_t;

  typedef struct packed {
    logic signed [SUM4_W-1:0] re;
    logic signed [SUM4_W-1:0] im;
  } sum4_t;

  typedef struct packed {
    logic signed [SUM16_W-1:0] re;
    logic signed [SUM16_W-1:0] im;
  } sum16_t;

  function automatic logic signed [SMP_W-1:0] round_sat(input logic signed [SUM16_W-1:0] value,
                                                        output logic sat);
    logic signed [SUM16_W-1:0] rounded;
    rounded = (value + SUM16_W'(1 << (FRAC - 1))) >>> FRAC;
    sat = 1'b0;
    if (rounded > SUM16_W'((1 << (SMP_W - 1)) - 1)) begin
      sat = 1'b1;
      return SMP_W'((1 << (SMP_W - 1)) - 1);
    end
    if (rounded < -SUM16_W'((1 << (SMP_W - 1)) - 1)) begin
      sat = 1'b1;
      return -SMP_W'((1 << (SMP_W - 1)) - 1);
    end
    return rounded[SMP_W-1:0];
  endfunction

  // PRODUCTS
  prod_t [RESAMP_TAPS-1:0] sample_prod_s1;

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < RESAMP_TAPS; tap++) begin
      sample_prod_s1[tap].re <= PROD_W'(sample_in_data[tap].re) * PROD_W'(RESAMP_COEF[PHASE][tap]);
      sample_prod_s1[tap].im <= PROD_W'(sample_in_data[tap].im) * PROD_W'(RESAMP_COEF[PHASE][tap]);
    end
  end

  // ADDER TREE
  sum4_t  [3:0] sample_sum_s2;
  sum16_t       sample_sum_s3;

  always_ff @(posedge clk) begin
    for (int group = 0; group < 4; group++) begin
      sample_sum_s2[group].re <= (SUM4_W'(sample_prod_s1[4*group].re)
          + SUM4_W'(sample_prod_s1[4*group+1].re)) + (SUM4_W'(sample_prod_s1[4*group+2].re)
          + SUM4_W'(sample_prod_s1[4*group+3].re));
      sample_sum_s2[group].im <= (SUM4_W'(sample_prod_s1[4*group].im)
          + SUM4_W'(sample_prod_s1[4*group+1].im)) + (SUM4_W'(sample_prod_s1[4*group+2].im)
          + SUM4_W'(sample_prod_s1[4*group+3].im));
    end
  end

  always_ff @(posedge clk) begin
    sample_sum_s3.re <= (SUM16_W'(sample_sum_s2[0].re) + SUM16_W'(sample_sum_s2[1].re))
        + (SUM16_W'(sample_sum_s2[2].re) + SUM16_W'(sample_sum_s2[3].re));
    sample_sum_s3.im <= (SUM16_W'(sample_sum_s2[0].im) + SUM16_W'(sample_sum_s2[1].im))
        + (SUM16_W'(sample_sum_s2[2].im) + SUM16_W'(sample_sum_s2[3].im));
  end

  // ROUND AND SATURATE
  logic    [1:0] sample_sat;
  kd_smp_t       sample_round;

  always_comb begin
    sample_round.re = round_sat(sample_sum_s3.re, sample_sat[0]);
    sample_round.im = round_sat(sample_sum_s3.im, sample_sat[1]);
  end

  always_ff @(posedge clk) begin
    sample_out_data_s4 <= sample_round;
    sample_out_sat_s4  <= |sample_sat;
  end

endmodule
