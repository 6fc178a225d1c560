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

  if (WORD_PAD < 1 || OUT_STAGES < 2 || COEF_FILLS + 4 > COEF_READ_STAGE) begin : g_depth_check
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
  logic                   cdcomp_coef_read_bank;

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
      .scan_coef_read_bank (cdcomp_coef_read_bank),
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
  kd_cdcomp_coef_t [N-1:0] coef_mult_bank0;
  kd_cdcomp_coef_t [N-1:0] coef_mult_bank1;
  // verilator lint_off UNUSEDSIGNAL
  // Bank controls are read by the bound checker only.
  logic                    cdcomp_coef_write;
  logic                    cdcomp_coef_write_bank;
  // verilator lint_on UNUSEDSIGNAL

  kd_cdcomp_coef u_coef (
      .clk            (clk),
      .rst_n          (rst_n),
      .coef_cd        (cdcomp_coef_cd),
      .coef_start     (cdcomp_coef_start),
      .coef_read_bank (cdcomp_coef_read_bank),
      .coef_bank0_data(coef_mult_bank0),
      .coef_bank1_data(coef_mult_bank1),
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
  kd_cdcomp_data_t [NPOL-1:0][N-1:0] mult_ifft_bins;
  logic            [   N-1:0]        bins_clip_q;

  for (genvar bin = 0; bin < N; bin++) begin : g_bin
    kd_cdcomp_data_t [NPOL-1:0] fft_bin;
    kd_cdcomp_data_t [NPOL-1:0] ifft_bin;
    kd_bin_t         [NPOL-1:0] timing_bin;

    for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
      assign fft_bin[pol] = fft_mult_bins[pol][bin];
      assign mult_ifft_bins[pol][bin] = ifft_bin[pol];
      assign cdcomp_timing_bins[pol][bin] = timing_bin[pol];
    end

    kd_cdcomp_bin u_bin (
        .clk               (clk),
        .bank_bin_coef0    (coef_mult_bank0[bin]),
        .bank_bin_coef1    (coef_mult_bank1[bin]),
        .scan_bin_read_bank(cdcomp_coef_read_bank),
        .fft_bin_data      (fft_bin),
        .bin_ifft_data     (ifft_bin),
        .bin_timing_data   (timing_bin),
        .bin_timing_clip   (bins_clip_q[bin])
    );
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
  // Keep the middle S samples, round to the input LSB and saturate to SMP_W. The keep slices hold
  // the first output register, and the saturation flag is reduced one register later.
  kd_smp_t [    NPOL-1:0][   S-1:0]        out_sample_q;
  logic    [       S-1:0]                  out_clip_q;
  kd_smp_t [OUT_STAGES:2][NPOL-1:0][S-1:0] out_q;
  logic    [OUT_STAGES:2]                  out_sat_q;

  for (genvar sample = 0; sample < S; sample++) begin : g_keep
    kd_cdcomp_data_t [NPOL-1:0] ifft_sample;
    kd_smp_t         [NPOL-1:0] kept_sample;

    for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
      assign ifft_sample[pol] = ifft_out_block[pol][KEEP_FIRST+sample];
      assign out_sample_q[pol][sample] = kept_sample[pol];
    end

    kd_cdcomp_keep u_keep (
        .clk            (clk),
        .ifft_keep_data (ifft_sample),
        .keep_out_sample(kept_sample),
        .keep_out_clip  (out_clip_q[sample])
    );
  end

  always_ff @(posedge clk) begin
    out_q[2]     <= out_sample_q;
    out_sat_q[2] <= |out_clip_q;
    for (int stage = 3; stage <= OUT_STAGES; stage++) begin
      out_q[stage]     <= out_q[stage-1];
      out_sat_q[stage] <= out_sat_q[stage-1];
    end
  end

  assign cdcomp_timing_data = out_q[OUT_STAGES];

  // SATURATION EVENT
  // Counted on clean words only, because unclean words may carry unknown history after reset.
  // The bin flags are registers in the bin slices, so their reduction reaches the port without a
  // register of its own to keep the event in the clock of its bins.
  assign cdcomp_ctrl_sat = (out_sat_q[OUT_STAGES] & cdcomp_timing_sb.clean)
                           | (|bins_clip_q & cdcomp_timing_bins_sb.clean);

endmodule
