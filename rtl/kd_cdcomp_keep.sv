// Rounding and saturation of one kept output sample of both polarizations.
module kd_cdcomp_keep
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
(
    input  logic                       clk,
    input  kd_cdcomp_data_t [NPOL-1:0] ifft_keep_data,
    output kd_smp_t         [NPOL-1:0] keep_out_sample,
    output logic                       keep_out_clip     // a component saturated
);

  localparam int OUT_ROUNDED_W = DATA_W - FRAC_W + 1;
  localparam logic signed [OUT_ROUNDED_W-1:0] SAMPLE_MAX = OUT_ROUNDED_W'((1 << (SMP_W - 1)) - 1);
  localparam logic signed [OUT_ROUNDED_W-1:0] SAMPLE_MIN = -OUT_ROUNDED_W'(1 << (SMP_W - 1));

  // verilator lint_off UNUSEDSIGNAL
  // The sign copies left by the shift are dropped.
  function automatic logic signed [OUT_ROUNDED_W-1:0] round_sample(
      input logic signed [DATA_W-1:0] value);
    logic signed [DATA_W:0] rounded;
    rounded = ((DATA_W + 1)'(value) + (DATA_W + 1)'(1 << (FRAC_W - 1))) >>> FRAC_W;
    return rounded[OUT_ROUNDED_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic sample_outside(input logic signed [OUT_ROUNDED_W-1:0] value);
    return (value > SAMPLE_MAX) || (value < SAMPLE_MIN);
  endfunction

  function automatic logic signed [SMP_W-1:0] clip_sample(
      input logic signed [OUT_ROUNDED_W-1:0] value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_MAX[SMP_W-1:0];
    end else if (value < SAMPLE_MIN) begin
      return SAMPLE_MIN[SMP_W-1:0];
    end
    return value[SMP_W-1:0];
  endfunction

  // ROUND AND SATURATE
  typedef logic signed [OUT_ROUNDED_W-1:0] rounded_t;

  rounded_t [NPOL-1:0][1:0] rounded;
  logic     [NPOL-1:0]      clip;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      rounded[pol][0] = round_sample(ifft_keep_data[pol].re);
      rounded[pol][1] = round_sample(ifft_keep_data[pol].im);
      clip[pol] = sample_outside(rounded[pol][0]) || sample_outside(rounded[pol][1]);
    end
  end

  always_ff @(posedge clk) begin
    keep_out_clip <= |clip;
    for (int pol = 0; pol < NPOL; pol++) begin
      keep_out_sample[pol].re <= clip_sample(rounded[pol][0]);
      keep_out_sample[pol].im <= clip_sample(rounded[pol][1]);
    end
  end

endmodule
