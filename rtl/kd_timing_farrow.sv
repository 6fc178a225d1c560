// Four-tap cubic fractional delay of one polarization at T/2.
module kd_timing_farrow
  import kd_pkg::*;
#(
    parameter int WEIGHT_W = 12
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  kd_smp_t [T2-1:0]               farrow_in_data,
    input  logic    [   3:0][WEIGHT_W-1:0] farrow_weight,       // taps -1, 0, +1, +2 of the stencil
    input  logic                           farrow_back,         // stencil one sample earlier
    output kd_smp_t [T2-1:0]               farrow_out_data_s2,
    output logic    [T2-1:0]               farrow_out_sat_s2
);

  localparam int HIST = 4;
  localparam int ONE = 1024;  // unit weight

  // WEIGHTS
  // The last register of the weight pipeline sits here, so the weights reach the 2P slices from
  // flops of this module. It resets to the pure delay, as the rest of the pipeline does.
  logic [3:0][WEIGHT_W-1:0] farrow_weight_q;
  logic                     farrow_back_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      farrow_weight_q <= {WEIGHT_W'(0), WEIGHT_W'(0), WEIGHT_W'(ONE), WEIGHT_W'(0)};
      farrow_back_q   <= 1'b0;
    end else begin
      farrow_weight_q <= farrow_weight;
      farrow_back_q   <= farrow_back;
    end
  end

  // HISTORY
  kd_smp_t [HIST-1:0]    farrow_hist_data;
  kd_smp_t [HIST+T2-1:0] farrow_window_data;

  always_ff @(posedge clk) begin
    farrow_hist_data <= farrow_in_data[T2-1:T2-HIST];
  end

  assign farrow_window_data = {farrow_in_data, farrow_hist_data};

  // OUTPUT SLICES
  // Output i interpolates at i - 2 + t, from samples i-3..i, or at i - 3 + t from i-4..i-1.
  for (genvar out = 0; out < T2; out++) begin : g_out
    kd_timing_farrow_sample #(
        .WEIGHT_W(WEIGHT_W)
    ) u_sample (
        .clk               (clk),
        .sample_in_data    (farrow_window_data[out+HIST:out]),
        .sample_weight     (farrow_weight_q),
        .sample_back       (farrow_back_q),
        .sample_out_data_s2(farrow_out_data_s2[out]),
        .sample_out_sat_s2 (farrow_out_sat_s2[out])
    );
  end

endmodule
