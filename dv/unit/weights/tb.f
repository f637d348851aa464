+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_fifo.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_fft_twiddle_rom.v
rtl/agc_fft_sdf.v
rtl/agc_fft_lanes.v
rtl/agc_fft_w8.v
rtl/agc_fft_twiddle.v
rtl/agc_fft_round.v
rtl/agc_fft512.v
rtl/agc_cir_fft.v
rtl/agc_recip_seed_rom.v
rtl/agc_recip.v
rtl/agc_sincos_rom.v
rtl/agc_fw_control.v
rtl/agc_fw_buffer.v
rtl/agc_fw_cir.v
rtl/agc_fw_weight_cell.v
rtl/agc_fw_delay.v
rtl/agc_fw_block_norm.v
rtl/agc_fw_cdot.v
rtl/agc_fw_quad_gram.v
rtl/agc_fw_quad_schur.v
rtl/agc_fw_quad_output.v
rtl/agc_fw_quad_cell.v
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
rtl/agc_fw_apply.v
rtl/agc_fw_delay_rot.v
rtl/agc_fft_weights.v
dv/checkers/agc_fft_chk.sv
dv/checkers/agc_fft_weights_chk.sv
dv/checkers/agc_fw_delay_rot_chk.sv
dv/checkers/agc_fw_control_inv_chk.sv
dv/checkers/agc_fw_track_update_chk.sv
dv/unit/weights/tb_weights_case.sv
dv/unit/weights/tb_weights.sv
