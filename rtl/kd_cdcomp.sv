// Overlap-save chromatic dispersion compensator with a hitless coefficient swap.
module kd_cdcomp
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kd_smp_t     [    NPOL-1:0][S-1:0] ingest_cdcomp_data,
    input  kd_sb_t                            ingest_cdcomp_sb,
    // verilator lint_off UNUSEDSIGNAL
    // Only the CD fields and the scan controls are used.
    input  kd_cfg_t                           ctrl_all_cfg,
    input  kd_seq_t                           ctrl_all_seq,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [METRIC_W-1:0]        timing_cdcomp_metric,
    input  logic                              timing_cdcomp_metric_valid,
    output kd_smp_t     [    NPOL-1:0][S-1:0] cdcomp_timing_data,
    output kd_sb_t                            cdcomp_timing_sb,
    output kd_bin_t     [    NPOL-1:0][N-1:0] cdcomp_timing_bins,
    output kd_sb_t                            cdcomp_timing_bins_sb,
    output logic                              cdcomp_timing_bins_new,
    output logic signed [    CD_W-1:0]        cdcomp_ctrl_cd_in_use,
    output logic signed [    CD_W-1:0]        cdcomp_ctrl_scan_result,
    output logic                              cdcomp_ctrl_scan_busy,
    output logic                              cdcomp_ctrl_scan_done,
    output logic                              cdcomp_ctrl_sat
);

  localparam int PRESUM_W = DATA_W + 1;
  localparam int COEF_SUM_W = COEF_W + 1;
  localparam int PRODUCT_W = DATA_W + COEF_W + 1;
  localparam int RESULT_W = PRODUCT_W + 1;
  localparam int BINS_SHIFT = COEF_FRAC + FRAC_W - 1;  // exported bins count half input LSBs
  localparam int ROUNDED_W = RESULT_W - BINS_SHIFT;
  localparam int OUT_ROUNDED_W = DATA_W - FRAC_W + 1;

  if (WORD_PAD < 1 || OUT_STAGES < 1 || COEF_FILLS + 3 > COEF_READ_STAGE) begin : g_depth_check
    $error("kd_cdcomp pipeline does not fit CDCOMP_DEPTH at this P");
  end

  function automatic kd_cdcomp_data_t widen(input kd_smp_t sample);
    widen.re = DATA_W'(sample.re) <<< FRAC_W;
    widen.im = DATA_W'(sample.im) <<< FRAC_W;
  endfunction

  // COEFFICIENT SETS AND SCAN
  logic                   cdcomp_coef_start;
  logic signed [CD_W-1:0] cdcomp_coef_cd;
  logic                   cdcomp_coef_flip;

  kd_cdcomp_scan u_scan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .scan_in_commit      (ingest_cdcomp_sb.commit),
      .scan_in_cd_value    (ctrl_all_cfg.cd_value),
      .scan_in_enable      (ctrl_all_cfg.cd_scan_enable),
      .scan_in_start       (ctrl_all_seq.scan_start),
      .scan_in_forced      (ctrl_all_seq.scan_forced),
      .scan_in_metric      (timing_cdcomp_metric),
      .scan_in_metric_valid(timing_cdcomp_metric_valid),
      .scan_coef_start     (cdcomp_coef_start),
      .scan_coef_cd        (cdcomp_coef_cd),
      .scan_coef_flip      (cdcomp_coef_flip),
      .scan_out_result     (cdcomp_ctrl_scan_result),
      .scan_out_busy       (cdcomp_ctrl_scan_busy),
      .scan_out_done       (cdcomp_ctrl_scan_done)
  );

  assign cdcomp_ctrl_cd_in_use = cdcomp_coef_cd;

  // SIDEBAND
  // A block holds the tail of the previous word, so its clean bit needs that word clean too.
  logic                    clean_last_q;
  kd_sb_t                  sb_entry;
  kd_sb_t [CDCOMP_DEPTH:1] sb_q;

  always_comb begin
    sb_entry       = ingest_cdcomp_sb;
    sb_entry.clean = ingest_cdcomp_sb.clean & clean_last_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_last_q <= 1'b0;
      sb_q         <= '0;
    end else begin
      clean_last_q <= ingest_cdcomp_sb.clean;
      sb_q[1]      <= sb_entry;
      for (int stage = 2; stage <= CDCOMP_DEPTH; stage++) begin
        sb_q[stage] <= sb_q[stage-1];
      end
    end
  end

  assign cdcomp_timing_sb      = sb_q[CDCOMP_DEPTH];
  assign cdcomp_timing_bins_sb = sb_q[BINS_DEPTH];

  // INPUT WORDS AND OVERLAP
  kd_smp_t [WORD_PAD:1][   NPOL-1:0][S-1:0] word_q;
  kd_smp_t [  NPOL-1:0][OVERLAP-1:0]        history_q;

  always_ff @(posedge clk) begin
    word_q[1] <= ingest_cdcomp_data;
    for (int stage = 2; stage <= WORD_PAD; stage++) begin
      word_q[stage] <= word_q[stage-1];
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      history_q[pol] <= word_q[WORD_PAD][pol][S-1-:OVERLAP];
    end
  end

  // FORWARD TRANSFORM
  kd_cdcomp_data_t [NPOL-1:0][N-1:0] word_fft_block;
  kd_cdcomp_data_t [NPOL-1:0][N-1:0] fft_mult_bins;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_forward
    for (genvar point = 0; point < N; point++) begin : g_point
      if (point < OVERLAP) begin : g_history
        assign word_fft_block[pol][point] = widen(history_q[pol][point]);
      end else begin : g_word
        assign word_fft_block[pol][point] = widen(word_q[WORD_PAD][pol][point-OVERLAP]);
      end
    end

    kd_cdcomp_fft #(
        .INVERSE(1'b0)
    ) u_fft (
        .clk         (clk),
        .fft_data_in (word_fft_block[pol]),
        .fft_data_out(fft_mult_bins[pol])
    );
  end

  // COEFFICIENTS
  kd_cdcomp_coef_t [N-1:0] coef_mult_data;
  // verilator lint_off UNUSEDSIGNAL
  // Bank controls are read by the bound checker only.
  logic                    cdcomp_coef_read_bank;
  logic                    cdcomp_coef_write;
  logic                    cdcomp_coef_write_bank;
  // verilator lint_on UNUSEDSIGNAL

  kd_cdcomp_coef u_coef (
      .clk            (clk),
      .rst_n          (rst_n),
      .coef_cd        (cdcomp_coef_cd),
      .coef_start     (cdcomp_coef_start),
      .coef_flip      (cdcomp_coef_flip),
      .coef_data      (coef_mult_data),
      .coef_read_bank (cdcomp_coef_read_bank),
      .coef_write     (cdcomp_coef_write),
      .coef_write_bank(cdcomp_coef_write_bank)
  );

  // NEW SET FLAG
  // Follows the flip block from the bank read to the exported bins.
  logic [BINS_DEPTH-COEF_READ_STAGE:1] new_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_set_q <= '0;
    end else begin
      new_set_q <= {new_set_q[BINS_DEPTH-COEF_READ_STAGE-1:1], cdcomp_coef_flip};
    end
  end

  assign cdcomp_timing_bins_new = new_set_q[BINS_DEPTH-COEF_READ_STAGE];

  // BIN MULTIPLY
  // Three multiplies: re = c(a+b) - b(c+d), im = c(a+b) + a(d-c).
  // Elements of packed arrays are only signed through a signed named type.
  typedef logic signed [DATA_W-1:0] data_word_t;
  typedef logic signed [PRESUM_W-1:0] presum_word_t;
  typedef logic signed [COEF_W-1:0] coef_word_t;
  typedef logic signed [COEF_SUM_W-1:0] coef_sum_word_t;
  typedef logic signed [PRODUCT_W-1:0] product_word_t;
  typedef logic signed [RESULT_W-1:0] result_word_t;

  data_word_t      [NPOL-1:0][N-1:0] mult_re_s1;
  data_word_t      [NPOL-1:0][N-1:0] mult_im_s1;
  presum_word_t    [NPOL-1:0][N-1:0] mult_presum_s1;
  coef_word_t      [   N-1:0]        coef_re_s1;
  coef_sum_word_t  [   N-1:0]        coef_diff_s1;
  coef_sum_word_t  [   N-1:0]        coef_sum_s1;
  product_word_t   [NPOL-1:0][N-1:0] mult_common_s2;
  product_word_t   [NPOL-1:0][N-1:0] mult_re_s2;
  product_word_t   [NPOL-1:0][N-1:0] mult_im_s2;
  result_word_t    [NPOL-1:0][N-1:0] mult_result_re;
  result_word_t    [NPOL-1:0][N-1:0] mult_result_im;
  kd_cdcomp_data_t [NPOL-1:0][N-1:0] mult_ifft_bins;
  logic            [NPOL-1:0][N-1:0] bins_clip;
  logic                              bins_sat_q;

  always_ff @(posedge clk) begin
    for (int bin = 0; bin < N; bin++) begin
      coef_re_s1[bin] <= coef_mult_data[bin].re;
      coef_diff_s1[bin] <= COEF_SUM_W'(coef_mult_data[bin].im) - COEF_SUM_W'(coef_mult_data[bin].re);
      coef_sum_s1[bin] <= COEF_SUM_W'(coef_mult_data[bin].im) + COEF_SUM_W'(coef_mult_data[bin].re);
      for (int pol = 0; pol < NPOL; pol++) begin
        mult_re_s1[pol][bin] <= fft_mult_bins[pol][bin].re;
        mult_im_s1[pol][bin] <= fft_mult_bins[pol][bin].im;
        mult_presum_s1[pol][bin] <= PRESUM_W'(fft_mult_bins[pol][bin].re)
                                    + PRESUM_W'(fft_mult_bins[pol][bin].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int bin = 0; bin < N; bin++) begin
        mult_common_s2[pol][bin] <= PRODUCT_W'(coef_re_s1[bin]) * PRODUCT_W'(mult_presum_s1[pol][bin]);
        mult_re_s2[pol][bin] <= PRODUCT_W'(coef_sum_s1[bin]) * PRODUCT_W'(mult_im_s1[pol][bin]);
        mult_im_s2[pol][bin] <= PRODUCT_W'(coef_diff_s1[bin]) * PRODUCT_W'(mult_re_s1[pol][bin]);
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int bin = 0; bin < N; bin++) begin
        mult_result_re[pol][bin] = RESULT_W'(mult_common_s2[pol][bin]) - RESULT_W'(mult_re_s2[pol][bin]);
        mult_result_im[pol][bin] = RESULT_W'(mult_common_s2[pol][bin]) + RESULT_W'(mult_im_s2[pol][bin]);
      end
    end
  end

  // Internal bins keep FRAC_W fraction bits, exported bins are rounded to half an input LSB and
  // saturated to BIN_W. The internal bins drop their top bits without a check because the range
  // bound of the unit note keeps them inside DATA_W.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [DATA_W-1:0] round_bin(input logic signed [RESULT_W-1:0] value);
    logic signed [RESULT_W-1:0] rounded;
    rounded = (value + (RESULT_W'(1) <<< (COEF_FRAC - 1))) >>> COEF_FRAC;
    return rounded[DATA_W-1:0];
  endfunction

  function automatic logic signed [ROUNDED_W-1:0] round_export(
      input logic signed [RESULT_W-1:0] value);
    logic signed [RESULT_W-1:0] rounded;
    rounded = (value + (RESULT_W'(1) <<< (BINS_SHIFT - 1))) >>> BINS_SHIFT;
    return rounded[ROUNDED_W-1:0];
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  localparam logic signed [ROUNDED_W-1:0] BIN_MAX = ROUNDED_W'((1 << (BIN_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] BIN_MIN = -ROUNDED_W'(1 << (BIN_W - 1));

  function automatic logic bin_outside(input logic signed [ROUNDED_W-1:0] value);
    return (value > BIN_MAX) || (value < BIN_MIN);
  endfunction

  function automatic logic signed [BIN_W-1:0] clip_bin(input logic signed [ROUNDED_W-1:0] value);
    if (value > BIN_MAX) begin
      return BIN_MAX[BIN_W-1:0];
    end else if (value < BIN_MIN) begin
      return BIN_MIN[BIN_W-1:0];
    end
    return value[BIN_W-1:0];
  endfunction

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int bin = 0; bin < N; bin++) begin
        bins_clip[pol][bin] = bin_outside(round_export(mult_result_re[pol][bin])) ||
            bin_outside(round_export(mult_result_im[pol][bin]));
      end
    end
  end

  always_ff @(posedge clk) begin
    bins_sat_q <= |bins_clip;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int bin = 0; bin < N; bin++) begin
        mult_ifft_bins[pol][bin].re     <= round_bin(mult_result_re[pol][bin]);
        mult_ifft_bins[pol][bin].im     <= round_bin(mult_result_im[pol][bin]);
        cdcomp_timing_bins[pol][bin].re <= clip_bin(round_export(mult_result_re[pol][bin]));
        cdcomp_timing_bins[pol][bin].im <= clip_bin(round_export(mult_result_im[pol][bin]));
      end
    end
  end

  // INVERSE TRANSFORM
  kd_cdcomp_data_t [NPOL-1:0][N-1:0] ifft_out_block;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_inverse
    kd_cdcomp_fft #(
        .INVERSE(1'b1)
    ) u_ifft (
        .clk         (clk),
        .fft_data_in (mult_ifft_bins[pol]),
        .fft_data_out(ifft_out_block[pol])
    );
  end

  // OUTPUT
  // Keep the middle S samples, round to the input LSB and saturate to SMP_W.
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

  kd_smp_t [    NPOL-1:0][   S-1:0]        out_sample;
  logic    [    NPOL-1:0][   S-1:0]        out_clip;
  kd_smp_t [OUT_STAGES:1][NPOL-1:0][S-1:0] out_q;
  logic    [OUT_STAGES:1]                  out_sat_q;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int sample = 0; sample < S; sample ++) begin
        out_sample[pol][sample].re =
            clip_sample(round_sample(ifft_out_block[pol][KEEP_FIRST+sample].re));
        out_sample[pol][sample].im =
            clip_sample(round_sample(ifft_out_block[pol][KEEP_FIRST+sample].im));
        out_clip[pol][sample] =
            sample_outside(round_sample(ifft_out_block[pol][KEEP_FIRST+sample].re)) ||
            sample_outside(round_sample(ifft_out_block[pol][KEEP_FIRST+sample].im));
      end
    end
  end

  always_ff @(posedge clk) begin
    out_q[1]     <= out_sample;
    out_sat_q[1] <= |out_clip;
    for (int stage = 2; stage <= OUT_STAGES; stage++) begin
      out_q[stage]     <= out_q[stage-1];
      out_sat_q[stage] <= out_sat_q[stage-1];
    end
  end

  assign cdcomp_timing_data = out_q[OUT_STAGES];

  // SATURATION EVENT
  // Counted on clean words only, because unclean words may carry unknown history after reset.
  assign cdcomp_ctrl_sat = (out_sat_q[OUT_STAGES] & cdcomp_timing_sb.clean)
                           | (bins_sat_q & cdcomp_timing_bins_sb.clean);

endmodule
