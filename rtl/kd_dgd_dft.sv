// Equalizer taps transformed to seven frequencies for the DGD engine, one tap per clock.
module kd_dgd_dft
  import kd_pkg::*;
#(
    parameter  int PASSES    = 4,
    parameter  int PASS_STEP = 3,
    parameter  int DFT_W     = 31,
    localparam int ENTRIES   = NPOL * NPOL,
    localparam int FREQS     = 2 * PASSES - 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          dgd_dft_start,
    input  kd_tap_t [ NPOL-1:0][   NPOL-1:0][   NTAP-1:0] dgd_dft_taps,
    input  logic    [ NPOL-1:0][        2:0]              dgd_dft_align,
    input  logic                                          dgd_dft_issue,
    output logic    [FREQS-1:0][ENTRIES-1:0][2*DFT_W-1:0] dft_dgd_sums    // re, im
);

  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int TAP_INDEX_W = $clog2(NTAP);
  localparam int PASS_W = $clog2(PASSES);
  localparam int FREQ_W = $clog2(FREQS);
  localparam int FREQ_CENTRE = PASSES - 1;
  localparam int CIRCLE = 40;  // twiddle phase steps per turn
  localparam int TWIDDLE_INDEX_W = $clog2(CIRCLE);
  localparam int LEVEL_W = $clog2(CIRCLE / 4 + 1);
  localparam int TWIDDLE_W = 16;  // 1.0 = 2^14
  localparam int TWIDDLE_PROD_W = TAP_W + TWIDDLE_W;
  localparam int ALIGN_W = 3;
  localparam int ALIGN_MAX = 2;
  localparam int OFFSET_W = 8;  // holds 6 x pass x align, -36 to 36

  typedef struct packed {
    logic signed [DFT_W-1:0] re;
    logic signed [DFT_W-1:0] im;
  } dft_t;

  // TWIDDLES
  // cos(k pi / 20) for k = 0 to 10 in Q1.14
  localparam logic signed [TWIDDLE_W-1:0] COS_LEVEL[11] = '{
      16'sd16384,
      16'sd16182,
      16'sd15582,
      16'sd14598,
      16'sd13255,
      16'sd11585,
      16'sd9630,
      16'sd7438,
      16'sd5063,
      16'sd2563,
      16'sd0
  };

  function automatic logic signed [TWIDDLE_W-1:0] twiddle_cos(
      input logic [TWIDDLE_INDEX_W-1:0] index);
    logic [LEVEL_W-1:0] level;
    if (index <= TWIDDLE_INDEX_W'(10)) begin
      level = LEVEL_W'(index);
    end else if (index <= TWIDDLE_INDEX_W'(20)) begin
      level = LEVEL_W'(TWIDDLE_INDEX_W'(20) - index);
    end else if (index <= TWIDDLE_INDEX_W'(30)) begin
      level = LEVEL_W'(index - TWIDDLE_INDEX_W'(20));
    end else begin
      level = LEVEL_W'(TWIDDLE_INDEX_W'(CIRCLE) - index);
    end
    return (index > TWIDDLE_INDEX_W'(10) && index < TWIDDLE_INDEX_W'(30)) ? -COS_LEVEL[level]
        : COS_LEVEL[level];
  endfunction

  function automatic logic [TWIDDLE_INDEX_W-1:0] phase_add(input logic [TWIDDLE_INDEX_W-1:0] phase,
                                                           input logic [TWIDDLE_INDEX_W-1:0] step);
    logic [TWIDDLE_INDEX_W:0] sum;
    sum = {1'b0, phase} + {1'b0, step};
    return (sum >= (TWIDDLE_INDEX_W + 1)'(CIRCLE)) ? TWIDDLE_INDEX_W'(sum - (TWIDDLE_INDEX_W + 1)'(CIRCLE)) : TWIDDLE_INDEX_W'(sum);
  endfunction

  // An aligner setting of d delays its output row by d symbols, which is tap t + 2d of the
  // filter. The row's pass k therefore starts at phase 3k x 2d instead of 0.
  function automatic logic [TWIDDLE_INDEX_W-1:0] row_phase(input logic [PASS_W-1:0] pass,
                                                           input logic signed [ALIGN_W-1:0] align);
    logic signed [OFFSET_W-1:0] offset;
    offset = OFFSET_W'(2 * PASS_STEP) * $signed({1'b0, pass}) * OFFSET_W'(align);
    return (offset < 0) ? TWIDDLE_INDEX_W'(offset + OFFSET_W'(CIRCLE)) : TWIDDLE_INDEX_W'(offset);
  endfunction

  // SNAPSHOT
  // Aligner settings outside -2..+2 are clamped as kd_mimo clamps them.
  kd_tap_t [ENTRIES-1:0][NTAP-1:0] snapshot_q;
  logic signed [NPOL-1:0][ALIGN_W-1:0] align_q;

  always_ff @(posedge clk) begin
    if (dgd_dft_start) begin
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
          snapshot_q[out_pol*NPOL+in_pol] <= dgd_dft_taps[out_pol][in_pol];
        end
        if ($signed(dgd_dft_align[out_pol]) > ALIGN_W'(ALIGN_MAX)) begin
          align_q[out_pol] <= ALIGN_W'(ALIGN_MAX);
        end else if ($signed(dgd_dft_align[out_pol]) < ALIGN_W'(-ALIGN_MAX)) begin
          align_q[out_pol] <= ALIGN_W'(-ALIGN_MAX);
        end else begin
          align_q[out_pol] <= dgd_dft_align[out_pol];
        end
      end
    end
  end

  // PASSES
  // Pass k gives W(-f) = sum w(t) exp(+j pi 0.15 k t) and W(+f) = sum w(t) exp(-j pi 0.15 k t)
  // at f = 0.15 k / T, one tap per clock. Pass 0 gives W(0) alone.
  logic [         PASS_W-1:0] dft_pass_q;
  logic [        ENTRY_W-1:0] dft_entry_q;
  logic [    TAP_INDEX_W-1:0] dft_tap_q;
  logic [TWIDDLE_INDEX_W-1:0] dft_phase_q;
  logic [        ENTRY_W-1:0] next_entry;
  logic [         PASS_W-1:0] next_pass;

  assign next_entry = dft_entry_q + 1'b1;
  assign next_pass  = (dft_entry_q == ENTRY_W'(ENTRIES - 1)) ? dft_pass_q + 1'b1 : dft_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_pass_q  <= '0;
      dft_entry_q <= '0;
      dft_tap_q   <= '0;
      dft_phase_q <= '0;
    end else if (dgd_dft_start) begin
      dft_pass_q  <= '0;
      dft_entry_q <= '0;
      dft_tap_q   <= '0;
      dft_phase_q <= '0;
    end else if (dgd_dft_issue) begin
      if (dft_tap_q == TAP_INDEX_W'(NTAP - 1)) begin
        dft_tap_q   <= '0;
        dft_phase_q <= row_phase(next_pass, align_q[next_entry/ENTRY_W'(NPOL)]);
        dft_entry_q <= next_entry;
        dft_pass_q  <= next_pass;
      end else begin
        dft_tap_q   <= dft_tap_q + 1'b1;
        dft_phase_q <= phase_add(dft_phase_q, TWIDDLE_INDEX_W'(PASS_STEP * dft_pass_q));
      end
    end
  end

  logic valid_d1, valid_d2, valid_d3;
  logic first_d1, first_d2, first_d3;
  logic [ENTRY_W-1:0] entry_d1, entry_d2, entry_d3;
  logic [PASS_W-1:0] pass_d1, pass_d2, pass_d3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
      valid_d3 <= 1'b0;
      first_d1 <= 1'b0;
      entry_d1 <= '0;
      pass_d1  <= '0;
      first_d2 <= 1'b0;
      entry_d2 <= '0;
      pass_d2  <= '0;
      first_d3 <= 1'b0;
      entry_d3 <= '0;
      pass_d3  <= '0;
    end else begin
      valid_d1 <= dgd_dft_issue;
      valid_d2 <= valid_d1;
      valid_d3 <= valid_d2;
      first_d1 <= dft_tap_q == '0;
      entry_d1 <= dft_entry_q;
      pass_d1  <= dft_pass_q;
      first_d2 <= first_d1;
      entry_d2 <= entry_d1;
      pass_d2  <= pass_d1;
      first_d3 <= first_d2;
      entry_d3 <= entry_d2;
      pass_d3  <= pass_d2;
    end
  end

  // tap and twiddles
  kd_tap_t tap_d1;
  logic signed [TWIDDLE_W-1:0] cos_d1;
  logic signed [TWIDDLE_W-1:0] sin_d1;

  always_ff @(posedge clk) begin
    tap_d1 <= snapshot_q[dft_entry_q][dft_tap_q];
    cos_d1 <= twiddle_cos(dft_phase_q);
    sin_d1 <= twiddle_cos(phase_add(dft_phase_q, TWIDDLE_INDEX_W'(CIRCLE * 3 / 4)));
  end

  // four products, alone in their stage
  logic signed [TWIDDLE_PROD_W-1:0] re_cos_d2, im_cos_d2, re_sin_d2, im_sin_d2;

  always_ff @(posedge clk) begin
    re_cos_d2 <= tap_d1.re * cos_d1;
    im_cos_d2 <= tap_d1.im * cos_d1;
    re_sin_d2 <= tap_d1.re * sin_d1;
    im_sin_d2 <= tap_d1.im * sin_d1;
  end

  // terms of both frequencies
  dft_t term1_d3;
  dft_t term2_d3;

  always_ff @(posedge clk) begin
    term1_d3.re <= DFT_W'(re_cos_d2) - DFT_W'(im_sin_d2);
    term1_d3.im <= DFT_W'(im_cos_d2) + DFT_W'(re_sin_d2);
    term2_d3.re <= DFT_W'(re_cos_d2) + DFT_W'(im_sin_d2);
    term2_d3.im <= DFT_W'(im_cos_d2) - DFT_W'(re_sin_d2);
  end

  // accumulation, frequency index FREQ_CENTRE -/+ pass
  dft_t [ FREQS-1:0][ENTRIES-1:0] sum_q;
  logic [FREQ_W-1:0]              freq_low_d3;
  logic [FREQ_W-1:0]              freq_high_d3;

  assign freq_low_d3  = FREQ_W'(FREQ_CENTRE) - FREQ_W'(pass_d3);
  assign freq_high_d3 = FREQ_W'(FREQ_CENTRE) + FREQ_W'(pass_d3);

  always_ff @(posedge clk) begin
    if (valid_d3) begin
      if (first_d3) begin
        sum_q[freq_low_d3][entry_d3] <= term1_d3;
      end else begin
        sum_q[freq_low_d3][entry_d3].re <= sum_q[freq_low_d3][entry_d3].re + term1_d3.re;
        sum_q[freq_low_d3][entry_d3].im <= sum_q[freq_low_d3][entry_d3].im + term1_d3.im;
      end
      if (pass_d3 != '0) begin
        if (first_d3) begin
          sum_q[freq_high_d3][entry_d3] <= term2_d3;
        end else begin
          sum_q[freq_high_d3][entry_d3].re <= sum_q[freq_high_d3][entry_d3].re + term2_d3.re;
          sum_q[freq_high_d3][entry_d3].im <= sum_q[freq_high_d3][entry_d3].im + term2_d3.im;
        end
      end
    end
  end

  assign dft_dgd_sums = sum_q;

endmodule
