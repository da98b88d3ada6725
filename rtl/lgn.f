rtl/lgn_pkg.sv
rtl/common/sram/lgn_sram_model.sv
rtl/common/sram/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_256x16_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
rtl/common/sram/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
rtl/common/lgn_ram_macro.sv
rtl/common/lgn_ram_sp.sv
rtl/common/lgn_fifo.sv
rtl/common/lgn_reset_sync.sv
rtl/common/lgn_burst_arbiter.sv
rtl/frontend/lgn_input_pair.sv
rtl/frontend/lgn_agc_level.sv
rtl/frontend/lgn_agc.sv
rtl/frontend/lgn_sample_buffer.sv
rtl/frontend/lgn_preamble_ref_rom.sv
rtl/frontend/lgn_autocorr.sv
rtl/frontend/lgn_halves.sv
rtl/frontend/lgn_cordic_vector.sv
rtl/frontend/lgn_det_fifo.sv
rtl/frontend/lgn_sign_correlator.sv
rtl/frontend/lgn_xcorr_energy.sv
rtl/frontend/lgn_xcorr_score.sv
rtl/frontend/lgn_xcorr.sv
rtl/frontend/lgn_preamble_detector.sv
rtl/frontend/lgn_cordic_rotate.sv
rtl/frontend/lgn_nco.sv
rtl/frontend/lgn_cfo_search.sv
rtl/frontend/lgn_freq_recovery.sv
rtl/fft/lgn_fft_twiddle_rom.sv
rtl/fft/lgn_fft_gain_rom.sv
rtl/fft/lgn_fft_delay.sv
rtl/fft/lgn_fft_stage.sv
rtl/fft/lgn_fft_rotator.sv
rtl/fft/lgn_fft_input.sv
rtl/fft/lgn_fft.sv
rtl/fft/lgn_symbol_buffer.sv
rtl/chest/lgn_pilot_pkg.sv
rtl/chest/lgn_cordic.sv
rtl/chest/lgn_pilot_write.sv
rtl/chest/lgn_pilot_flatness.sv
rtl/chest/lgn_pilot_book.sv
rtl/chest/lgn_pilot_phasor.sv
rtl/chest/lgn_pilot_plan.sv
rtl/chest/lgn_pilot_anchor.sv
rtl/chest/lgn_pilot_freq.sv
rtl/chest/lgn_pilot_interp.sv
rtl/chest/lgn_pilot_acc.sv
rtl/chest/lgn_pilot_vector.sv
rtl/chest/lgn_pilot_operands.sv
rtl/chest/lgn_pilot_product.sv
rtl/chest/lgn_pilot_sums.sv
rtl/chest/lgn_pilot_angles.sv
rtl/chest/lgn_pilot_level.sv
rtl/chest/lgn_pilot_mark.sv
rtl/chest/lgn_pilot_report.sv
rtl/chest/lgn_pilot_timing.sv
rtl/chest/lgn_pilot_estimator.sv
rtl/pass/lgn_recip.sv
rtl/pass/lgn_combiner.sv
rtl/pass/lgn_demap_pkg.sv
rtl/pass/lgn_demap_metric.sv
rtl/pass/lgn_demap_expected.sv
rtl/pass/lgn_demapper.sv
rtl/pass/lgn_reest_error.sv
rtl/pass/lgn_reest_solve.sv
rtl/pass/lgn_reest_update.sv
rtl/pass/lgn_reestimator.sv
rtl/header/lgn_bch_tables_pkg.sv
rtl/header/lgn_bch_pkg.sv
rtl/header/lgn_hdr_combiner.sv
rtl/header/lgn_bch_remainder.sv
rtl/header/lgn_bch_sibm.sv
rtl/header/lgn_bch_chien.sv
rtl/header/lgn_header_decoder.sv
rtl/control/lgn_output.sv
rtl/control/lgn_regs.sv
rtl/control/lgn_lock_supervisor.sv
rtl/control/lgn_level_step.sv
rtl/control/lgn_pass_scheduler.sv
rtl/control/lgn_seq_pkg.sv
rtl/control/lgn_seq_config.sv
rtl/control/lgn_seq_flush.sv
rtl/control/lgn_seq_slots.sv
rtl/control/lgn_seq_window.sv
rtl/control/lgn_seq_boundary.sv
rtl/control/lgn_seq_agc.sv
rtl/control/lgn_seq_jobs.sv
rtl/control/lgn_seq_timeline.sv
rtl/control/lgn_sequencer.sv
rtl/top/lgn_cofdm_rx.sv
