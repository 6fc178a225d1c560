// Fixed 8/5 polyphase resampler of one polarization, 5/4 to 2 samples per symbol.
module kd_timing_resamp
  import kd_pkg::*;
  import kd_timing_pkg::*;
(
    input  logic             clk,
    input  kd_smp_t [ S-1:0] resamp_in_data,
    output kd_smp_t [T2-1:0] resamp_out_data_s4,
    output logic    [T2-1:0] resamp_out_sat_s4
);

  localparam int HIST = RESAMP_TAPS - 1;  // samples kept from the previous word

  // PHASE SYMMETRY
  // The prototype filter is symmetric, so phase 7 - p holds the taps of phase p in reverse order.
  // Outputs of phases 4 to 7 therefore use the slice of the mirrored phase with their samples
  // reversed, which halves the number of distinct slices. Elaboration stops if the table loses
  // the symmetry.
  function automatic bit coef_mirrored();
    for (int phase = 0; phase < RESAMP_UP; phase++) begin
      for (int tap = 0; tap < RESAMP_TAPS; tap++) begin
        if (RESAMP_COEF[phase][tap] != RESAMP_COEF[RESAMP_UP-1-phase][RESAMP_TAPS-1-tap]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!coef_mirrored()) begin : g_coef_check
    $error("RESAMP_COEF phases p and 7 - p are not mirror images");
  end

  // INPUT AND HISTORY
  // The last pad register of the unit sits here, so the slices read flops of this module and
  // never its input port.
  kd_smp_t [     S-1:0] resamp_in_data_s0;
  kd_smp_t [  HIST-1:0] resamp_hist_data_s0;
  kd_smp_t [HIST+S-1:0] resamp_window_data;

  always_ff @(posedge clk) begin
    resamp_in_data_s0   <= resamp_in_data;
    resamp_hist_data_s0 <= resamp_in_data_s0[S-1:S-HIST];
  end

  assign resamp_window_data = {resamp_in_data_s0, resamp_hist_data_s0};

  // OUTPUT SLICES
  // Output m takes phase 5m mod 8 and input samples floor(5m/8) - j of the extended window.
  for (genvar out = 0; out < T2; out++) begin : g_out
    localparam int PHASE = (RESAMP_DOWN * out) % RESAMP_UP;
    localparam int BASE = (RESAMP_DOWN * out) / RESAMP_UP + HIST;
    localparam bit MIRROR = PHASE >= RESAMP_UP / 2;
    localparam int SLICE_PHASE = MIRROR ? RESAMP_UP - 1 - PHASE : PHASE;

    kd_smp_t [RESAMP_TAPS-1:0] data;

    for (genvar tap = 0; tap < RESAMP_TAPS; tap++) begin : g_tap
      localparam int SOURCE = MIRROR ? RESAMP_TAPS - 1 - tap : tap;
      assign data[tap] = resamp_window_data[BASE-SOURCE];
    end

    kd_timing_resamp_sample #(
        .PHASE(SLICE_PHASE)
    ) u_sample (
        .clk               (clk),
        .sample_in_data    (data),
        .sample_out_data_s4(resamp_out_data_s4[out]),
        .sample_out_sat_s4 (resamp_out_sat_s4[out])
    );
  end

endmodule
