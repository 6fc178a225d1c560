rtl/kd_pkg.sv
rtl/kd_seq_pkg.sv
rtl/kd_regs_pkg.sv
rtl/kd_adapt_pkg.sv
rtl/kd_adapt_mirror_table_pkg.sv
rtl/kd_cdcomp_table_pkg.sv
rtl/kd_cdcomp_pkg.sv
rtl/kd_cpr_pkg.sv
rtl/kd_cpr_table_pkg.sv
rtl/kd_foe_table_pkg.sv
rtl/kd_frame_pkg.sv
rtl/kd_ingest_pkg.sv
rtl/kd_ingest_skew_pkg.sv
rtl/kd_timing_pkg.sv
rtl/kd_timing_ted_pkg.sv
rtl/kd_adapt.sv
rtl/kd_adapt_block_pick.sv
rtl/kd_adapt_cog.sv
rtl/kd_adapt_cog_tap.sv
rtl/kd_adapt_error.sv
rtl/kd_adapt_error_phase.sv
rtl/kd_adapt_error_pilot.sv
rtl/kd_adapt_error_symbol.sv
rtl/kd_adapt_gradient.sv
rtl/kd_adapt_gradient_sample.sv
rtl/kd_adapt_gradient_tap.sv
rtl/kd_adapt_known.sv
rtl/kd_adapt_known_lane.sv
rtl/kd_adapt_mirror.sv
rtl/kd_adapt_mirror_source.sv
rtl/kd_adapt_singular.sv
rtl/kd_adapt_singular_symbol.sv
rtl/kd_adapt_start.sv
rtl/kd_adapt_tap.sv
rtl/kd_adapt_tap_read.sv
rtl/kd_adapt_tap_store.sv
rtl/kd_adapt_window.sv
rtl/kd_cdcomp.sv
rtl/kd_cdcomp_bank.sv
rtl/kd_cdcomp_bfly2.sv
rtl/kd_cdcomp_bfly4.sv
rtl/kd_cdcomp_bin.sv
rtl/kd_cdcomp_coef.sv
rtl/kd_cdcomp_coef_lookup.sv
rtl/kd_cdcomp_fft.sv
rtl/kd_cdcomp_keep.sv
rtl/kd_cdcomp_scan.sv
rtl/kd_cdcomp_twiddle_product.sv
rtl/kd_cdcomp_twiddle_rotate.sv
rtl/kd_cdcomp_twiddle_sum.sv
rtl/kd_cpr.sv
rtl/kd_cpr_argmin.sv
rtl/kd_cpr_coarse.sv
rtl/kd_cpr_coarse_rotations.sv
rtl/kd_cpr_coarse_window.sv
rtl/kd_cpr_fine.sv
rtl/kd_cpr_fine_block.sv
rtl/kd_cpr_fine_select.sv
rtl/kd_cpr_fine_window.sv
rtl/kd_cpr_rotate.sv
rtl/kd_cpr_rotate_lane.sv
rtl/kd_cpr_search_symbol.sv
rtl/kd_cpr_slip.sv
rtl/kd_cpr_slip_pilot.sv
rtl/kd_cpr_unwrap.sv
rtl/kd_ctrl.sv
rtl/kd_ctrl_apb.sv
rtl/kd_ctrl_capture.sv
rtl/kd_ctrl_commit.sv
rtl/kd_ctrl_converge.sv
rtl/kd_ctrl_counter.sv
rtl/kd_ctrl_counters.sv
rtl/kd_ctrl_regs.sv
rtl/kd_ctrl_seq.sv
rtl/kd_demap_symbol.sv
rtl/kd_demap.sv
rtl/kd_dgd.sv
rtl/kd_dgd_cordic.sv
rtl/kd_dgd_dft.sv
rtl/kd_dgd_sqrt.sv
rtl/kd_foe.sv
rtl/kd_foe_detect.sv
rtl/kd_foe_detect_sum.sv
rtl/kd_foe_detect_term.sv
rtl/kd_foe_phase.sv
rtl/kd_foe_rotate.sv
rtl/kd_frame.sv
rtl/kd_frame_agree.sv
rtl/kd_frame_argmax.sv
rtl/kd_frame_cordic.sv
rtl/kd_frame_cordic_pipe.sv
rtl/kd_frame_detect.sv
rtl/kd_frame_detect_lane.sv
rtl/kd_frame_detect_test.sv
rtl/kd_frame_fine.sv
rtl/kd_frame_fine_candidate.sv
rtl/kd_frame_fine_energy.sv
rtl/kd_frame_fine_lane.sv
rtl/kd_frame_fine_metric.sv
rtl/kd_frame_magnitude.sv
rtl/kd_frame_noise.sv
rtl/kd_frame_normalize.sv
rtl/kd_frame_pilot.sv
rtl/kd_frame_prefix.sv
rtl/kd_frame_quadrant.sv
rtl/kd_frame_quadrant_lane.sv
rtl/kd_frame_quantize.sv
rtl/kd_frame_rotate.sv
rtl/kd_frame_tree.sv
rtl/kd_frame_window.sv
rtl/kd_ingest.sv
rtl/kd_ingest_deskew.sv
rtl/kd_ingest_iq.sv
rtl/kd_ingest_iq_sample.sv
rtl/kd_ingest_lane.sv
rtl/kd_ingest_monitor.sv
rtl/kd_ingest_monitor_sample.sv
rtl/kd_ingest_sample.sv
rtl/kd_ingest_sum.sv
rtl/kd_lock.sv
rtl/kd_mimo.sv
rtl/kd_mimo_align.sv
rtl/kd_mimo_clamp.sv
rtl/kd_mimo_product.sv
rtl/kd_mimo_sample.sv
rtl/kd_mimo_symbol.sv
rtl/kd_mimo_tree.sv
rtl/kd_ram_1r1w.sv
rtl/kd_ram_sp.sv
rtl/kd_reset_sync.sv
rtl/kd_sb_pipe.sv
rtl/kd_timing.sv
rtl/kd_timing_farrow.sv
rtl/kd_timing_farrow_sample.sv
rtl/kd_timing_loop.sv
rtl/kd_timing_resamp.sv
rtl/kd_timing_resamp_sample.sv
rtl/kd_timing_ted.sv
rtl/kd_timing_ted_pair.sv
rtl/kd_timing_ted_tree.sv
rtl/kd_timing_weights.sv
rtl/kd_top.sv
