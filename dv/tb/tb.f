-f rtl/agc.f
+incdir+rtl
+incdir+dv/tb
dv/checkers/agc_cfo_sco_est_chk.sv
dv/checkers/agc_chan_est_chk.sv
dv/checkers/agc_denoise_chk.sv
dv/checkers/agc_denoise_rank_chk.sv
dv/checkers/agc_derot_resamp_chk.sv
dv/checkers/agc_resamp_buffer_inv_chk.sv
dv/checkers/agc_detector_chk.sv
dv/checkers/agc_eq_demap_chk.sv
dv/checkers/agc_eq_output_inv_chk.sv
dv/checkers/agc_eq_track_stream_chk.sv
dv/checkers/agc_fft_chk.sv
dv/checkers/agc_fft_weights_chk.sv
dv/checkers/agc_fw_delay_rot_chk.sv
dv/checkers/agc_fw_track_update_chk.sv
dv/checkers/agc_fw_control_inv_chk.sv
dv/checkers/agc_fifo_chk.sv
dv/checkers/agc_fifo_order_chk.sv
dv/checkers/agc_fold_order_chk.sv
dv/checkers/agc_fold_queue_chk.sv
dv/checkers/agc_frame_seq_chk.sv
dv/checkers/agc_front_end_chk.sv
dv/checkers/agc_golay_corr_chk.sv
dv/checkers/agc_input_cond_chk.sv
dv/checkers/agc_regs_chk.sv
dv/checkers/agc_regs_axil_inv_chk.sv
dv/tb/agc_tb_pkg.sv
dv/tb/agc_adc_bfm.sv
dv/tb/agc_axil_bfm.sv
dv/tb/agc_llr_sink.sv
dv/tb/agc_status_sink.sv
dv/tb/agc_irq_monitor.sv
dv/tb/agc_slip_monitor.sv
dv/tb/agc_nvar_monitor.sv
dv/tb/agc_cover.sv
dv/tb/tb_top.sv
