+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_fifo.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_fft_round.v
rtl/agc_fft_w8.v
rtl/agc_fft_twiddle_rom.v
rtl/agc_fft_twiddle.v
rtl/agc_fft_lanes.v
rtl/agc_fft_sdf.v
rtl/agc_fft512.v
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
dv/checkers/agc_eq_demap_chk.sv
dv/checkers/agc_eq_output_inv_chk.sv
dv/checkers/agc_eq_track_stream_chk.sv
dv/unit/eq_demap/tb_eq_demap.sv
