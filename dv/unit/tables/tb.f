+incdir+rtl
rtl/agc_chan_est_recip.v
rtl/agc_denoise_gain.v
rtl/agc_recip_seed_rom.v
rtl/agc_eq_db_table.v
rtl/agc_sincos_rom.v
rtl/agc_fft_twiddle_rom.v
dv/unit/tables/tb_tables.sv
