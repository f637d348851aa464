+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_fft_twiddle_rom.v
rtl/agc_fft_sdf.v
rtl/agc_fft_lanes.v
rtl/agc_fft_w8.v
rtl/agc_fft_twiddle.v
rtl/agc_fft_round.v
rtl/agc_recip_seed_rom.v
rtl/agc_recip.v
rtl/agc_fft512.v
rtl/agc_cir_fft.v
rtl/agc_ifft512.v
dv/checkers/agc_fft_chk.sv
dv/unit/fft/tb_fft.sv
