module kd_tb_chain
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_sync_n,

    // ports of kd_top
    input logic                                       adc_valid,
    input logic                                       adc_tag,
    input kd_adc_t     [                       S-1:0] adc_xi,
    input kd_adc_t     [                       S-1:0] adc_xq,
    input kd_adc_t     [                       S-1:0] adc_yi,
    input kd_adc_t     [                       S-1:0] adc_yq,
    input logic signed [                CLKCTL_W-1:0] clkctl_word,
    input logic                                       m_axis_tvalid,
    input logic        [NPOL*P*LLR_PER_SYM*LLR_W-1:0] m_axis_tdata,
    input logic        [                     2*P+1:0] m_axis_tuser,

    // control units into the data path
    input kd_cfg_t                                           ctrl_all_cfg,
    input kd_seq_t                                           ctrl_all_seq,
    input logic                                              ctrl_ingest_commit,
    input logic signed [   COG_W-1:0]                        adapt_timing_cog,
    input kd_tap_t     [    NPOL-1:0][   NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    input logic                                              adapt_mimo_taps_load,
    input logic        [SF_POS_W-1:0]                        frame_mimo_pos,
    input logic                                              frame_mimo_pos_valid,
    input logic        [    NPOL-1:0][        2:0]           frame_mimo_align,
    input logic        [         1:0]                        frame_cpr_ref_map,
    input logic        [    NPOL-1:0][        1:0]           frame_cpr_quadrant,
    input logic                                              frame_cpr_quadrant_valid,
    input logic                                              frame_demap_swap,
    input logic                                              frame_demap_conj,
    input logic        [    NPOL-1:0][SCALE_W-1:0]           frame_demap_scale,
    input logic                                              frame_demap_locked,
    input logic signed [   NCO_W-1:0]                        frame_foe_coarse_inc,
    input logic                                              frame_foe_coarse_valid,
    input logic signed [   NCO_W-1:0]                        foe_ctrl_inc,
    input logic        [         7:0]                        cpr_ctrl_slips,

    // unit boundaries
    input kd_smp_t [NPOL-1:0][ S-1:0] ingest_cdcomp_data,
    input kd_sb_t                     ingest_cdcomp_sb,
    input kd_smp_t [NPOL-1:0][ S-1:0] cdcomp_timing_data,
    input kd_sb_t                     cdcomp_timing_sb,
    input kd_bin_t [NPOL-1:0][ N-1:0] cdcomp_timing_bins,
    input kd_sb_t                     cdcomp_timing_bins_sb,
    input kd_smp_t [NPOL-1:0][T2-1:0] timing_mimo_data,
    input kd_sb_t                     timing_mimo_sb,
    input kd_sym_t [NPOL-1:0][ P-1:0] mimo_foe_data,
    input kd_sb_t                     mimo_foe_sb,
    input kd_sym_t [NPOL-1:0][ P-1:0] foe_cpr_data,
    input kd_sb_t                     foe_cpr_sb,
    input kd_sym_t [NPOL-1:0][ P-1:0] cpr_demap_data,
    input kd_sb_t                     cpr_demap_sb
);

  localparam int CFG_WORDS = 28;
  localparam int SEQ_WORDS = 6;
  localparam int FRAME_WORDS = 16;
  localparam int STATUS_WORDS = 22;
  localparam int NSTAGE = 10;

  import "DPI-C" function void kd_bx_chain_reset(input int p);
  import "DPI-C" function void kd_bx_chain_step(
    input int adc[NLANE*S],
    input int adc_sb,
    input int cfg[CFG_WORDS],
    input int seq[SEQ_WORDS],
    input int cog,
    input int taps[NPOL*NPOL*NTAP],
    input int frame[FRAME_WORDS],
    output int ingest[NPOL*S*2],
    output int cdcomp[NPOL*S*2],
    output int bin_values[NPOL*N*2],
    output int timing[NPOL*T2*2],
    output int mimo[NPOL*P*2],
    output int foe[NPOL*P*2],
    output int cpr[NPOL*P*2],
    output int llr[NPOL*P*LLR_PER_SYM],
    output int flags[2*P],
    output int status[STATUS_WORDS]
  );

  typedef enum int {
    STAGE_INGEST,
    STAGE_CDCOMP,
    STAGE_BINS,
    STAGE_TIMING,
    STAGE_CLKCTL,
    STAGE_MIMO,
    STAGE_FOE,
    STAGE_CPR,
    STAGE_OUTPUT,
    STAGE_CONTROL
  } stage_e;

  localparam string STAGE_NAME[NSTAGE] = '{
      "kd_ingest",
      "kd_cdcomp",
      "kd_cdcomp bins",
      "kd_timing",
      "kd_timing clkctl",
      "kd_mimo",
      "kd_foe",
      "kd_cpr",
      "output",
      "kd_foe increment and kd_cpr slips"
  };

  // MODEL WORDS
  int adc_word[NLANE*S];
  int cfg_word[CFG_WORDS];
  int seq_word[SEQ_WORDS];
  int tap_word[NPOL*NPOL*NTAP];
  int frame_word[FRAME_WORDS];
  int ingest_model[NPOL*S*2];
  int cdcomp_model[NPOL*S*2];
  int bins_model[NPOL*N*2];
  int timing_model[NPOL*T2*2];
  int mimo_model[NPOL*P*2];
  int foe_model[NPOL*P*2];
  int cpr_model[NPOL*P*2];
  int llr_model[NPOL*P*LLR_PER_SYM];
  int flag_model[2*P];
  int status[STATUS_WORDS];
  kd_sb_t adc_sb;

  // OUTPUT REGISTER OF THE MODEL
  int out_llr[NPOL*P*LLR_PER_SYM];
  int out_flags[2*P];
  bit out_valid;
  bit out_locked;
  bit out_tag;
  bit out_locked_known;

  // COUNTS
  bit enabled;
  bit reset_seen;  // the models start from a reset of the design
  longint clock_index;
  longint beats;
  longint llrs;
  longint mismatches;
  longint valid_words_in;
  bit nothing_reported;
  longint skipped[NSTAGE];
  longint first_clock[NSTAGE];
  longint stage_mismatches[NSTAGE];

  // first divergence of the current clock
  bit clock_failed;
  string clock_case;

  initial begin
    enabled = $test$plusargs("chain");
    beats = 0;
    llrs = 0;
    mismatches = 0;
    valid_words_in = 0;
    nothing_reported = 1'b0;
    reset_seen = 1'b0;
    clock_index = 0;
    out_valid = 1'b0;
    for (int stage = 0; stage < NSTAGE; stage++) begin
      skipped[stage] = 0;
      first_clock[stage] = -1;
      stage_mismatches[stage] = 0;
    end
    if (enabled) $display("chain: bit-exact chain check enabled at P %0d", P);
  end

  // COMPARISON
  function automatic void check_value(input stage_e stage, input string what, input int expected,
                                      input int seen);
    if (expected == seen) return;
    mismatches++;
    stage_mismatches[stage]++;
    if (first_clock[stage] < 0) begin
      first_clock[stage] = clock_index;
      $display("chain: first mismatch in %s at clock %0d", STAGE_NAME[stage], clock_index);
    end
    if (clock_failed) return;
    clock_failed = 1'b1;
    clock_case = $sformatf(
        "chain clock %0d unit %s lane %s expected %0d seen %0d",
        clock_index,
        STAGE_NAME[stage],
        what,
        expected,
        seen
    );
  endfunction

  function automatic string lane_name(input int pol, input int lane, input int part);
    return $sformatf("%s%0d.%s", pol == 0 ? "X" : "Y", lane, part == 0 ? "re" : "im");
  endfunction

  function automatic void check_sideband(input stage_e stage, input int expected, input int seen);
    check_value(stage, "sideband", expected, seen);
  endfunction

  function automatic void check_samples(input stage_e stage, input bit defined,
                                        input int expected[], input int seen[]);
    int count = seen.size() / (2 * NPOL);
    if (!defined) begin
      skipped[stage]++;
      return;
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < count; lane++) begin
        for (int part = 0; part < 2; part++) begin
          int index = 2 * (pol * count + lane) + part;
          if (expected[index] != seen[index])
            check_value(stage, lane_name(pol, lane, part), expected[index], seen[index]);
        end
      end
    end
  endfunction

  // Errors go to the testbench count, so the run ends with TEST FAILED. A $error here would
  // stop Verilator at the first case, before the count and the other units are seen.
  function automatic void fail(input string message);
    tb_top.tb_error(message);
  endfunction

  // DESIGN WORDS
  function automatic void gather_inputs();
    for (int index = 0; index < S; index++) begin
      adc_word[0*S+index] = int'(adc_xi[index]);
      adc_word[1*S+index] = int'(adc_xq[index]);
      adc_word[2*S+index] = int'(adc_yi[index]);
      adc_word[3*S+index] = int'(adc_yq[index]);
    end

    for (int lane = 0; lane < NLANE; lane++) begin
      cfg_word[lane]   = int'(ctrl_all_cfg.deskew[lane]);
      cfg_word[4+lane] = int'(ctrl_all_cfg.iq_skew[lane]);
    end
    cfg_word[8]  = int'(ctrl_all_cfg.dc_enable);
    cfg_word[9]  = int'(ctrl_all_cfg.agc_enable);
    cfg_word[10] = int'(ctrl_all_cfg.iq_enable);
    cfg_word[11] = int'(ctrl_all_cfg.agc_target);
    cfg_word[12] = int'(ctrl_all_cfg.agc_shift);
    cfg_word[13] = int'(ctrl_all_cfg.los_threshold);
    cfg_word[14] = int'(ctrl_all_cfg.los_count);
    cfg_word[15] = int'(ctrl_all_cfg.cd_value);
    cfg_word[16] = int'(ctrl_all_cfg.timing_enable);
    cfg_word[17] = int'(ctrl_all_cfg.timing_kp_shift);
    cfg_word[18] = int'(ctrl_all_cfg.timing_ki_shift);
    cfg_word[19] = int'(ctrl_all_cfg.foe_inc);
    cfg_word[20] = int'(ctrl_all_cfg.mode_16qam);
    cfg_word[21] = int'(ctrl_all_cfg.cpr_enable);
    cfg_word[22] = int'(ctrl_all_cfg.llr_scale_auto);
    cfg_word[23] = int'(ctrl_all_cfg.llr_scale);
    cfg_word[24] = int'(ctrl_all_cfg.foe_track_enable);
    cfg_word[25] = int'(ctrl_all_cfg.foe_kp_shift);
    cfg_word[26] = int'(ctrl_all_cfg.foe_ki_shift);
    cfg_word[27] = int'(ctrl_all_cfg.cd_scan_enable);

    seq_word[0]  = int'(ctrl_all_seq.freeze);
    seq_word[1]  = int'(ctrl_all_seq.timing_track);
    seq_word[2]  = int'(ctrl_all_seq.reacquire);
    seq_word[3]  = int'(ctrl_all_seq.foe_track);
    seq_word[4]  = int'(ctrl_all_seq.scan_start);
    seq_word[5]  = int'(ctrl_all_seq.scan_forced);

    for (int out_pol = 0; out_pol < NPOL; out_pol++)
    for (int in_pol = 0; in_pol < NPOL; in_pol++)
    for (int tap = 0; tap < NTAP; tap++)
    tap_word[(out_pol*NPOL+in_pol)*NTAP+tap] = int'(adapt_mimo_taps[out_pol][in_pol][tap]);

    frame_word[0]  = int'(adapt_mimo_taps_load);
    frame_word[1]  = int'(frame_mimo_align[0]);
    frame_word[2]  = int'(frame_mimo_align[1]);
    frame_word[3]  = int'(frame_mimo_pos);
    frame_word[4]  = int'(frame_mimo_pos_valid);
    frame_word[5]  = int'(frame_cpr_ref_map);
    frame_word[6]  = int'(frame_cpr_quadrant[0]);
    frame_word[7]  = int'(frame_cpr_quadrant[1]);
    frame_word[8]  = int'(frame_cpr_quadrant_valid);
    frame_word[9]  = int'(frame_demap_swap);
    frame_word[10] = int'(frame_demap_conj);
    frame_word[11] = int'(frame_demap_scale[0]);
    frame_word[12] = int'(frame_demap_scale[1]);
    frame_word[13] = int'(frame_demap_locked);
    frame_word[14] = int'(frame_foe_coarse_inc);
    frame_word[15] = int'(frame_foe_coarse_valid);
  endfunction

  function automatic void compare_boundaries();
    int seen_smp [ NPOL*S*2];
    int seen_bins[ NPOL*N*2];
    int seen_t2  [NPOL*T2*2];
    int seen_sym [ NPOL*P*2];

    // INGEST
    for (int pol = 0; pol < NPOL; pol++)
    for (int lane = 0; lane < S; lane++) begin
      seen_smp[2*(pol*S+lane)]   = int'(ingest_cdcomp_data[pol][lane].re);
      seen_smp[2*(pol*S+lane)+1] = int'(ingest_cdcomp_data[pol][lane].im);
    end
    check_sideband(STAGE_INGEST, status[0], int'(ingest_cdcomp_sb));
    check_samples(STAGE_INGEST, status[1] != 0, ingest_model, seen_smp);

    // CD COMPENSATION
    for (int pol = 0; pol < NPOL; pol++)
    for (int lane = 0; lane < S; lane++) begin
      seen_smp[2*(pol*S+lane)]   = int'(cdcomp_timing_data[pol][lane].re);
      seen_smp[2*(pol*S+lane)+1] = int'(cdcomp_timing_data[pol][lane].im);
    end
    check_sideband(STAGE_CDCOMP, status[2], int'(cdcomp_timing_sb));
    check_samples(STAGE_CDCOMP, status[3] != 0, cdcomp_model, seen_smp);

    for (int pol = 0; pol < NPOL; pol++)
    for (int bin = 0; bin < N; bin++) begin
      seen_bins[2*(pol*N+bin)]   = int'(cdcomp_timing_bins[pol][bin].re);
      seen_bins[2*(pol*N+bin)+1] = int'(cdcomp_timing_bins[pol][bin].im);
    end
    check_sideband(STAGE_BINS, status[4], int'(cdcomp_timing_bins_sb));
    check_samples(STAGE_BINS, status[5] != 0, bins_model, seen_bins);

    // TIMING
    for (int pol = 0; pol < NPOL; pol++)
    for (int lane = 0; lane < T2; lane++) begin
      seen_t2[2*(pol*T2+lane)]   = int'(timing_mimo_data[pol][lane].re);
      seen_t2[2*(pol*T2+lane)+1] = int'(timing_mimo_data[pol][lane].im);
    end
    check_sideband(STAGE_TIMING, status[6], int'(timing_mimo_sb));
    check_samples(STAGE_TIMING, status[7] != 0, timing_model, seen_t2);
    check_value(STAGE_CLKCTL, "clkctl_word", status[14], int'(clkctl_word));

    // EQUALIZER
    for (int pol = 0; pol < NPOL; pol++)
    for (int lane = 0; lane < P; lane++) begin
      seen_sym[2*(pol*P+lane)]   = int'(mimo_foe_data[pol][lane].re);
      seen_sym[2*(pol*P+lane)+1] = int'(mimo_foe_data[pol][lane].im);
    end
    check_sideband(STAGE_MIMO, status[8], int'(mimo_foe_sb));
    check_samples(STAGE_MIMO, status[9] != 0, mimo_model, seen_sym);

    // FREQUENCY OFFSET
    for (int pol = 0; pol < NPOL; pol++)
    for (int lane = 0; lane < P; lane++) begin
      seen_sym[2*(pol*P+lane)]   = int'(foe_cpr_data[pol][lane].re);
      seen_sym[2*(pol*P+lane)+1] = int'(foe_cpr_data[pol][lane].im);
    end
    check_sideband(STAGE_FOE, status[10], int'(foe_cpr_sb));
    check_samples(STAGE_FOE, status[11] != 0, foe_model, seen_sym);

    // CARRIER PHASE
    for (int pol = 0; pol < NPOL; pol++)
    for (int lane = 0; lane < P; lane++) begin
      seen_sym[2*(pol*P+lane)]   = int'(cpr_demap_data[pol][lane].re);
      seen_sym[2*(pol*P+lane)+1] = int'(cpr_demap_data[pol][lane].im);
    end
    check_sideband(STAGE_CPR, status[12], int'(cpr_demap_sb));
    check_samples(STAGE_CPR, status[13] != 0, cpr_model, seen_sym);

    // LOOP OUTPUTS
    if (status[11] != 0) check_value(STAGE_CONTROL, "foe_ctrl_inc", status[19], int'(foe_ctrl_inc));
    check_value(STAGE_CONTROL, "cpr_ctrl_slips", status[20], int'(cpr_ctrl_slips));
  endfunction

  // The demap model returns the word leaving kd_demap, so the output register of kd_top is
  // modelled here and compared one clock later.
  function automatic void compare_output();
    check_value(STAGE_OUTPUT, "tvalid", int'(out_valid), int'(m_axis_tvalid));
    if (!m_axis_tvalid || !out_valid) return;
    beats++;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < P; lane++) begin
        for (int slot = 0; slot < LLR_PER_SYM; slot++) begin
          int index = (pol * P + lane) * LLR_PER_SYM + slot;
          int seen = int'($signed(m_axis_tdata[index*LLR_W+:LLR_W]));
          if (seen != out_llr[index])
            check_value(STAGE_OUTPUT, $sformatf("%s%0d.llr%0d", pol == 0 ? "X" : "Y", lane, slot),
                        out_llr[index], seen);
        end
      end
    end
    llrs += NPOL * P * LLR_PER_SYM;

    for (int lane = 0; lane < 2 * P; lane++) begin
      if (out_flags[lane] != int'(m_axis_tuser[lane]))
        check_value(STAGE_OUTPUT, $sformatf("tuser[%0d]", lane), out_flags[lane],
                    int'(m_axis_tuser[lane]));
    end
    if (out_locked_known)
      check_value(STAGE_OUTPUT, "tuser locked", int'(out_locked), int'(m_axis_tuser[2*P]));
    check_value(STAGE_OUTPUT, "tuser tag", int'(out_tag), int'(m_axis_tuser[2*P+1]));
  endfunction

  // EVERY CLOCK
  always @(posedge clk) begin
    if (enabled) begin
      clock_failed = 1'b0;
      if (!rst_sync_n) begin
        kd_bx_chain_reset(P);
        reset_seen = 1'b1;
        clock_index = 0;
        out_valid = 1'b0;
        out_tag = 1'b0;
        out_locked = 1'b0;
        out_locked_known = 1'b1;
        for (int lane = 0; lane < 2 * P; lane++) out_flags[lane] = 0;
      end else if (reset_seen) begin
        compare_output();

        gather_inputs();
        adc_sb        = SB_IDLE;
        adc_sb.valid  = adc_valid;
        adc_sb.clean  = adc_valid;
        adc_sb.tag    = adc_tag;
        adc_sb.commit = ctrl_ingest_commit;
        kd_bx_chain_step(adc_word, int'(adc_sb), cfg_word, seq_word, int'(adapt_timing_cog),
                         tap_word, frame_word, ingest_model, cdcomp_model, bins_model, timing_model,
                         mimo_model, foe_model, cpr_model, llr_model, flag_model, status);
        compare_boundaries();
        if (status[21] != 0)
          fail($sformatf("chain: kd_cdcomp decision at clock %0d within 12 clocks of the last one, not modelled",
                         clock_index));
        if (adc_valid) valid_words_in++;

        out_llr = llr_model;
        out_flags = flag_model;
        out_valid = status[16] != 0;
        out_locked = status[17] != 0;
        out_tag = status[18] != 0;
        out_locked_known = status[15] == 0;

        // Valid words have had time to reach the output, so an empty comparison is a failure.
        if (valid_words_in > longint'(LATENCY) + 64 && beats == 0 && !nothing_reported) begin
          nothing_reported = 1'b1;
          fail("chain: no valid beat reached the comparison");
        end
        clock_index++;
      end
      if (clock_failed) fail(clock_case);
    end
  end

  // SUMMARY
  final begin
    if (enabled) begin
      for (int stage = 0; stage < NSTAGE; stage++) begin
        if (first_clock[stage] >= 0)
          $display(
              "RESULT chain unit %s mismatches=%0d first_clock=%0d",
              STAGE_NAME[stage],
              stage_mismatches[stage],
              first_clock[stage]
          );
        if (skipped[stage] != 0)
          $display(
              "chain: %s words not compared (formed from words before reset): %0d",
              STAGE_NAME[stage],
              skipped[stage]
          );
      end
      $display("RESULT chain beats=%0d llrs=%0d mismatches=%0d", beats, llrs, mismatches);
      if (beats == 0) $error("chain: nothing was compared");
      if (mismatches != 0) $error("chain: %0d mismatches against the bit-exact chain", mismatches);
    end
  end

endmodule

bind kd_top kd_tb_chain u_chain (
    .clk                     (clk),
    .rst_sync_n              (rst_sync_n),
    .adc_valid               (adc_valid),
    .adc_tag                 (adc_tag),
    .adc_xi                  (adc_xi),
    .adc_xq                  (adc_xq),
    .adc_yi                  (adc_yi),
    .adc_yq                  (adc_yq),
    .clkctl_word             (clkctl_word),
    .m_axis_tvalid           (m_axis_tvalid),
    .m_axis_tdata            (m_axis_tdata),
    .m_axis_tuser            (m_axis_tuser),
    .ctrl_all_cfg            (ctrl_all_cfg),
    .ctrl_all_seq            (ctrl_all_seq),
    .ctrl_ingest_commit      (ctrl_ingest_commit),
    .adapt_timing_cog        (adapt_timing_cog),
    .adapt_mimo_taps         (adapt_mimo_taps),
    .adapt_mimo_taps_load    (adapt_mimo_taps_load),
    .frame_mimo_pos          (frame_mimo_pos),
    .frame_mimo_pos_valid    (frame_mimo_pos_valid),
    .frame_mimo_align        (frame_mimo_align),
    .frame_cpr_ref_map       (frame_cpr_ref_map),
    .frame_cpr_quadrant      (frame_cpr_quadrant),
    .frame_cpr_quadrant_valid(frame_cpr_quadrant_valid),
    .frame_demap_swap        (frame_demap_swap),
    .frame_demap_conj        (frame_demap_conj),
    .frame_demap_scale       (frame_demap_scale),
    .frame_demap_locked      (lock_demap_locked),
    .frame_foe_coarse_inc    (frame_foe_coarse_inc),
    .frame_foe_coarse_valid  (frame_foe_coarse_valid),
    .foe_ctrl_inc            (foe_ctrl_inc),
    .cpr_ctrl_slips          (cpr_ctrl_slips),
    .ingest_cdcomp_data      (ingest_cdcomp_data),
    .ingest_cdcomp_sb        (ingest_cdcomp_sb),
    .cdcomp_timing_data      (cdcomp_timing_data),
    .cdcomp_timing_sb        (cdcomp_timing_sb),
    .cdcomp_timing_bins      (cdcomp_timing_bins),
    .cdcomp_timing_bins_sb   (cdcomp_timing_bins_sb),
    .timing_mimo_data        (timing_mimo_data),
    .timing_mimo_sb          (timing_mimo_sb),
    .mimo_foe_data           (mimo_foe_data),
    .mimo_foe_sb             (mimo_foe_sb),
    .foe_cpr_data            (foe_cpr_data),
    .foe_cpr_sb              (foe_cpr_sb),
    .cpr_demap_data          (cpr_demap_data),
    .cpr_demap_sb            (cpr_demap_sb)
);
