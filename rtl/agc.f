+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_fifo.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_input_cond.v
rtl/agc_golay_stage.v
rtl/agc_golay_corr.v
rtl/agc_sincos_rom.v
rtl/agc_nco.v
rtl/agc_resamp_prefilter.v
rtl/agc_resamp_buffer.v
rtl/agc_resamp_farrow.v
rtl/agc_derot_resamp.v
rtl/agc_detector.v
rtl/agc_cordic.v
rtl/agc_cfo_sco_est.v
rtl/agc_timing_regress_fit.v
rtl/agc_timing_regress.v
rtl/agc_frame_seq.v
rtl/agc_front_end.v
rtl/agc_regs_axil.v
rtl/agc_regs_status_fifo.v
rtl/agc_regs_fold.v
rtl/agc_fold_queue.v
rtl/agc_regs.v
rtl/agc_chan_est_recip.v
rtl/agc_chan_est_sincos.v
rtl/agc_chan_est_taps.v
rtl/agc_chan_est_align.v
rtl/agc_chan_est_acc.v
rtl/agc_chan_est_stats.v
rtl/agc_chan_est.v
rtl/agc_denoise_index.v
rtl/agc_denoise_gain.v
rtl/agc_denoise_thresh.v
rtl/agc_denoise_cir.v
rtl/agc_denoise.v
rtl/agc_fft_round.v
rtl/agc_fft_w8.v
rtl/agc_fft_twiddle_rom.v
rtl/agc_fft_twiddle.v
rtl/agc_fft_lanes.v
rtl/agc_fft_sdf.v
rtl/agc_fft512.v
rtl/agc_cir_fft.v
rtl/agc_ifft512.v
rtl/agc_recip_seed_rom.v
rtl/agc_recip.v
rtl/agc_eq_golay.v
rtl/agc_eq_cordic.v
rtl/agc_eq_db_table.v
rtl/agc_eq_gi_track.v
rtl/agc_eq_noise.v
rtl/agc_eq_llr_lane.v
rtl/agc_eq_packer.v
rtl/agc_eq_output.v
rtl/agc_eq_record.v
rtl/agc_eq_track_chips.v
rtl/agc_eq_track_rotate.v
rtl/agc_eq_track.v
rtl/agc_eq_demap.v
rtl/agc_fw_apply.v
rtl/agc_fw_delay_rot.v
rtl/agc_fw_buffer.v
rtl/agc_fw_cir.v
rtl/agc_fw_control.v
rtl/agc_fw_weight_cell.v
rtl/agc_fw_cdot.v
rtl/agc_fw_quad_gram.v
rtl/agc_fw_quad_schur.v
rtl/agc_fw_quad_output.v
rtl/agc_fw_quad_cell.v
rtl/agc_fw_block_norm.v
rtl/agc_fw_delay.v
rtl/agc_fw_beta_inv.v
rtl/agc_fw_noise_exp.v
rtl/agc_fw_weights.v
rtl/agc_fw_track_rsqrt_rom.v
rtl/agc_fw_track_drift.v
rtl/agc_fw_track_factor.v
rtl/agc_fw_track_edge.v
rtl/agc_fw_track_start.v
rtl/agc_fw_track_upd_bins.v
rtl/agc_fw_track_update.v
rtl/agc_fft_weights.v
rtl/agc_top.v
