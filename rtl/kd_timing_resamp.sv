// Fixed 8/5 polyphase resampler of one polarization, 5/4 to 2 samples per symbol.
module kd_timing_resamp
  import kd_pkg::*;
  import kd_timing_pkg::*;
(
    input  logic             clk,
    input  kd_smp_t [ S-1:0] resamp_in_data,
    output kd_smp_t [T2-1:0] resamp_out_data_s4,
    output logic             resamp_out_sat_s4
);

  localparam int HIST = RESAMP_TAPS - 1;  // samples kept from the previous word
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

  function automatic int phase_of(int index);
    return (RESAMP_DOWN * index) % RESAMP_UP;
  endfunction

  // Position of input sample floor(5m/8) in the history-extended window.
  function automatic int base_of(int index);
    return (RESAMP_DOWN * index) / RESAMP_UP + HIST;
  endfunction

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

  // HISTORY
  kd_smp_t [  HIST-1:0] resamp_hist_data_s0;
  kd_smp_t [HIST+S-1:0] resamp_window_data;

  always_ff @(posedge clk) begin
    resamp_hist_data_s0 <= resamp_in_data[S-1:S-HIST];
  end

  assign resamp_window_data = {resamp_in_data, resamp_hist_data_s0};

  // PRODUCTS
  prod_t [T2-1:0][RESAMP_TAPS-1:0] resamp_prod_s1;

  always_ff @(posedge clk) begin
    for (int out = 0; out < T2; out++) begin
      for (int tap = 0; tap < RESAMP_TAPS; tap++) begin
        resamp_prod_s1[out][tap].re <= PROD_W'(resamp_window_data[base_of(
            out
        )-tap].re) * PROD_W'(RESAMP_COEF[phase_of(
            out
        )][tap]);
        resamp_prod_s1[out][tap].im <= PROD_W'(resamp_window_data[base_of(
            out
        )-tap].im) * PROD_W'(RESAMP_COEF[phase_of(
            out
        )][tap]);
      end
    end
  end

  // ADDER TREE
  sum4_t  [T2-1:0][3:0] resamp_sum_s2;
  sum16_t [T2-1:0]      resamp_sum_s3;

  always_ff @(posedge clk) begin
    for (int out = 0; out < T2; out++) begin
      for (int group = 0; group < 4; group++) begin
        resamp_sum_s2[out][group].re <= SUM4_W'(resamp_prod_s1[out][4*group].re)
            + SUM4_W'(resamp_prod_s1[out][4*group+1].re) + SUM4_W'(resamp_prod_s1[out][4*group+2].re)
            + SUM4_W'(resamp_prod_s1[out][4*group+3].re);
        resamp_sum_s2[out][group].im <= SUM4_W'(resamp_prod_s1[out][4*group].im)
            + SUM4_W'(resamp_prod_s1[out][4*group+1].im) + SUM4_W'(resamp_prod_s1[out][4*group+2].im)
            + SUM4_W'(resamp_prod_s1[out][4*group+3].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int out = 0; out < T2; out++) begin
      resamp_sum_s3[out].re <= SUM16_W'(resamp_sum_s2[out][0].re) + SUM16_W'(resamp_sum_s2[out][1].re)
          + SUM16_W'(resamp_sum_s2[out][2].re) + SUM16_W'(resamp_sum_s2[out][3].re);
      resamp_sum_s3[out].im <= SUM16_W'(resamp_sum_s2[out][0].im) + SUM16_W'(resamp_sum_s2[out][1].im)
          + SUM16_W'(resamp_sum_s2[out][2].im) + SUM16_W'(resamp_sum_s2[out][3].im);
    end
  end

  // ROUND AND SATURATE
  logic [T2-1:0][1:0] resamp_sat;
  kd_smp_t [T2-1:0] resamp_round;

  always_comb begin
    for (int out = 0; out < T2; out++) begin
      resamp_round[out].re = round_sat(resamp_sum_s3[out].re, resamp_sat[out][0]);
      resamp_round[out].im = round_sat(resamp_sum_s3[out].im, resamp_sat[out][1]);
    end
  end

  always_ff @(posedge clk) begin
    resamp_out_data_s4 <= resamp_round;
    resamp_out_sat_s4  <= |resamp_sat;
  end

endmodule
