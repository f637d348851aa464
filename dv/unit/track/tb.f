+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_sincos_rom.v
rtl/agc_recip_seed_rom.v
rtl/agc_recip.v
rtl/agc_fw_track_rsqrt_rom.v
rtl/agc_fw_track_drift.v
rtl/agc_fw_track_factor.v
rtl/agc_fw_delay.v
rtl/agc_fw_weight_cell.v
rtl/agc_fw_block_norm.v
rtl/agc_fw_cdot.v
rtl/agc_fw_quad_gram.v
rtl/agc_fw_quad_schur.v
rtl/agc_fw_quad_output.v
rtl/agc_fw_quad_cell.v
rtl/agc_fw_beta_inv.v
rtl/agc_fw_noise_exp.v
rtl/agc_fw_weights.v
rtl/agc_fw_track_edge.v
rtl/agc_fw_track_start.v
rtl/agc_fw_track_upd_bins.v
rtl/agc_fw_track_update.v
dv/checkers/agc_fw_track_factor_chk.sv
dv/checkers/agc_fw_track_edge_chk.sv
dv/checkers/agc_fw_track_update_chk.sv
dv/unit/track/tb_track_edge.sv
dv/unit/track/tb_track_start.sv
dv/unit/track/tb_track_update.sv
dv/unit/track/tb_track.sv
