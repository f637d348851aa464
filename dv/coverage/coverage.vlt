`verilator_config

// TABLE ROMS
no_inline -module "agc_fft_twiddle_rom"
no_inline -module "agc_recip_seed_rom"
no_inline -module "agc_sincos_rom"
